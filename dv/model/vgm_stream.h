// =============================================================================
// vgm_stream.h : panel stream framing, TUSER and frame CRC
// =============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

#include "vgm_codec.h"

namespace vgm {

// -----------------------------------------------------------------------------
// TUSER of the first beat of a chunk
// -----------------------------------------------------------------------------
struct ChunkUser {
  bool     start_of_frame = false;  // bit 0
  bool     start_of_line = false;   // bit 1
  int      slice = 0;               // bits 3:2
  bool     copy_above = false;      // bit 4
  bool     bpp10 = false;           // bit 5
  int      epoch = 0;               // bits 9:6, low 4 bits of the epoch
  int      line = 0;                // bits 21:10
  uint32_t pack() const;
  static ChunkUser unpack(uint32_t tuser);
  bool operator==(const ChunkUser& other) const { return pack() == other.pack(); }
};

ChunkUser chunk_user(int line, int slice, bool copy_above, bool bpp10, int epoch);

// -----------------------------------------------------------------------------
// Beats of the 64-bit stream
// -----------------------------------------------------------------------------
struct Beat {
  uint64_t data = 0;  // chunk byte n of the beat in bits 8n+7:8n
  uint8_t  keep = 0;
  bool     last = false;
  uint32_t user = 0;  // zero on every beat but the first
};

std::vector<Beat>    chunk_beats(const std::vector<uint8_t>& chunk, const ChunkUser& user);
// Reassembles one chunk, false if keep, last or user break the framing rules
bool                 beats_to_chunk(const std::vector<Beat>& beats, std::vector<uint8_t>& chunk,
                                    ChunkUser& user);

// -----------------------------------------------------------------------------
// Frame CRC
// -----------------------------------------------------------------------------
// CRC-32 of IEEE 802.3, reflected, initial value and final XOR all ones. Start
// with crc32_begin(), feed every chunk byte of the frame in stream order and
// close with crc32_end().
constexpr uint32_t crc32_begin() { return 0xffffffffu; }
uint32_t           crc32_update(uint32_t state, const uint8_t* bytes, size_t n);
constexpr uint32_t crc32_end(uint32_t state) { return state ^ 0xffffffffu; }

// -----------------------------------------------------------------------------
// One eye, four slices
// -----------------------------------------------------------------------------
class EyeEncoder {
 public:
  EyeEncoder(int h_active, bool bpp10);
  void set_bpp10(bool bpp10);
  // Four chunks of one line, slice 0 first. A missed line gives copy-above
  // chunks and ignores rgb30.
  std::vector<std::vector<uint8_t>> encode_line(const uint32_t* rgb30, int line, bool missed);
  const SliceEncoder&               slice(int s) const { return slices_[s]; }

 private:
  int                       slice_width_;
  std::vector<SliceEncoder> slices_;
};

class EyeDecoder {
 public:
  EyeDecoder(int h_active, bool bpp10);
  void set_bpp10(bool bpp10);
  // Decodes the chunk of one slice into its part of the line
  void                         decode(int slice, const uint8_t* bytes, size_t n, int line);
  const std::vector<uint32_t>& line_rgb() const { return line_; }
  const SliceDecoder&          slice(int s) const { return slices_[s]; }

 private:
  int                       slice_width_;
  std::vector<SliceDecoder> slices_;
  std::vector<uint32_t>     line_;
};

}  // namespace vgm
