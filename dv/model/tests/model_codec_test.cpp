// =============================================================================
// model_codec_test.cpp : codec model self-test, chunk bound and PSNR
// =============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <exception>
#include <fstream>
#include <random>
#include <string>
#include <vector>

#include "model_check.h"
#include "vgm_codec.h"
#include "vgm_content.h"

using namespace vgm;

namespace {

constexpr int kSlices = 4;

// -----------------------------------------------------------------------------
// Tables of the interface specification, section 10
// -----------------------------------------------------------------------------
// Typed in from the specification so that the model's tables are checked
// against it and the plain decoder below does not borrow them.
struct SpecTables {
  int shift_y[kQpMax + 1];
  int shift_c[kQpMax + 1];
  int thresholds8[kQpMax];
  int thresholds10[kQpMax];
  int activity_threshold;
};

constexpr SpecTables kSpec = {
    {0, 0, 1, 2, 3, 4, 5, 6, 7, 7, 8, 8, 9},
    {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 9, 10, 10},
    {-192, -144, -104, -56, 8, 8, 32, 56, 104, 128, 128, 192},
    {-160, -136, -40, -16, 8, 16, 40, 56, 88, 112, 128, 192},
    38,
};

// -----------------------------------------------------------------------------
// Independent decoder
// -----------------------------------------------------------------------------
// Written from the specification apart from the model's shared coding loop,
// so that a fault in that loop shows up as a mismatch instead of cancelling
// out in encoder and decoder alike.
using Pixel = std::array<int, 3>;

class PlainDecoder {
 public:
  explicit PlainDecoder(int width) : width_(width), above_(size_t(width)) {}

  std::vector<Pixel> decode(const std::vector<uint8_t>& chunk, bool bpp10, bool first_line) {
    if (first_line) has_above_ = false;
    if (chunk.at(0) == 0x80) {
      if (has_above_) return above_;
      return std::vector<Pixel>(size_t(width_), Pixel{512, 0, 0});
    }
    if (chunk.at(0) != 0) throw std::runtime_error("plain decoder: bad header");

    const int low[3] = {0, -1024, -1024};
    const int mid[3] = {512, 0, 0};
    const int depth[3] = {10, 11, 11};
    int       bpp = bpp10 ? 10 : 8;
    int       budget = bpp * width_;
    int       groups = (width_ + 2) / 3;
    size_t    bit = 8;
    auto      read = [&](int count) {
      int value = 0;
      for (int i = 0; i < count; ++i, ++bit)
        value = 2 * value + ((chunk.at(bit / 8) >> (7 - bit % 8)) & 1);
      return value;
    };
    auto read_signed = [&](int count) {
      if (count == 0) return 0;
      int value = read(count);
      return value >= (1 << (count - 1)) ? value - (1 << count) : value;
    };
    auto pixels_of = [&](int g) { return std::min(3, width_ - 3 * g); };
    auto guard_cost = [&](int qp, int n) {
      return 2 + n * ((10 - kSpec.shift_y[qp]) + 2 * (11 - kSpec.shift_c[qp]));
    };

    std::vector<int> reserve(size_t(groups) + 1, 0);
    for (int g = groups - 1; g >= 0; --g) reserve[size_t(g)] = reserve[size_t(g) + 1] + guard_cost(12, pixels_of(g));

    std::vector<Pixel> line(static_cast<size_t>(width_));
    int                used = 8, fullness = 0, older = 0;
    int                previous[3] = {0, 0, 0};
    for (int g = 0; g < groups; ++g) {
      int n = pixels_of(g);
      int first = 3 * g;

      int qp = 0;
      for (int j = 0; j < 12; ++j) qp += older >= (bpp10 ? kSpec.thresholds10[j] : kSpec.thresholds8[j]);
      if (has_above_) {
        int top = 0, bottom = 1023;
        for (int i = std::max(0, first - 1); i < first + n; ++i) {
          top = std::max(top, above_[size_t(i)][0]);
          bottom = std::min(bottom, above_[size_t(i)][0]);
        }
        int activity = top - bottom;
        qp += activity < kSpec.activity_threshold ? -1 : 1;
      }
      qp = std::max(0, std::min(12, qp));
      int limit = budget - used - reserve[size_t(g) + 1];
      int coarse = qp;
      while (guard_cost(coarse, n) > limit) ++coarse;

      Pixel  reference = first > 0 ? line[size_t(first) - 1] : (has_above_ ? above_[0] : Pixel{512, 0, 0});
      size_t start = bit;
      int    mode = read(1) == 0 ? 0 : (read(1) == 0 ? 1 : 2);
      if (mode == 0) {
        int q[3][3] = {};
        for (int k = 0; k < 3; ++k) {
          int ones = 0;
          while (read(1) == 1) ++ones;
          int delta = ones == 0 ? 0 : (read(1) == 1 ? -ones : ones);
          int size = previous[k] + delta;
          if (size < 0 || size > 12) throw std::runtime_error("plain decoder: size out of range");
          previous[k] = size;
          for (int j = 0; j < n; ++j) q[k][j] = read_signed(size);
        }
        for (int j = 0; j < n; ++j) {
          int i = first + j;
          for (int k = 0; k < 3; ++k) {
            int s = k == 0 ? kSpec.shift_y[qp] : kSpec.shift_c[qp];
            int p;
            if (!has_above_)
              p = i == 0 ? mid[k] : line[size_t(i) - 1][size_t(k)];
            else if (i == 0)
              p = above_[0][size_t(k)];
            else {
              int a = line[size_t(i) - 1][size_t(k)], b = above_[size_t(i)][size_t(k)], c = above_[size_t(i) - 1][size_t(k)];
              p = c >= std::max(a, b) ? std::min(a, b) : (c <= std::min(a, b) ? std::max(a, b) : a + b - c);
            }
            line[size_t(i)][size_t(k)] = std::max(low[k], std::min(1023, p + q[k][j] * (1 << s)));
          }
        }
      } else if (mode == 1) {
        for (int k = 0; k < 3; ++k) {
          int s = k == 0 ? kSpec.shift_y[coarse] : kSpec.shift_c[coarse];
          previous[k] = depth[k] - s;
          for (int j = 0; j < n; ++j)
            line[size_t(first + j)][size_t(k)] = mid[k] + read_signed(depth[k] - s) * (1 << s) + (s > 0 ? 1 << (s - 1) : 0);
        }
      } else {
        for (int k = 0; k < 3; ++k) previous[k] = 0;
        for (int j = 0; j < n; ++j) line[size_t(first + j)] = reference;
      }

      int cost = int(bit - start);
      if (mode == 0 && cost > limit) throw std::runtime_error("plain decoder: predicted group past the guard");
      used += cost;
      older = fullness;
      fullness += cost - bpp * n;
      if (used > budget) throw std::runtime_error("plain decoder: chunk overrun");
    }
    while (bit < size_t(budget))
      if (read(1) != 0) throw std::runtime_error("plain decoder: padding not zero");

    above_ = line;
    has_above_ = true;
    return line;
  }

