// =============================================================================
// vgm_codec.cpp : fixed-rate slice codec reference model
// =============================================================================
#include "vgm_codec.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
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

  size_t position() const { return position_; }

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
    if (bits == 0) return 0;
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
    if (bits == 0) return 0;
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
int clamp_component(int k, int value) { return std::min(high_limit(k), std::max(low_limit(k), value)); }

int median_edge(int a, int b, int c) {
  if (c >= std::max(a, b)) return std::min(a, b);
  if (c <= std::min(a, b)) return std::max(a, b);
  return a + b - c;
}

int rounding(int shift) { return shift > 0 ? 1 << (shift - 1) : 0; }

// -----------------------------------------------------------------------------
// Tables
// -----------------------------------------------------------------------------
constexpr QpShift kQpShifts[kQpMax + 1] = {
    {0, 0}, {0, 1}, {1, 2}, {2, 3}, {3, 4}, {4, 5}, {5, 6},
    {6, 7}, {7, 8}, {7, 9}, {8, 9}, {8, 10}, {9, 10},
};

// Fullness thresholds T_1 to T_12 in bits
constexpr int kThresholds8[kQpMax] = {-192, -144, -104, -56, 8, 8, 32, 56, 104, 128, 128, 192};
constexpr int kThresholds10[kQpMax] = {-160, -136, -40, -16, 8, 16, 40, 56, 88, 112, 128, 192};

constexpr int kActivityThreshold = 38;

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
// Tables and costs
// -----------------------------------------------------------------------------
QpShift qp_shift(int qp) { return kQpShifts[qp]; }

int rate_qp(int fullness, bool bpp10) {
  const int* thresholds = bpp10 ? kThresholds10 : kThresholds8;
  int        qp = 0;
  for (int i = 0; i < kQpMax; ++i) qp += fullness >= thresholds[i] ? 1 : 0;
  return qp;
}

int activity_step(int above_range) { return above_range < kActivityThreshold ? -1 : 1; }

int midpoint_cost(int qp, int pixels) {
  QpShift shift = qp_shift(qp);
  return 2 + pixels * ((10 - shift.y) + 2 * (11 - shift.c));
}

int size_prefix_bits(int delta) { return delta == 0 ? 1 : std::abs(delta) + 2; }

int residual_size(int q) {
  if (q == 0) return 0;
  int size = 1;
  while (q < -(1 << (size - 1)) || q > (1 << (size - 1)) - 1) ++size;
  return size;
}

// -----------------------------------------------------------------------------
// Rate parameters
// -----------------------------------------------------------------------------
CodecParams codec_params(bool bpp10) { return CodecParams{bpp10 ? 10 : 8}; }

size_t chunk_bytes(int slice_width, bool bpp10) {
  return size_t(codec_params(bpp10).bpp) * size_t(slice_width) / 8;
}

size_t coded_bits(int slice_width, bool bpp10) { return 8 * chunk_bytes(slice_width, bpp10); }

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
  groups_.clear();
  last_bits_ = kHeaderBits;
}

