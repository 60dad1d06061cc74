// =============================================================================
// vgm_stream.cpp : panel stream framing, TUSER and frame CRC
// =============================================================================
#include "vgm_stream.h"

#include <stdexcept>

namespace vgm {

// -----------------------------------------------------------------------------
// TUSER
// -----------------------------------------------------------------------------
uint32_t ChunkUser::pack() const {
  return uint32_t(start_of_frame) | (uint32_t(start_of_line) << 1) | (uint32_t(slice & 3) << 2) |
         (uint32_t(copy_above) << 4) | (uint32_t(bpp10) << 5) | (uint32_t(epoch & 15) << 6) |
         (uint32_t(line & 0xfff) << 10);
}

ChunkUser ChunkUser::unpack(uint32_t tuser) {
  ChunkUser user;
  user.start_of_frame = tuser & 1;
  user.start_of_line = (tuser >> 1) & 1;
  user.slice = int((tuser >> 2) & 3);
  user.copy_above = (tuser >> 4) & 1;
  user.bpp10 = (tuser >> 5) & 1;
  user.epoch = int((tuser >> 6) & 15);
  user.line = int((tuser >> 10) & 0xfff);
  return user;
}

ChunkUser chunk_user(int line, int slice, bool copy_above, bool bpp10, int epoch) {
  ChunkUser user;
  user.start_of_frame = line == 0 && slice == 0;
  user.start_of_line = slice == 0;
  user.slice = slice;
  user.copy_above = copy_above;
  user.bpp10 = bpp10;
  user.epoch = epoch & 15;
  user.line = line;
  return user;
}

// -----------------------------------------------------------------------------
// Beats
// -----------------------------------------------------------------------------
std::vector<Beat> chunk_beats(const std::vector<uint8_t>& chunk, const ChunkUser& user) {
  std::vector<Beat> beats((chunk.size() + 7) / 8);
  for (size_t n = 0; n < chunk.size(); ++n) {
    Beat& beat = beats[n / 8];
    beat.data |= uint64_t(chunk[n]) << (8 * (n % 8));
    beat.keep |= uint8_t(1u << (n % 8));
  }
  if (!beats.empty()) {
    beats.front().user = user.pack();
    beats.back().last = true;
  }
  return beats;
}

bool beats_to_chunk(const std::vector<Beat>& beats, std::vector<uint8_t>& chunk, ChunkUser& user) {
  chunk.clear();
  if (beats.empty()) return false;
  bool ok = (beats.front().user >> 22) == 0;
  user = ChunkUser::unpack(beats.front().user);
  for (size_t i = 0; i < beats.size(); ++i) {
    const Beat& beat = beats[i];
    bool        final = i + 1 == beats.size();
    ok &= beat.last == final;
    ok &= i == 0 || beat.user == 0;
    // All ones on every beat but the last, which keeps bytes 0 to m - 1
    ok &= final ? (beat.keep != 0 && (beat.keep & (beat.keep + 1)) == 0) : beat.keep == 0xff;
    for (int lane = 0; lane < 8; ++lane)
      if ((beat.keep >> lane) & 1) chunk.push_back(uint8_t(beat.data >> (8 * lane)));
  }
  return ok;
}

// -----------------------------------------------------------------------------
// CRC-32
// -----------------------------------------------------------------------------
uint32_t crc32_update(uint32_t state, const uint8_t* bytes, size_t n) {
  for (size_t i = 0; i < n; ++i) {
    state ^= bytes[i];
    for (int bit = 0; bit < 8; ++bit) state = (state >> 1) ^ (0xedb88320u & (0u - (state & 1u)));
  }
  return state;
}

// -----------------------------------------------------------------------------
// Eye codec
// -----------------------------------------------------------------------------
EyeEncoder::EyeEncoder(int h_active, bool bpp10)
    : slice_width_(h_active / 4), slices_(4, SliceEncoder(h_active / 4, bpp10)) {
  if (h_active % 16 != 0) throw std::invalid_argument("EyeEncoder: h_active not a multiple of 16");
}

void EyeEncoder::set_bpp10(bool bpp10) {
  for (auto& slice : slices_) slice.set_bpp10(bpp10);
}

std::vector<std::vector<uint8_t>> EyeEncoder::encode_line(const uint32_t* rgb30, int line,
                                                          bool missed) {
  std::vector<std::vector<uint8_t>> chunks;
  for (int s = 0; s < 4; ++s)
    chunks.push_back(missed ? slices_[s].copy_above_line(line == 0)
                            : slices_[s].encode_line(rgb30 + s * slice_width_, line == 0));
  return chunks;
}

EyeDecoder::EyeDecoder(int h_active, bool bpp10)
    : slice_width_(h_active / 4), slices_(4, SliceDecoder(h_active / 4, bpp10)), line_(h_active) {
  if (h_active % 16 != 0) throw std::invalid_argument("EyeDecoder: h_active not a multiple of 16");
}

void EyeDecoder::set_bpp10(bool bpp10) {
  for (auto& slice : slices_) slice.set_bpp10(bpp10);
}

void EyeDecoder::decode(int slice, const uint8_t* bytes, size_t n, int line) {
  std::vector<uint32_t> part = slices_[slice].decode_chunk(bytes, n, line == 0);
  std::copy(part.begin(), part.end(), line_.begin() + size_t(slice) * slice_width_);
}

}  // namespace vgm
