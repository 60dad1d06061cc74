// =============================================================================
// vgm_codec.h : fixed-rate slice codec reference model
// =============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace vgm {

// -----------------------------------------------------------------------------
// Pixel formats
// -----------------------------------------------------------------------------
// Y in [0, 1023], Co and Cg in [-1024, 1023].
struct Ycc {
  int y, co, cg;
  bool operator==(const Ycc& other) const {
    return y == other.y && co == other.co && cg == other.cg;
  }
  bool operator!=(const Ycc& other) const { return !(*this == other); }
};

// RGB30 packing: R in 9:0, G in 19:10, B in 29:20
inline uint32_t pack_rgb30(int r, int g, int b) {
  return uint32_t(r & 1023) | (uint32_t(g & 1023) << 10) | (uint32_t(b & 1023) << 20);
}
inline int rgb30_r(uint32_t p) { return int(p & 1023); }
inline int rgb30_g(uint32_t p) { return int((p >> 10) & 1023); }
inline int rgb30_b(uint32_t p) { return int((p >> 20) & 1023); }

Ycc      rgb_to_ycc(uint32_t rgb30);
// Outputs are clamped to [0, 1023]. R uses the unclamped B.
uint32_t ycc_to_rgb(const Ycc& ycc);

// -----------------------------------------------------------------------------
// Rate parameters
// -----------------------------------------------------------------------------
struct CodecParams {
  int bpp;               // 8 or 10
  int y_bits, c_bits;    // field widths nY, nC
  int y_shift, c_shift;  // predicted-mode steps qpY, qpC
};

CodecParams codec_params(bool bpp10);

// Chunk size in bytes, bpp x W / 8
size_t chunk_bytes(int slice_width, bool bpp10);

// Coded bits of a full slice line, header included. Must not exceed
// 8 x chunk_bytes(), which holds for slice widths of 12 and more.
size_t coded_bits(int slice_width, bool bpp10);

// Copy-above chunk header
constexpr uint8_t kCopyAboveHeader = 0x80;

// -----------------------------------------------------------------------------
// Shared slice state
// -----------------------------------------------------------------------------
// The above line is the last coded line of the frame. A frame's line 0 and
// every line below only copy-above lines have none.
class SliceState {
 public:
  SliceState(int slice_width, bool bpp10);

  int  slice_width() const { return width_; }
  bool bpp10() const { return bpp10_; }
  void set_bpp10(bool bpp10) { bpp10_ = bpp10; }
  void start_frame();

  bool                     has_above() const { return has_above_; }
  const std::vector<Ycc>&  above() const { return above_; }
  // Line last coded or copied, as the decoder shows it
  const std::vector<Ycc>&  recon() const { return recon_; }
  // Mode bit of every group of the last coded line, 1 for midpoint
  const std::vector<int>&  modes() const { return modes_; }
  // Number of residuals clamped in the last coded line
  int                      clamp_count() const { return clamps_; }

 protected:
  // Codes or decodes one line. The encoder passes source pixels and a
  // writer, the decoder a reader. Both share this loop.
  void code_line(const Ycc* source, std::vector<uint8_t>* out,
                 const uint8_t* in, size_t in_bytes, bool first_line);
  void copy_above(bool first_line);

  int              width_;
  bool             bpp10_;
  bool             has_above_ = false;
  std::vector<Ycc> above_;
  std::vector<Ycc> recon_;
  std::vector<int> modes_;
  int              clamps_ = 0;
  bool             padding_zero_ = true;
};

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------
class SliceEncoder : public SliceState {
 public:
  SliceEncoder(int slice_width, bool bpp10) : SliceState(slice_width, bpp10) {}

  // Codes one slice line of W RGB30 pixels into a chunk of chunk_bytes().
  // first_line marks line 0 of a frame and restarts the above line.
  std::vector<uint8_t> encode_line(const uint32_t* rgb30, bool first_line);
  std::vector<uint8_t> encode_line_ycc(const Ycc* ycc, bool first_line);

  // Missed line: header 0x80 and zero padding, above line kept
  std::vector<uint8_t> copy_above_line(bool first_line);
};

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------
class SliceDecoder : public SliceState {
 public:
  SliceDecoder(int slice_width, bool bpp10) : SliceState(slice_width, bpp10) {}

  // Decodes one chunk of n >= chunk_bytes() bytes, copy-above included, and
  // returns W RGB30 pixels. recon() then holds the YCoCg line.
  std::vector<uint32_t> decode_chunk(const uint8_t* bytes, size_t n, bool first_line);

  // Header bits 6:0 and the padding of the last chunk were zero
  bool padding_zero() const { return padding_zero_; }
};

}  // namespace vgm
