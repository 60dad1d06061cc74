// =============================================================================
// vgm_codec.h : fixed-rate slice codec reference model
// =============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <string>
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
// Codec constants and tables
// -----------------------------------------------------------------------------
constexpr int kHeaderBits = 8;
constexpr int kGroupPixels = 3;
constexpr int kQpMax = 12;
constexpr int kMaxSize = 12;

enum GroupMode { kModePredicted = 0, kModeMidpoint = 1, kModeFlat = 2 };

// Quantizer shifts of one qp
struct QpShift {
  int y, c;
};
QpShift qp_shift(int qp);

// Rate control: qp from the lagged fullness, before the activity step
int rate_qp(int fullness, bool bpp10);

// Activity step from the Y range of the above line: -1 or +1
int activity_step(int above_range);

// Cost in bits of a midpoint group of n pixels at qp, mode code included
int midpoint_cost(int qp, int pixels);

// Length in bits of the size prefix for a size change of delta
int size_prefix_bits(int delta);

// Two's complement width of a quantized residual, 0 for 0
int residual_size(int q);

// -----------------------------------------------------------------------------
// Rate parameters
// -----------------------------------------------------------------------------
struct CodecParams {
  int bpp;  // 8 or 10
};

CodecParams codec_params(bool bpp10);

// Chunk size in bytes, bpp x W / 8
size_t chunk_bytes(int slice_width, bool bpp10);

// Most bits a coded slice line may take, header included: the whole chunk.
// The budget guard keeps every line within it.
size_t coded_bits(int slice_width, bool bpp10);

// Copy-above chunk header
constexpr uint8_t kCopyAboveHeader = 0x80;

// -----------------------------------------------------------------------------
// Per-line record of the last coded line
// -----------------------------------------------------------------------------
struct GroupRecord {
  int mode;        // GroupMode
  int qp;          // rate-control qp after the activity step
  int midpoint_qp; // qp a midpoint group uses, kQpMax when the guard applies
  int bits;        // coded bits of the group
  int fullness;    // lagged fullness that chose qp
};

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
  // Mode of every group of the last coded line (GroupMode)
  const std::vector<int>&  modes() const { return modes_; }
  // Every group of the last coded line, empty after a copy-above line
  const std::vector<GroupRecord>& groups() const { return groups_; }
  // Bits of the last coded line, header included and padding excluded
  size_t                   last_coded_bits() const { return last_bits_; }

 protected:
  // Codes or decodes one line. The encoder passes source pixels and a
  // writer, the decoder a reader. Both share this loop.
  void code_line(const Ycc* source, std::vector<uint8_t>* out,
                 const uint8_t* in, size_t in_bytes, bool first_line);
  void copy_above(bool first_line);

  int                      width_;
  bool                     bpp10_;
  bool                     has_above_ = false;
  std::vector<Ycc>         above_;
  std::vector<Ycc>         recon_;
  std::vector<int>         modes_;
  std::vector<GroupRecord> groups_;
  size_t                   last_bits_ = 0;
  bool                     padding_zero_ = true;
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

// -----------------------------------------------------------------------------
// Stream decoding and PSNR
// -----------------------------------------------------------------------------
// Chunks of one frame in stream order: line 0 slice 0 to 3, then line 1, and
// so on. A chunk of the wrong size or with nonzero padding counts as a
// framing error.
struct FramePsnr {
  double      psnr = 0.0;           // over coded lines, 99 when exact
  double      squared_error = 0.0;  // sum over R, G and B of coded lines
  size_t      samples = 0;
  int         coded_lines = 0;
  int         copy_lines = 0;
  int         framing_errors = 0;   // wrong size, flag or padding
  std::string error;                // first decoder failure, empty if none
  std::vector<uint32_t> decoded;    // RGB30, row major
};

// PSNR of 10-bit samples, peak 1023
double psnr_10bit(double squared_error, size_t samples);

// Decodes a frame of width x height through four model slice decoders and
// measures it against the RGB30 source.
FramePsnr decode_frame_psnr(const std::vector<std::vector<uint8_t>>& chunks,
                            const std::vector<uint32_t>& source, int width, int height,
                            bool bpp10);

}  // namespace vgm
