// =============================================================================
// vgm_codec.cpp : fixed-rate slice codec reference model
// =============================================================================
#include "vgm_codec.h"

#include <algorithm>
#include <stdexcept>
#include <string>

namespace vgm {

namespace {

// -----------------------------------------------------------------------------
// Bit packing, most significant bit of each byte first
// -----------------------------------------------------------------------------
class BitWriter {
 public:
  explicit BitWriter(std::vector<uint8_t>* bytes) : bytes_(bytes) {}

  void put(uint32_t value, int bits) {
    for (int i = bits - 1; i >= 0; --i) {
      size_t byte = position_ >> 3;
      if (byte >= bytes_->size()) throw std::runtime_error("vgm codec: chunk overflow");
      if ((value >> i) & 1u) (*bytes_)[byte] |= uint8_t(0x80u >> (position_ & 7));
      ++position_;
    }
  }

 private:
  std::vector<uint8_t>* bytes_;
  size_t                position_ = 0;
};

class BitReader {
 public:
  BitReader(const uint8_t* bytes, size_t n) : bytes_(bytes), size_(n) {}

  size_t position() const { return position_; }

  uint32_t get(int bits) {
    uint32_t value = 0;
    for (int i = 0; i < bits; ++i) {
      size_t byte = position_ >> 3;
      if (byte >= size_) throw std::runtime_error("vgm codec: chunk underrun");
      value = (value << 1) | ((bytes_[byte] >> (7 - (position_ & 7))) & 1u);
      ++position_;
    }
    return value;
  }

  int get_signed(int bits) {
    uint32_t raw = get(bits);
    int      value = int(raw);
    if (raw & (1u << (bits - 1))) value -= 1 << bits;
    return value;
  }