void SliceState::code_line(const Ycc* source, std::vector<uint8_t>* out, const uint8_t* in,
                           size_t in_bytes, bool first_line) {
  if (first_line) start_frame();

  bool encoding = source != nullptr;
  int  bpp = codec_params(bpp10_).bpp;
  int  budget = bpp * width_;
  int  groups = (width_ + kGroupPixels - 1) / kGroupPixels;

  // Bits kept back for the groups still to come
  std::vector<int> reserve(size_t(groups) + 1, 0);
  for (int g = groups - 1; g >= 0; --g)
    reserve[size_t(g)] =
        reserve[size_t(g) + 1] + midpoint_cost(kQpMax, std::min(kGroupPixels, width_ - kGroupPixels * g));
  if (kHeaderBits + reserve[0] > budget)
    throw std::invalid_argument("vgm codec: slice width " + std::to_string(width_) + " too small");

  BitWriter writer(out);
  BitReader reader(in, in_bytes);

  // Header
  if (encoding) {
    writer.put(0, kHeaderBits);
  } else if (reader.get(kHeaderBits) != 0) {
    throw std::runtime_error("vgm codec: header bits 6:0 not zero");
  }

  modes_.clear();
  groups_.clear();
  int used = kHeaderBits;
  int fullness = 0;
  int fullness_lagged = 0;
  int previous_size[kComponents] = {0, 0, 0};

  // Prediction of pixel i, component k, with left the reconstructed pixel i - 1
  auto predict = [&](int i, int k, const Ycc* left) {
    if (!has_above_) return left ? component(*left, k) : midpoint(k);
    if (!left) return component(above_[size_t(i)], k);
    return median_edge(component(*left, k), component(above_[size_t(i)], k),
                       component(above_[size_t(i) - 1], k));
  };

  for (int g = 0; g < groups; ++g) {
    int first = kGroupPixels * g;
    int pixels = std::min(kGroupPixels, width_ - first);

    // Quantizer
    int qp = rate_qp(fullness_lagged, bpp10_);
    if (has_above_) {
      int low = 1023, high = 0;
      for (int i = std::max(0, first - 1); i < first + pixels; ++i) {
        low = std::min(low, above_[size_t(i)].y);
        high = std::max(high, above_[size_t(i)].y);
      }
      qp += activity_step(high - low);
    }
    qp = std::min(kQpMax, std::max(0, qp));
    QpShift shift = qp_shift(qp);

    // Budget guard
    int     limit = budget - used - reserve[size_t(g) + 1];
    int     midpoint_qp = qp;
    while (midpoint_cost(midpoint_qp, pixels) > limit) ++midpoint_qp;
    QpShift midpoint_shift = qp_shift(midpoint_qp);
    int     midpoint_width[kComponents] = {range_bits(0) - midpoint_shift.y,
                                           range_bits(1) - midpoint_shift.c,
                                           range_bits(2) - midpoint_shift.c};

    const Ycc* left_of_group = first > 0 ? &recon_[size_t(first) - 1] : nullptr;
    Ycc        flat_value = left_of_group ? *left_of_group
                                          : (has_above_ ? above_[0] : Ycc{512, 0, 0});

    int mode = kModePredicted;
    int sizes[kComponents] = {0, 0, 0};
    int residuals[kComponents][kGroupPixels] = {};
    int cost = 0;

    if (encoding) {
      // Predicted candidate
      Ycc predicted[kGroupPixels];
      int predicted_q[kComponents][kGroupPixels] = {};
      int predicted_size[kComponents] = {0, 0, 0};
      for (int j = 0; j < pixels; ++j) {
        int        i = first + j;
        const Ycc* left = j > 0 ? &predicted[j - 1] : left_of_group;
        for (int k = 0; k < kComponents; ++k) {
          int s = k == 0 ? shift.y : shift.c;
          int p = predict(i, k, left);
          int q = (component(source[i], k) - p + rounding(s)) >> s;
          set_component(predicted[j], k, clamp_component(k, p + q * (1 << s)));
          predicted_q[k][j] = q;
          predicted_size[k] = std::max(predicted_size[k], residual_size(q));
        }
      }
      int predicted_cost = 1;
      for (int k = 0; k < kComponents; ++k)
        predicted_cost += size_prefix_bits(predicted_size[k] - previous_size[k]) + pixels * predicted_size[k];

      // Flat candidate
      bool flat = true;
      for (int j = 0; j < pixels; ++j)
        for (int k = 0; k < kComponents; ++k) {
          int s = k == 0 ? shift.y : shift.c;
          flat &= ((component(source[first + j], k) - component(flat_value, k) + rounding(s)) >> s) == 0;
        }

      // Choice
      int midpoint_bits = midpoint_cost(midpoint_qp, pixels);
      if (flat) {
        mode = kModeFlat;
        cost = 2;
      } else if (predicted_cost <= limit && predicted_cost <= midpoint_bits) {
        mode = kModePredicted;
        cost = predicted_cost;
        for (int k = 0; k < kComponents; ++k) {
          sizes[k] = predicted_size[k];
          for (int j = 0; j < pixels; ++j) residuals[k][j] = predicted_q[k][j];
        }
      } else {
        mode = kModeMidpoint;
        cost = midpoint_bits;
        for (int k = 0; k < kComponents; ++k) {
          int s = k == 0 ? midpoint_shift.y : midpoint_shift.c;
          for (int j = 0; j < pixels; ++j)
            residuals[k][j] = (component(source[first + j], k) - midpoint(k)) >> s;
        }
      }

      // Bits
      size_t start = writer.position();
      if (mode == kModePredicted) {
        writer.put(0, 1);
        for (int k = 0; k < kComponents; ++k) {
          int delta = sizes[k] - previous_size[k];
          if (delta != 0) {
            writer.put((1u << std::abs(delta)) - 1u, std::abs(delta));
            writer.put(0, 1);
            writer.put(delta < 0 ? 1 : 0, 1);
          } else {
            writer.put(0, 1);
          }
          for (int j = 0; j < pixels; ++j)
            writer.put(uint32_t(residuals[k][j]) & ((1u << sizes[k]) - 1u), sizes[k]);
        }
      } else if (mode == kModeMidpoint) {
        writer.put(2, 2);
        for (int k = 0; k < kComponents; ++k)
          for (int j = 0; j < pixels; ++j)
            writer.put(uint32_t(residuals[k][j]) & ((1u << midpoint_width[k]) - 1u), midpoint_width[k]);
      } else {
        writer.put(3, 2);
      }
      if (int(writer.position() - start) != cost) throw std::logic_error("vgm codec: group cost mismatch");
    } else {
      size_t start = reader.position();
      if (reader.get(1) == 0)
        mode = kModePredicted;
      else
        mode = reader.get(1) ? kModeFlat : kModeMidpoint;

      if (mode == kModePredicted) {
        for (int k = 0; k < kComponents; ++k) {
          int ones = 0;
          while (reader.get(1) == 1)
            if (++ones > kMaxSize) throw std::runtime_error("vgm codec: size prefix too long");
          int delta = ones == 0 ? 0 : (reader.get(1) ? -ones : ones);
          sizes[k] = previous_size[k] + delta;
          if (sizes[k] < 0 || sizes[k] > kMaxSize) throw std::runtime_error("vgm codec: size out of range");
          for (int j = 0; j < pixels; ++j) residuals[k][j] = reader.get_signed(sizes[k]);
        }
      } else if (mode == kModeMidpoint) {
        for (int k = 0; k < kComponents; ++k)
          for (int j = 0; j < pixels; ++j) residuals[k][j] = reader.get_signed(midpoint_width[k]);
      }
      cost = int(reader.position() - start);
      if (mode == kModePredicted && cost > limit)
        throw std::runtime_error("vgm codec: predicted group past the budget guard");
    }

    // Reconstruction
    for (int j = 0; j < pixels; ++j) {
      int        i = first + j;
      const Ycc* left = i > first ? &recon_[size_t(i) - 1] : left_of_group;
      Ycc        pixel{};
      for (int k = 0; k < kComponents; ++k) {
        int value;
        if (mode == kModePredicted) {
          int s = k == 0 ? shift.y : shift.c;
          value = clamp_component(k, predict(i, k, left) + residuals[k][j] * (1 << s));
        } else if (mode == kModeMidpoint) {
          int s = k == 0 ? midpoint_shift.y : midpoint_shift.c;
          value = midpoint(k) + residuals[k][j] * (1 << s) + rounding(s);
        } else {
          value = component(flat_value, k);
        }
        set_component(pixel, k, value);
      }
      recon_[size_t(i)] = pixel;
    }

    // Line state
    for (int k = 0; k < kComponents; ++k)
      previous_size[k] = mode == kModePredicted ? sizes[k] : (mode == kModeMidpoint ? midpoint_width[k] : 0);
    groups_.push_back(GroupRecord{mode, qp, midpoint_qp, cost, fullness_lagged});
    modes_.push_back(mode);
    used += cost;
    if (used + reserve[size_t(g) + 1] > budget) throw std::logic_error("vgm codec: budget guard broken");
    fullness_lagged = fullness;
    fullness += cost - bpp * pixels;
  }
  last_bits_ = size_t(used);

  // Padding
  if (!encoding) {
    padding_zero_ = true;
    while (reader.position() < size_t(budget)) padding_zero_ &= reader.get(1) == 0;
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
  for (int i = 0; i < width_; ++i) ycc[size_t(i)] = rgb_to_ycc(rgb30[i]);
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
  size_t size = chunk_bytes(width_, bpp10_);
  if (n < size) throw std::runtime_error("vgm codec: short chunk");
  if (bytes[0] & 0x80) {
    copy_above(first_line);
    padding_zero_ = bytes[0] == kCopyAboveHeader;
    for (size_t i = 1; i < size; ++i) padding_zero_ &= bytes[i] == 0;
  } else {
    code_line(nullptr, nullptr, bytes, size, first_line);
  }

  std::vector<uint32_t> rgb(width_);
  for (int i = 0; i < width_; ++i) rgb[size_t(i)] = ycc_to_rgb(recon_[size_t(i)]);
  return rgb;
}

// -----------------------------------------------------------------------------
// Stream decoding and PSNR
// -----------------------------------------------------------------------------
double psnr_10bit(double squared_error, size_t samples) {
  if (samples == 0) return 0.0;
  if (squared_error == 0.0) return 99.0;
  return 10.0 * std::log10(1023.0 * 1023.0 * double(samples) / squared_error);
}

FramePsnr decode_frame_psnr(const std::vector<std::vector<uint8_t>>& chunks,
                            const std::vector<uint32_t>& source, int width, int height,
                            bool bpp10) {
  constexpr int kSlices = 4;
  FramePsnr     result;
  int           slice_width = width / kSlices;
  size_t        size = chunk_bytes(slice_width, bpp10);
  if (source.size() != size_t(width) * size_t(height)) {
    result.error = "source has " + std::to_string(source.size()) + " pixels, expected " +
                   std::to_string(size_t(width) * size_t(height));
    return result;
  }
  if (chunks.size() != size_t(height) * kSlices) {
    result.error = "stream has " + std::to_string(chunks.size()) + " chunks, expected " +
                   std::to_string(size_t(height) * kSlices);
    return result;
  }

  std::vector<SliceDecoder> decoders(kSlices, SliceDecoder(slice_width, bpp10));
  result.decoded.assign(source.size(), 0);
  for (int line = 0; line < height && result.error.empty(); ++line) {
    bool copy = false;
    for (int s = 0; s < kSlices; ++s) {
      const std::vector<uint8_t>& chunk = chunks[size_t(line) * kSlices + size_t(s)];
      if (chunk.size() != size) {
        ++result.framing_errors;
        result.error = "line " + std::to_string(line) + " slice " + std::to_string(s) + " chunk of " +
                       std::to_string(chunk.size()) + " bytes, expected " + std::to_string(size);
        break;
      }
      std::vector<uint32_t> shown;
      try {
        shown = decoders[size_t(s)].decode_chunk(chunk.data(), chunk.size(), line == 0);
      } catch (const std::exception& failure) {
        result.error = "line " + std::to_string(line) + " slice " + std::to_string(s) + ": " + failure.what();
        break;
      }
      if (!decoders[size_t(s)].padding_zero()) ++result.framing_errors;
      copy = (chunk[0] & 0x80) != 0;
      std::copy(shown.begin(), shown.end(),
                result.decoded.begin() + std::ptrdiff_t(size_t(line) * width + size_t(s) * slice_width));
    }
    if (!result.error.empty()) break;
    if (copy) {
      ++result.copy_lines;
      continue;
    }
    ++result.coded_lines;
    for (int x = 0; x < width; ++x) {
      uint32_t shown = result.decoded[size_t(line) * width + size_t(x)];
      uint32_t want = source[size_t(line) * width + size_t(x)];
      int      dr = rgb30_r(shown) - rgb30_r(want);
      int      dg = rgb30_g(shown) - rgb30_g(want);
      int      db = rgb30_b(shown) - rgb30_b(want);
      result.squared_error += double(dr * dr + dg * dg + db * db);
      result.samples += 3;
    }
  }
  result.psnr = psnr_10bit(result.squared_error, result.samples);
  return result;
}

}  // namespace vgm