 private:
  int                width_;
  bool               has_above_ = false;
  std::vector<Pixel> above_;
};

// Independent encoder, written from the specification like the decoder above:
// its chunks must equal the model's byte for byte.
class PlainEncoder {
 public:
  explicit PlainEncoder(int width) : width_(width), above_(static_cast<size_t>(width)) {}

  std::vector<uint8_t> encode(const uint32_t* rgb30, bool bpp10, bool first_line, bool missed) {
    if (first_line) has_above_ = false;
    int                  bpp = bpp10 ? 10 : 8;
    std::vector<uint8_t> chunk(size_t(width_) * size_t(bpp) / 8, 0);
    if (missed) {
      chunk[0] = 0x80;
      return chunk;
    }

    const int low[3] = {0, -1024, -1024};
    const int mid[3] = {512, 0, 0};
    const int depth[3] = {10, 11, 11};
    size_t    bit = 8;
    auto      write = [&](int value, int count) {
      for (int i = count - 1; i >= 0; --i, ++bit)
        if ((value >> i) & 1) chunk.at(bit / 8) |= uint8_t(0x80 >> (bit % 8));
    };
    auto half = [](int s) { return s > 0 ? 1 << (s - 1) : 0; };
    auto size_of = [](int q) {
      int n = 0;
      while (q != 0 && (q < -(1 << std::max(0, n - 1)) || q > (1 << std::max(0, n - 1)) - 1 || n == 0)) ++n;
      return n;
    };
    auto pixels_of = [&](int g) { return std::min(3, width_ - 3 * g); };
    auto guard_cost = [&](int qp, int n) {
      return 2 + n * ((10 - kSpec.shift_y[qp]) + 2 * (11 - kSpec.shift_c[qp]));
    };

    // Source in YCoCg-R
    std::vector<Pixel> x(static_cast<size_t>(width_));
    for (int i = 0; i < width_; ++i) {
      int r = rgb30[i] & 1023, g = (rgb30[i] >> 10) & 1023, b = (rgb30[i] >> 20) & 1023;
      int co = r - b, t = b + (co >> 1), cg = g - t;
      x[size_t(i)] = Pixel{t + (cg >> 1), co, cg};
    }

    int groups = (width_ + 2) / 3;
    std::vector<int> reserve(size_t(groups) + 1, 0);
    for (int g = groups - 1; g >= 0; --g) reserve[size_t(g)] = reserve[size_t(g) + 1] + guard_cost(12, pixels_of(g));

    std::vector<Pixel> line(static_cast<size_t>(width_));
    int                used = 8, fullness = 0, older = 0;
    int                previous[3] = {0, 0, 0};
    auto               predict = [&](const std::vector<Pixel>& row, int i, int k) {
      if (!has_above_) return i == 0 ? mid[k] : row[size_t(i) - 1][size_t(k)];
      if (i == 0) return above_[0][size_t(k)];
      int a = row[size_t(i) - 1][size_t(k)], b = above_[size_t(i)][size_t(k)], c = above_[size_t(i) - 1][size_t(k)];
      return c >= std::max(a, b) ? std::min(a, b) : (c <= std::min(a, b) ? std::max(a, b) : a + b - c);
    };

    for (int g = 0; g < groups; ++g) {
      int n = pixels_of(g);
      int first = 3 * g;

      int qp = 0;
      for (int j = 0; j < 12; ++j) qp += older >= (bpp10 ? kSpec.thresholds10[j] : kSpec.thresholds8[j]);
      if (has_above_) {
        int top = 0, bottom = 1023;
        for (int i = std::max(0, first - 1); i < first + n; ++i) {
          top = std::max(top, above_[size_t(i)][0]);
          bottom = std::min(bottom, above_[size_t(i)][0]);
        }
        qp += top - bottom < kSpec.activity_threshold ? -1 : 1;
      }
      qp = std::max(0, std::min(12, qp));
      int shift[3] = {kSpec.shift_y[qp], kSpec.shift_c[qp], kSpec.shift_c[qp]};
      int limit = 8 * int(chunk.size()) - used - reserve[size_t(g) + 1];
      int coarse = qp;
      while (guard_cost(coarse, n) > limit) ++coarse;
      int coarse_shift[3] = {kSpec.shift_y[coarse], kSpec.shift_c[coarse], kSpec.shift_c[coarse]};
      Pixel reference = first > 0 ? line[size_t(first) - 1] : (has_above_ ? above_[0] : Pixel{512, 0, 0});

      // Flat test
      bool flat = true;
      for (int j = 0; j < n; ++j)
        for (int k = 0; k < 3; ++k)
          flat = flat && ((x[size_t(first + j)][size_t(k)] - reference[size_t(k)] + half(shift[k])) >> shift[k]) == 0;

      // Predicted candidate on a copy of the line
      std::vector<Pixel> trial = line;
      int                q[3][3] = {}, size[3] = {0, 0, 0};
      for (int j = 0; j < n; ++j)
        for (int k = 0; k < 3; ++k) {
          int i = first + j;
          int p = predict(trial, i, k);
          q[k][j] = (x[size_t(i)][size_t(k)] - p + half(shift[k])) >> shift[k];
          trial[size_t(i)][size_t(k)] = std::max(low[k], std::min(1023, p + q[k][j] * (1 << shift[k])));
          size[k] = std::max(size[k], size_of(q[k][j]));
        }
      int predicted_cost = 1;
      for (int k = 0; k < 3; ++k) {
        int delta = std::abs(size[k] - previous[k]);
        predicted_cost += (delta == 0 ? 1 : delta + 2) + n * size[k];
      }
      int midpoint_cost = guard_cost(coarse, n);

      int start = int(bit);
      int cost;
      if (flat) {
        write(3, 2);
        for (int j = 0; j < n; ++j) line[size_t(first + j)] = reference;
        for (int k = 0; k < 3; ++k) previous[k] = 0;
      } else if (predicted_cost <= limit && predicted_cost <= midpoint_cost) {
        write(0, 1);
        for (int k = 0; k < 3; ++k) {
          int delta = size[k] - previous[k];
          if (delta == 0) {
            write(0, 1);
          } else {
            write((1 << std::abs(delta)) - 1, std::abs(delta));
            write(0, 1);
            write(delta < 0, 1);
          }
          for (int j = 0; j < n; ++j) write(q[k][j] & ((1 << size[k]) - 1), size[k]);
          previous[k] = size[k];
        }
        line = trial;
      } else {
        write(2, 2);
        for (int k = 0; k < 3; ++k) {
          int width = depth[k] - coarse_shift[k];
          for (int j = 0; j < n; ++j) {
            int value = (x[size_t(first + j)][size_t(k)] - mid[k]) >> coarse_shift[k];
            write(value & ((1 << width) - 1), width);
            line[size_t(first + j)][size_t(k)] = mid[k] + value * (1 << coarse_shift[k]) + half(coarse_shift[k]);
          }
          previous[k] = width;
        }
      }
      cost = int(bit) - start;
      used += cost;
      older = fullness;
      fullness += cost - bpp * n;
    }

    above_ = line;
    has_above_ = true;
    return chunk;
  }