 private:
  const uint8_t* bytes_;
  size_t         size_;
  size_t         position_ = 0;
};

// -----------------------------------------------------------------------------
// Component access
// -----------------------------------------------------------------------------
constexpr int kComponents = 3;

int component(const Ycc& p, int k) { return k == 0 ? p.y : (k == 1 ? p.co : p.cg); }

void set_component(Ycc& p, int k, int value) {
  if (k == 0)
    p.y = value;
  else if (k == 1)
    p.co = value;
  else
    p.cg = value;
}

int low_limit(int k) { return k == 0 ? 0 : -1024; }
int high_limit(int) { return 1023; }
int midpoint(int k) { return k == 0 ? 512 : 0; }
int range_bits(int k) { return k == 0 ? 10 : 11; }

int median_edge(int a, int b, int c) {
  if (c >= std::max(a, b)) return std::min(a, b);
  if (c <= std::min(a, b)) return std::max(a, b);
  return a + b - c;
}

}  // namespace

// -----------------------------------------------------------------------------
// Color transform
// -----------------------------------------------------------------------------
Ycc rgb_to_ycc(uint32_t rgb30) {
  int r = rgb30_r(rgb30), g = rgb30_g(rgb30), b = rgb30_b(rgb30);
  int co = r - b;
  int t = b + (co >> 1);
  int cg = g - t;
  int y = t + (cg >> 1);
  return Ycc{y, co, cg};
}

uint32_t ycc_to_rgb(const Ycc& p) {
  int  t = p.y - (p.cg >> 1);
  int  g = p.cg + t;
  int  b = t - (p.co >> 1);
  int  r = b + p.co;
  auto clamp10 = [](int v) { return std::min(1023, std::max(0, v)); };
  return pack_rgb30(clamp10(r), clamp10(g), clamp10(b));
}

// -----------------------------------------------------------------------------
// Rate parameters
// -----------------------------------------------------------------------------
CodecParams codec_params(bool bpp10) {
  if (bpp10) return CodecParams{10, 5, 2, 2, 5};
  return CodecParams{8, 3, 2, 3, 5};
}

size_t chunk_bytes(int slice_width, bool bpp10) {
  return size_t(codec_params(bpp10).bpp) * size_t(slice_width) / 8;
}

size_t coded_bits(int slice_width, bool bpp10) {
  CodecParams params = codec_params(bpp10);
  size_t      groups = size_t(slice_width + 2) / 3;
  return 8 + groups + size_t(slice_width) * size_t(params.y_bits + 2 * params.c_bits);
}

// -----------------------------------------------------------------------------
// Slice state
// -----------------------------------------------------------------------------
SliceState::SliceState(int slice_width, bool bpp10)
    : width_(slice_width), bpp10_(bpp10), above_(slice_width), recon_(slice_width) {
  if (slice_width <= 0 || slice_width % 4 != 0)
    throw std::invalid_argument("vgm codec: slice width must be a positive multiple of 4");
  start_frame();
}

void SliceState::start_frame() {
  has_above_ = false;
  std::fill(above_.begin(), above_.end(), Ycc{512, 0, 0});
}

void SliceState::copy_above(bool first_line) {
  if (first_line) start_frame();
  if (has_above_)
    recon_ = above_;
  else
    std::fill(recon_.begin(), recon_.end(), Ycc{512, 0, 0});
  modes_.clear();
  clamps_ = 0;
}

void SliceState::code_line(const Ycc* source, std::vector<uint8_t>* out, const uint8_t* in,
                           size_t in_bytes, bool first_line) {
  if (first_line) start_frame();

  CodecParams params = codec_params(bpp10_);
  size_t      bytes = chunk_bytes(width_, bpp10_);
  if (coded_bits(width_, bpp10_) > 8 * bytes)
    throw std::invalid_argument("vgm codec: slice width " + std::to_string(width_) +
                                " too small for a coded chunk");

  BitWriter writer(out);
  BitReader reader(in, in_bytes);
  bool      encoding = source != nullptr;

  // Header
  if (encoding) {
    writer.put(0, 8);
  } else if (reader.get(8) != 0) {
    throw std::runtime_error("vgm codec: header bits 6:0 not zero");
  }

  modes_.clear();
  clamps_ = 0;
  bool previous_predicted = true;
  bool previous_clamped = false;

  for (int first = 0; first < width_; first += 3) {
    int last = std::min(width_, first + 3);

    // Mode
    int mode;
    bool predicted_mode = !(first > 0 && previous_predicted && previous_clamped);
    if (encoding) {
      mode = predicted_mode ? 0 : 1;
      writer.put(uint32_t(mode), 1);
    } else {
      mode = int(reader.get(1));
    }
    modes_.push_back(mode);

    // Pixels
    bool group_clamped = false;
    for (int i = first; i < last; ++i) {
      Ycc pixel{};
      for (int k = 0; k < kComponents; ++k) {
        int bits = k == 0 ? params.y_bits : params.c_bits;
        int reference, shift;
        if (mode == 0) {
          bool left = i > 0;
          if (!has_above_ && !left)
            reference = midpoint(k);
          else if (!has_above_)
            reference = component(recon_[i - 1], k);
          else if (!left)
            reference = component(above_[i], k);
          else
            reference = median_edge(component(recon_[i - 1], k), component(above_[i], k),
                                    component(above_[i - 1], k));
          shift = k == 0 ? params.y_shift : params.c_shift;
        } else {
          reference = midpoint(k);
          shift = range_bits(k) - bits;
        }

        int low = -(1 << (bits - 1));
        int high = (1 << (bits - 1)) - 1;
        int q;
        if (encoding) {
          int error = component(source[i], k) - reference;
          int half = shift > 0 ? 1 << (shift - 1) : 0;
          int raw = (error + half) >> shift;
          q = std::min(high, std::max(low, raw));
          if (q != raw) {
            group_clamped = true;
            ++clamps_;
          }
          writer.put(uint32_t(q) & ((1u << bits) - 1u), bits);
        } else {
          q = reader.get_signed(bits);
        }

        int value = reference + q * (1 << shift);
        set_component(pixel, k, std::min(high_limit(k), std::max(low_limit(k), value)));
      }
      recon_[i] = pixel;
    }

    previous_predicted = mode == 0;
    previous_clamped = group_clamped;
  }

  // Padding
  if (!encoding) {
    padding_zero_ = true;
    while (reader.position() < 8 * bytes) padding_zero_ &= reader.get(1) == 0;
  }

  above_ = recon_;
  has_above_ = true;
}

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------
std::vector<uint8_t> SliceEncoder::encode_line_ycc(const Ycc* ycc, bool first_line) {
  std::vector<uint8_t> chunk(chunk_bytes(width_, bpp10_), 0);
  code_line(ycc, &chunk, nullptr, 0, first_line);
  return chunk;
}

std::vector<uint8_t> SliceEncoder::encode_line(const uint32_t* rgb30, bool first_line) {
  std::vector<Ycc> ycc(width_);
  for (int i = 0; i < width_; ++i) ycc[i] = rgb_to_ycc(rgb30[i]);
  return encode_line_ycc(ycc.data(), first_line);
}

std::vector<uint8_t> SliceEncoder::copy_above_line(bool first_line) {
  std::vector<uint8_t> chunk(chunk_bytes(width_, bpp10_), 0);
  chunk[0] = kCopyAboveHeader;
  copy_above(first_line);
  return chunk;
}

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------
std::vector<uint32_t> SliceDecoder::decode_chunk(const uint8_t* bytes, size_t n, bool first_line) {
  if (n < chunk_bytes(width_, bpp10_)) throw std::runtime_error("vgm codec: short chunk");
  if (bytes[0] & 0x80) {
    copy_above(first_line);
    padding_zero_ = bytes[0] == kCopyAboveHeader;
    for (size_t i = 1; i < chunk_bytes(width_, bpp10_); ++i) padding_zero_ &= bytes[i] == 0;
  } else {
    code_line(nullptr, nullptr, bytes, n, first_line);
  }

  std::vector<uint32_t> rgb(width_);
  for (int i = 0; i < width_; ++i) rgb[i] = ycc_to_rgb(recon_[i]);
  return rgb;
}

}  // namespace vgm
