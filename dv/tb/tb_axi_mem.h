// =============================================================================
// tb_axi_mem.h : AXI4 read memory with latency, reordering and errors
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <unordered_map>
#include <vector>

#include "tb_ports.h"
#include "tb_util.h"

namespace tb {

// -----------------------------------------------------------------------------
// Sparse byte memory
// -----------------------------------------------------------------------------
class SparseMemory {
 public:
  static constexpr uint64_t kPage = 4096;

  void    write(uint64_t address, const uint8_t* data, size_t count);
  void    write32(uint64_t address, uint32_t value);
  uint8_t read8(uint64_t address, bool* mapped = nullptr) const;
  // True when every byte of the range lies in a written page
  bool    mapped(uint64_t address, size_t count) const;
  void    clear() { pages_.clear(); }

 private:
  std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, kPage>>> pages_;
};

// -----------------------------------------------------------------------------
// Memory slave on the read channels
// -----------------------------------------------------------------------------
struct AxiMemConfig {
  int    latency_min    = 20;   // cycles from AR to the first eligible beat
  int    latency_max    = 80;
  double arready_chance = 0.8;
  double rvalid_chance  = 0.9;  // a ready beat is offered in a cycle
  int    beat_gap_max   = 0;    // extra random cycles between beats of a burst
  // Latency of one eye's bursts, in place of the above while min is not negative
  int    eye_latency_min[2] = {-1, -1};
  int    eye_latency_max[2] = {-1, -1};
  // Data and responses taken when the burst is accepted rather than when each
  // beat is offered, so that a read issued before memory is rewritten returns
  // the old bytes, as a write behind the read in the memory system would
  bool   data_at_request = false;
  // The oldest eligible burst is offered first, so that a fixed latency
  // answers every read in order
  bool   in_order = false;
};

struct ErrorRange {
  uint64_t low, high;  // [low, high)
  uint8_t  resp;       // 2 SLVERR, 3 DECERR
};

// Address range that one eye may read, for fills or for mesh bursts
struct LegalRange {
  int      eye;
  bool     mesh;
  uint64_t low, high;  // [low, high)
};

struct AxiMemStats {
  uint64_t fills[2]         = {};
  uint64_t mesh_bursts[2]   = {};
  uint64_t beats            = 0;
  uint64_t error_beats      = 0;
  uint64_t unmapped_beats   = 0;
  uint64_t interleaved      = 0;  // beats of a burst taken while another was part done
  uint64_t reordered        = 0;  // bursts finished ahead of an older one
  size_t   max_outstanding  = 0;
  size_t   max_fills[2]     = {};  // peak fills outstanding per eye
  uint64_t mesh_beats       = 0;
  uint64_t eye_beats[2]     = {};  // fill and mesh beats per eye
  uint64_t burst_cycles     = 0;   // AR to last beat, summed over finished bursts
  uint64_t bursts_done      = 0;
  uint64_t outstanding_sum  = 0;   // outstanding bursts summed over cycles out of reset
  uint64_t cycles           = 0;
  uint64_t error_fills[2]   = {};  // bursts with SLVERR or DECERR on a beat
  uint64_t error_meshes[2]  = {};
  uint64_t repeated_fills[2] = {};  // fills of a tile whose earlier fill was still outstanding
  uint64_t discarded_bursts = 0;   // bursts dropped by a block reset, as an interconnect reset drops them
  uint64_t discarded_beats  = 0;
};

// Burst that a block reset discarded
struct DiscardedBurst {
  uint16_t id;
  uint64_t address;
  uint64_t accept_cycle;
};

class AxiMemory : public Component {
 public:
  AxiMemory(SparseMemory& memory, Rng& rng) : memory_(memory), rng_(rng) {}

  void drive(TopPins& pins, const CycleInfo& info) override;
  void sample(const TopPins& pins, const CycleInfo& info) override;
  void reset() override;

  AxiMemConfig&            config() { return config_; }
  std::vector<ErrorRange>& errors() { return error_ranges_; }
  // When not empty, every burst must lie in a range of its own eye and kind
  std::vector<LegalRange>& legal() { return legal_ranges_; }
  // A second fill of one tile by one eye while the first is outstanding is an
  // error. Off by default, because a tile read again after a flip back to its
  // buffer may legally overlap the old buffer's fill.
  bool                     single_fill_per_tile = false;
  const AxiMemStats&       stats() const { return stats_; }
  void                     clear_stats() { stats_ = AxiMemStats(); }
  size_t                   outstanding() const { return bursts_.size(); }
  size_t                   fills_outstanding(int eye) const { return fills_out_[eye]; }
  // Fill bursts outstanding whose address lies in [low, high)
  size_t                   fills_outstanding_in(uint64_t low, uint64_t high) const;

  // Bursts outstanding at the last block reset
  const std::vector<DiscardedBurst>& discarded() const { return discarded_; }

 private:
  struct Burst {
    uint16_t id;
    uint64_t address;
    int      beats;
    int      next_beat = 0;
    uint64_t ready_cycle;
    uint64_t order;  // acceptance order, for the reorder count
    uint64_t accept_cycle;
    bool     error = false;
    std::vector<uint32_t> words;  // beats taken at acceptance, 8 words each
    std::vector<uint8_t>  resps;
  };

  void    check_request(const AxiReadPins& axi, uint64_t cycle);
  uint8_t beat_resp(uint64_t address) const;
  void    read_beat(uint64_t address, uint32_t* words) const;

  SparseMemory&           memory_;
  Rng&                    rng_;
  AxiMemConfig            config_;
  std::vector<ErrorRange> error_ranges_;
  std::vector<LegalRange> legal_ranges_;
  AxiMemStats             stats_;

  std::map<uint16_t, Burst> bursts_;  // by ID, one outstanding each
  uint64_t                 accepted_ = 0;
  size_t                   fills_out_[2] = {};
  int                      current_  = -1;  // ID of the offered beat, -1 none
  AxiReadPins              offered_;
  AxiReadPins              last_request_;
  bool                     request_stalled_ = false;

  std::vector<DiscardedBurst> discarded_;
};

}  // namespace tb