 private:
  int                width_;
  bool               has_above_ = false;
  std::vector<Pixel> above_;
};

// -----------------------------------------------------------------------------
// Coverage of modes and qp
// -----------------------------------------------------------------------------
struct Coverage {
  long modes[3] = {0, 0, 0};
  long qps[kQpMax + 1] = {};
  long guarded = 0;  // midpoint groups whose qp the guard raised

  void add(const SliceState& state) {
    for (const GroupRecord& group : state.groups()) {
      ++modes[group.mode];
      ++qps[group.mode == kModeMidpoint ? group.midpoint_qp : group.qp];
      if (group.mode == kModeMidpoint && group.midpoint_qp > group.qp) ++guarded;
    }
  }
};

// -----------------------------------------------------------------------------
// One frame through four slice encoders and decoders
// -----------------------------------------------------------------------------
struct FrameResult {
  bool                               match = true;    // decoders equal the encoder
  bool                               framing = true;  // size, header, padding, bits
  std::string                        detail;
  size_t                             most_bits = 0;   // largest coded line, header included
  std::vector<std::vector<uint8_t>>  chunks;
  std::vector<uint32_t>              shown;
  double                             squared_error = 0.0;
  size_t                             samples = 0;
};

void note(bool& flag, std::string& detail, const std::string& text) {
  if (flag) detail += text + "; ";
  flag = false;
}

// missed[line] selects a copy-above line. Squared error is taken over coded
// lines only.
FrameResult run_frame(const std::vector<uint32_t>& image, int width, int height, bool bpp10,
                      const std::vector<bool>& missed, Coverage& coverage) {
  int                       slice_width = width / kSlices;
  size_t                    bytes = chunk_bytes(slice_width, bpp10);
  std::vector<SliceEncoder> encoders(kSlices, SliceEncoder(slice_width, bpp10));
  std::vector<SliceDecoder> decoders(kSlices, SliceDecoder(slice_width, bpp10));
  std::vector<PlainDecoder> plain(kSlices, PlainDecoder(slice_width));
  std::vector<PlainEncoder> plain_encoders(kSlices, PlainEncoder(slice_width));
  FrameResult               result;
  result.shown.assign(image.size(), 0);

  for (int line = 0; line < height; ++line) {
    bool first = line == 0;
    for (int s = 0; s < kSlices; ++s) {
      std::string          where = "line " + std::to_string(line) + " slice " + std::to_string(s);
      const uint32_t*      source = &image[size_t(line) * size_t(width) + size_t(s) * size_t(slice_width)];
      std::vector<uint8_t> chunk = missed[size_t(line)] ? encoders[size_t(s)].copy_above_line(first)
                                                        : encoders[size_t(s)].encode_line(source, first);
      std::vector<uint32_t> shown = decoders[size_t(s)].decode_chunk(chunk.data(), chunk.size(), first);
      std::vector<Pixel>    plain_line = plain[size_t(s)].decode(chunk, bpp10, first);
      coverage.add(encoders[size_t(s)]);
      result.chunks.push_back(chunk);
      if (chunk != plain_encoders[size_t(s)].encode(source, bpp10, first, missed[size_t(line)]))
        note(result.match, result.detail, "chunk differs from the plain encoder at " + where);

      // Framing and the chunk bound
      bool header_ok = missed[size_t(line)] ? chunk[0] == kCopyAboveHeader : chunk[0] == 0;
      size_t bits = encoders[size_t(s)].last_coded_bits();
      result.most_bits = std::max(result.most_bits, bits);
      if (chunk.size() != bytes || !header_ok || !decoders[size_t(s)].padding_zero() || bits > 8 * bytes)
        note(result.framing, result.detail, "framing error at " + where);
      if (!missed[size_t(line)] && decoders[size_t(s)].last_coded_bits() != bits)
        note(result.framing, result.detail, "decoder read a different bit count at " + where);

      // Bit-exact reconstruction
      const std::vector<Ycc>& recon = encoders[size_t(s)].recon();
      bool same = recon == decoders[size_t(s)].recon() &&
                  encoders[size_t(s)].has_above() == decoders[size_t(s)].has_above() &&
                  encoders[size_t(s)].above() == decoders[size_t(s)].above() &&
                  encoders[size_t(s)].modes() == decoders[size_t(s)].modes();
      for (int i = 0; same && i < slice_width; ++i)
        same = shown[size_t(i)] == ycc_to_rgb(recon[size_t(i)]) &&
               plain_line[size_t(i)] == Pixel{recon[size_t(i)].y, recon[size_t(i)].co, recon[size_t(i)].cg};
      if (!same) note(result.match, result.detail, "mismatch at " + where);

      std::copy(shown.begin(), shown.end(), result.shown.begin() + std::ptrdiff_t(size_t(line) * size_t(width) + size_t(s) * size_t(slice_width)));
      if (!missed[size_t(line)]) {
        for (int i = 0; i < slice_width; ++i) {
          int dr = rgb30_r(shown[size_t(i)]) - rgb30_r(source[i]);
          int dg = rgb30_g(shown[size_t(i)]) - rgb30_g(source[i]);
          int db = rgb30_b(shown[size_t(i)]) - rgb30_b(source[i]);
          result.squared_error += double(dr * dr + dg * dg + db * db);
          result.samples += 3;
        }
      }
    }
  }
  return result;
}

std::vector<bool> miss_pattern(int height, std::mt19937_64& random, bool first_missed) {
  std::vector<bool> missed(static_cast<size_t>(height));
  for (int line = 0; line < height; ++line) missed[size_t(line)] = random() % 8 == 0;
  missed[0] = first_missed;
  if (height > 3) missed[1] = first_missed;  // two leading copy-above lines
  if (height > 9) missed[size_t(height / 2)] = true;
  return missed;
}

// -----------------------------------------------------------------------------
// Tables against the specification
// -----------------------------------------------------------------------------
void check_tables(CheckLog& log) {
  bool shifts = true;
  for (int qp = 0; qp <= kQpMax; ++qp) {
    QpShift shift = qp_shift(qp);
    shifts &= shift.y == kSpec.shift_y[qp] && shift.c == kSpec.shift_c[qp];
    if (qp > 0) shifts &= shift.y >= qp_shift(qp - 1).y && shift.c >= qp_shift(qp - 1).c;
    shifts &= shift.c >= shift.y;
  }
  shifts &= qp_shift(kQpMax).y == 9 && qp_shift(kQpMax).c == 10;
  log.check(shifts, "qp table as specified, monotonic, one bit per component at qp 12");

  bool thresholds = true;
  for (bool bpp10 : {false, true})
    for (int fullness = -6000; fullness <= 6000; ++fullness) {
      int expected = 0;
      for (int j = 0; j < kQpMax; ++j) expected += fullness >= (bpp10 ? kSpec.thresholds10[j] : kSpec.thresholds8[j]);
      thresholds &= rate_qp(fullness, bpp10) == expected;
    }
  log.check(thresholds, "threshold tables as specified");

  bool activity = true;
  for (int range = 0; range <= 1023; ++range)
    activity &= activity_step(range) == (range < kSpec.activity_threshold ? -1 : 1);
  log.check(activity, "activity step as specified");

  log.check(residual_size(0) == 0 && residual_size(-1) == 1 && residual_size(1) == 2 &&
                residual_size(-2) == 2 && residual_size(2) == 3 && residual_size(-4) == 3 &&
                residual_size(4) == 4 && residual_size(2047) == 12 && residual_size(-2047) == 12,
            "residual sizes");
  log.check(size_prefix_bits(0) == 1 && size_prefix_bits(1) == 3 && size_prefix_bits(-1) == 3 &&
                size_prefix_bits(-12) == 14,
            "size prefix lengths");
  log.check(midpoint_cost(kQpMax, 3) == 11 && midpoint_cost(kQpMax, 1) == 5 &&
                midpoint_cost(0, 3) == 2 + 3 * (10 - kSpec.shift_y[0] + 2 * (11 - kSpec.shift_c[0])),
            "midpoint costs");

  // Guard feasible at the smallest slice widths
  bool feasible = true;
  for (int width = 4; width <= 2160; width += 4)
    for (bool bpp10 : {false, true}) {
      try {
        SliceEncoder         encoder(width, bpp10);
        std::vector<uint32_t> gray(size_t(width), pack_rgb30(512, 512, 512));
        encoder.encode_line(gray.data(), true);
      } catch (const std::exception&) {
        feasible = false;
      }
    }
  log.check(feasible, "every slice width that is a multiple of 4 codes");
}

// -----------------------------------------------------------------------------
// Hand-worked chunks
// -----------------------------------------------------------------------------
void check_hand_worked(CheckLog& log) {
  Ycc red = rgb_to_ycc(pack_rgb30(1023, 0, 0));
  log.check(red == Ycc{255, 1023, -511}, "YCoCg-R of (1023, 0, 0)");

  // Mid-gray line 0: every group is flat against the midpoints, so the chunk
  // is the header and twelve ones of four flat codes.
  SliceEncoder          encoder(12, false);
  std::vector<uint32_t> gray(12, pack_rgb30(512, 512, 512));
  std::vector<uint8_t>  chunk = encoder.encode_line(gray.data(), true);
  bool                  zeros = true;
  for (size_t i = 2; i < chunk.size(); ++i) zeros &= chunk[i] == 0;
  log.check(chunk.size() == 12 && chunk[0] == 0x00 && chunk[1] == 0xff && zeros,
            "gray line 0 codes as four flat groups");
  log.check(encoder.last_coded_bits() == 16, "gray line 0 takes 16 bits");

  // Line 0 at 8 bpp, W = 12. Group 0 has qp 4 (shifts 3 and 4) and predicts
  // from the midpoints, then from the left. Its residuals are Y 11, 2, 3
  // (size 5), Co 3, 0, -2 (size 3) and Cg -1, 0, 0 (size 1), 43 bits against
  // a guard limit of 96 - 8 - 33 = 55, where the midpoint qp rises to 6 and
  // costs 47. Groups 1 to 3 lie within the dead zone of pixel 2 and are flat.
  std::vector<Ycc> source(12, Ycc{640, 8, -24});
  source[0] = Ycc{600, 40, -24};
  source[1] = Ycc{612, 40, -24};
  SliceEncoder         worked(12, false);
  std::vector<uint8_t> bytes = worked.encode_line_ycc(source.data(), true);
  std::string          expected_bits = std::string("00000000") + "0" + "1111100" + "01011" + "00010" + "00011" +
                              "11100" + "011" + "000" + "110" + "100" + "1" + "0" + "0" + "11" + "11" + "11";
  expected_bits.resize(96, '0');
  std::string got_bits;
  for (uint8_t byte : bytes)
    for (int bit = 7; bit >= 0; --bit) got_bits += ((byte >> bit) & 1) ? '1' : '0';
  log.check(got_bits == expected_bits, "hand-worked chunk bits", got_bits);
  log.check(worked.last_coded_bits() == 57, "hand-worked chunk takes 57 bits");
  const std::vector<GroupRecord>& groups = worked.groups();
  log.check(groups.size() == 4 && groups[0].mode == kModePredicted && groups[0].qp == 4 &&
                groups[0].midpoint_qp == 6 && groups[1].mode == kModeFlat && groups[2].qp == 6 &&
                groups[3].qp == 4 && groups[3].mode == kModeFlat,
            "hand-worked modes, qp and midpoint qp");
  std::vector<Ycc> expected_recon(12, Ycc{640, 16, -16});
  expected_recon[0] = Ycc{600, 48, -16};
  expected_recon[1] = Ycc{616, 48, -16};
  log.check(worked.recon() == expected_recon, "hand-worked reconstruction");
  SliceDecoder worked_decoder(12, false);
  worked_decoder.decode_chunk(bytes.data(), bytes.size(), true);
  log.check(worked_decoder.recon() == expected_recon && worked_decoder.padding_zero(), "hand-worked chunk decodes");

  // Copy-above on line 0 shows mid-gray
  SliceDecoder          decoder(12, false);
  std::vector<uint8_t>  missed = encoder.copy_above_line(true);
  std::vector<uint32_t> shown = decoder.decode_chunk(missed.data(), missed.size(), true);
  bool                  copy_gray = missed[0] == 0x80;
  for (size_t i = 1; i < missed.size(); ++i) copy_gray &= missed[i] == 0;
  for (uint32_t pixel : shown) copy_gray &= pixel == pack_rgb30(512, 512, 512);
  log.check(copy_gray && !decoder.has_above(), "copy-above first line is mid-gray and leaves no above");

  // Line after a copy-above line 0 predicts as a first line
  std::vector<uint32_t> ramp(12);
  for (int i = 0; i < 12; ++i) ramp[size_t(i)] = pack_rgb30(40 * i, 1000 - 30 * i, 500 + 7 * i);
  SliceEncoder         fresh(12, false);
  std::vector<uint8_t> after = encoder.encode_line(ramp.data(), false);
  log.check(after == fresh.encode_line(ramp.data(), true), "line below a copy-above line 0 has no above");

  // Copy-above in mid-frame keeps the above line
  std::vector<uint32_t> other(12, pack_rgb30(100, 700, 300));
  SliceEncoder          direct(12, false);
  direct.encode_line(ramp.data(), true);
  std::vector<uint8_t> expected = direct.encode_line(other.data(), false);
  std::vector<Ycc>     kept = encoder.recon();
  encoder.copy_above_line(false);
  log.check(encoder.recon() == kept, "copy-above line shows the last coded line");
  log.check(encoder.encode_line(other.data(), false) == expected, "copy-above line leaves the above line");

  log.check(chunk_bytes(540, false) == 540 && chunk_bytes(540, true) == 675, "chunk sizes at W = 540");
  log.check(coded_bits(540, false) == 4320 && coded_bits(540, true) == 5400, "coded-bit bound is the chunk");
}

// -----------------------------------------------------------------------------
// Transform round trip
// -----------------------------------------------------------------------------
void check_transform(CheckLog& log, std::mt19937_64& random) {
  bool ok = true;
  for (int i = 0; i < 2000000 && ok; ++i) {
    uint32_t pixel = uint32_t(random()) & 0x3fffffffu;
    if (i < 8) pixel = pack_rgb30(i & 1 ? 1023 : 0, i & 2 ? 1023 : 0, i & 4 ? 1023 : 0);
    Ycc p = rgb_to_ycc(pixel);
    ok = p.y >= 0 && p.y <= 1023 && p.co >= -1024 && p.co <= 1023 && p.cg >= -1024 &&
         p.cg <= 1023 && ycc_to_rgb(p) == pixel;
  }
  log.check(ok, "YCoCg-R lossless and in range on 2M random pixels and the corners");
}

// -----------------------------------------------------------------------------
// Synthetic worst cases
// -----------------------------------------------------------------------------
std::vector<uint32_t> color_noise(int width, int height, std::mt19937_64& random) {
  std::vector<uint32_t> image(size_t(width) * size_t(height));
  for (auto& pixel : image) pixel = uint32_t(random()) & 0x3fffffffu;
  return image;
}

// Every channel flips between 0 and 1023 from pixel to pixel, out of phase
std::vector<uint32_t> alternating(int width, int height) {
  std::vector<uint32_t> image(size_t(width) * size_t(height));
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      int on = (x + y) & 1;
      image[size_t(y) * size_t(width) + size_t(x)] = pack_rgb30(on ? 1023 : 0, on ? 0 : 1023, on ? 1023 : 0);
    }
  return image;
}

