// =============================================================================
// tb_stream.h : panel stream sink and chunk framing checks
// =============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "tb_ports.h"
#include "tb_util.h"
#include "vgm_stream.h"

namespace tb {

using ChunkUser = vgm::ChunkUser;

struct Chunk {
  int                  eye;
  uint32_t             tuser;
  ChunkUser            user;
  std::vector<uint8_t> bytes;
  uint64_t             first_cycle, last_cycle;
};

class StreamSink : public Component {
 public:
  StreamSink(int eye, Rng& rng) : eye_(eye), rng_(rng) {}

  void drive(TopPins& pins, const CycleInfo& info) override;
  void sample(const TopPins& pins, const CycleInfo& info) override;
  void reset() override;

  // Slice width W in pixels, sets the chunk size with TUSER bpp10
  int slice_width = 64;

  // Backpressure: TREADY chance per cycle, plus stalls of up to stall_max
  // cycles that start with stall_chance per cycle
  double ready_chance = 1.0;
  double stall_chance = 0.0;
  int    stall_max    = 0;

  std::function<void(const Chunk&)> on_chunk;

  uint64_t chunks() const { return chunks_; }
  uint64_t beats() const { return beats_; }
  uint64_t stalled_cycles() const { return stalled_cycles_; }

 private:
  int        eye_;
  Rng&       rng_;
  Chunk      current_;
  bool       in_chunk_ = false;
  size_t     expected_bytes_ = 0;
  int        stall_left_ = 0;
  bool       stalled_ = false;
  StreamPins last_;
  uint64_t   chunks_ = 0, beats_ = 0, stalled_cycles_ = 0;
};

}  // namespace tb