// Slice 0 full-scale noise, the other slices flat
std::vector<uint32_t> noise_beside_flat(int width, int height, std::mt19937_64& random) {
  std::vector<uint32_t> image = color_noise(width, height, random);
  for (int y = 0; y < height; ++y)
    for (int x = width / kSlices; x < width; ++x)
      image[size_t(y) * size_t(width) + size_t(x)] = pack_rgb30(300, 700, 100);
  return image;
}

// Every slice line flat for its first three quarters and noise after, so the
// guard meets the costly groups at the end of the line
std::vector<uint32_t> flat_then_noise(int width, int height, std::mt19937_64& random) {
  std::vector<uint32_t> image = color_noise(width, height, random);
  int                   slice_width = width / kSlices;
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x)
      if (x % slice_width < 3 * slice_width / 4) image[size_t(y) * size_t(width) + size_t(x)] = pack_rgb30(512, 512, 512);
  return image;
}

// -----------------------------------------------------------------------------
// Every slice width
// -----------------------------------------------------------------------------
// Two lines of noise at each width that is a multiple of 4, the second with
// an above line, through the model and the plain decoder
void check_widths(CheckLog& log, std::mt19937_64& random) {
  bool        ok = true;
  std::string detail;
  for (int width = 4; width <= 2160 && ok; width += 4)
    for (bool bpp10 : {false, true}) {
      SliceEncoder encoder(width, bpp10);
      SliceDecoder decoder(width, bpp10);
      PlainDecoder plain(width);
      PlainEncoder plain_encoder(width);
      for (int line = 0; line < 2 && ok; ++line) {
        std::vector<uint32_t> pixels = color_noise(width, 1, random);
        std::vector<uint8_t>  chunk = encoder.encode_line(pixels.data(), line == 0);
        decoder.decode_chunk(chunk.data(), chunk.size(), line == 0);
        std::vector<Pixel> plain_line = plain.decode(chunk, bpp10, line == 0);
        ok = chunk == plain_encoder.encode(pixels.data(), bpp10, line == 0, false) &&
             chunk.size() == chunk_bytes(width, bpp10) && encoder.last_coded_bits() <= 8 * chunk.size() &&
             decoder.padding_zero() && decoder.recon() == encoder.recon();
        for (int i = 0; ok && i < width; ++i) {
          const Ycc& pixel = encoder.recon()[size_t(i)];
          ok = plain_line[size_t(i)] == Pixel{pixel.y, pixel.co, pixel.cg};
        }
        if (!ok) detail = "width " + std::to_string(width) + (bpp10 ? " at 10 bpp" : " at 8 bpp");
      }
    }
  log.check(ok, "noise lines at every slice width from 4 to 2160 match the plain coders within their chunk", detail);
}

// -----------------------------------------------------------------------------
// Stream file for the PSNR tool
// -----------------------------------------------------------------------------
void write_stream(const std::string& path, const std::vector<std::vector<uint8_t>>& chunks) {
  std::ofstream file(path, std::ios::binary);
  for (const auto& chunk : chunks) file.write(reinterpret_cast<const char*>(chunk.data()), std::streamsize(chunk.size()));
  if (!file) throw std::runtime_error("cannot write " + path);
}

std::string directory_of(const std::string& path) {
  size_t slash = path.find_last_of('/');
  return slash == std::string::npos ? "." : path.substr(0, slash);
}

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  std::string cases = "dv/tests/cases/model_content.txt";
  std::string work = "build/model/content";
  bool        stream_only = false;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--cases") && i + 1 < argc) cases = argv[++i];
    else if (!std::strcmp(argv[i], "--work") && i + 1 < argc) work = argv[++i];
    else if (!std::strcmp(argv[i], "--stream-only")) stream_only = true;
  }
  std::string set_list = directory_of(cases) + "/codec_set.txt";
  std::string adversarial_list = directory_of(cases) + "/codec_adversarial.txt";

  CheckLog        log("model_codec");
  std::mt19937_64 random(0x5eed0c0dec);
  Coverage        coverage;

  try {
    // Stream and expected line for the PSNR tool
    if (stream_only) {
      ContentItem           item = load_content_list(set_list).front();
      std::vector<uint32_t> image = render_content(item, 256, 256, work);
      FrameResult           coded = run_frame(image, 256, 256, false, std::vector<bool>(256, false), coverage);
      write_stream(work + "/" + item.name + "_256x256_8bpp.chunks", coded.chunks);
      std::ofstream expected(work + "/" + item.name + "_256x256_8bpp.expected");
      char          text[160];
      std::snprintf(text, sizeof text, "PSNR %s 256x256 8 bpp %.2f dB, 256 coded lines, 0 copy-above lines, 0 framing errors\n",
                    item.name.c_str(), psnr_10bit(coded.squared_error, coded.samples));
      expected << text;
      log.check(bool(expected) && coded.match && coded.framing, "stream written for " + item.name);
      return log.finish();
    }

    check_tables(log);
    check_hand_worked(log);
    check_transform(log, random);
    check_widths(log, random);

    // Random pixels, copy-above lines and both rates
    for (int width : {64, 256, 2160}) {
      for (int frame = 0; frame < 4; ++frame) {
        bool        bpp10 = frame & 1;
        int         height = 24;
        FrameResult result = run_frame(color_noise(width, height, random), width, height, bpp10,
                                       miss_pattern(height, random, frame == 2), coverage);
        std::string name = "random " + std::to_string(width) + " wide, frame " + std::to_string(frame) +
                           (bpp10 ? ", 10 bpp" : ", 8 bpp");
        log.check(result.match, name + ": plain encoder and decoders agree with the encoder", result.detail);
        log.check(result.framing, name + ": chunk size, padding and bound", result.detail);
      }
    }

    // Synthetic worst cases at 8 and 10 bpp
    for (int width : {256, 2160}) {
      int height = width == 256 ? 64 : 16;
      struct Case {
        std::string           name;
        std::vector<uint32_t> image;
      };
      std::vector<Case> worst = {{"color noise", color_noise(width, height, random)},
                                 {"alternating extremes", alternating(width, height)},
                                 {"noise slice beside flat", noise_beside_flat(width, height, random)},
                                 {"flat then noise in a line", flat_then_noise(width, height, random)}};
      for (const Case& item : worst)
        for (bool bpp10 : {false, true}) {
          FrameResult result = run_frame(item.image, width, height, bpp10, std::vector<bool>(size_t(height), false), coverage);
          size_t      size = 8 * chunk_bytes(width / kSlices, bpp10);
          std::string name = item.name + " " + std::to_string(width) + " wide, " + (bpp10 ? "10 bpp" : "8 bpp");
          log.check(result.match && result.framing && result.most_bits <= size,
                    name + ": decoded in step, largest line " + std::to_string(result.most_bits) + " of " +
                        std::to_string(size) + " bits",
                    result.detail);
          std::printf("INFO model_codec: adversarial PSNR %-24s %4d wide %2d bpp %6.2f dB\n", item.name.c_str(),
                      width, bpp10 ? 10 : 8, psnr_10bit(result.squared_error, result.samples));
        }
    }

    // Lavfi content: the adversarial list, then the test set
    for (const std::string& list : {adversarial_list, set_list}) {
      bool                     adversarial = list == adversarial_list;
      std::vector<ContentItem> items = load_content_list(list);
      for (int width : {256, 2160}) {
        int height = width == 256 ? 256 : 32;
        for (bool bpp10 : {false, true}) {
          double sum = 0.0;
          for (const ContentItem& item : items) {
            std::vector<uint32_t> image = render_content(item, width, height, work);
            std::string name = item.name + " " + std::to_string(width) + " wide, " + (bpp10 ? "10 bpp" : "8 bpp");
            size_t      size = 8 * chunk_bytes(width / kSlices, bpp10);

            FrameResult coded = run_frame(image, width, height, bpp10, std::vector<bool>(size_t(height), false), coverage);
            log.check(coded.match && coded.framing && coded.most_bits <= size, name + ": all lines coded", coded.detail);
            double value = psnr_10bit(coded.squared_error, coded.samples);
            sum += value;
            std::printf("INFO model_codec: %s PSNR %-14s %4d wide %2d bpp %6.2f dB\n",
                        adversarial ? "adversarial" : "set", item.name.c_str(), width, bpp10 ? 10 : 8, value);

            // The stream decoder for the design's chunks gives the same figure
            FramePsnr measured = decode_frame_psnr(coded.chunks, image, width, height, bpp10);
            log.check(measured.error.empty() && measured.framing_errors == 0 && measured.decoded == coded.shown &&
                          measured.squared_error == coded.squared_error,
                      name + ": stream PSNR tool agrees", measured.error);

            // Copy-above lines on line 0 and in between
            if (!adversarial && width == 256) {
              FrameResult mixed = run_frame(image, width, height, bpp10, miss_pattern(height, random, true), coverage);
              log.check(mixed.match && mixed.framing, name + ": with copy-above lines", mixed.detail);
            }
          }
          if (!adversarial) {
            double mean = sum / double(items.size());
            double target = bpp10 ? 46.0 : 40.0;
            char   text[160];
            std::snprintf(text, sizeof text, "set mean PSNR %4d wide %2d bpp %.2f dB, target %.0f dB", width,
                          bpp10 ? 10 : 8, mean, target);
            log.check(mean >= target, text);
          }
        }
      }
    }

    // Every mode and every qp exercised
    for (int mode = 0; mode < 3; ++mode)
      log.check(coverage.modes[mode] > 0, "mode " + std::to_string(mode) + " coded " +
                                              std::to_string(coverage.modes[mode]) + " times");
    for (int qp = 0; qp <= kQpMax; ++qp)
      log.check(coverage.qps[qp] > 0, "qp " + std::to_string(qp) + " used " + std::to_string(coverage.qps[qp]) + " times");
    log.check(coverage.guarded > 0, "budget guard raised the midpoint qp " + std::to_string(coverage.guarded) + " times");
  } catch (const std::exception& error) {
    log.check(false, "exception", error.what());
  }

  return log.finish();
}
