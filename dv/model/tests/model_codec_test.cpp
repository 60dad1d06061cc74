// =============================================================================
// model_codec_test.cpp : codec model self-test and PSNR report
// =============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <exception>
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
// Independent decoder
// -----------------------------------------------------------------------------
// Written apart from the model's shared coding loop, so that a fault in that
// loop shows up as a mismatch with the encoder instead of cancelling out.
class PlainDecoder {
 public:
  explicit PlainDecoder(int width) : width_(width) {}

  std::vector<Ycc> decode(const std::vector<uint8_t>& chunk, bool bpp10, bool first_line) {
    if (first_line) has_above_ = false;
    if (chunk[0] == 0x80) {
      if (has_above_) return above_;
      return std::vector<Ycc>(width_, Ycc{512, 0, 0});
    }

    int    n[3] = {bpp10 ? 5 : 3, 2, 2};
    int    qp[3] = {bpp10 ? 2 : 3, 5, 5};
    int    depth[3] = {10, 11, 11};
    int    mid[3] = {512, 0, 0};
    int    low[3] = {0, -1024, -1024};
    size_t bit = 8;
    auto   read = [&](int count) {
      int value = 0;
      for (int i = 0; i < count; ++i, ++bit) value = 2 * value + ((chunk.at(bit / 8) >> (7 - bit % 8)) & 1);
      return value;
    };

    std::vector<std::array<int, 3>> line(width_);
    int                             mode = 0;
    for (int i = 0; i < width_; ++i) {
      if (i % 3 == 0) mode = read(1);
      for (int k = 0; k < 3; ++k) {
        int q = read(n[k]);
        if (q >= (1 << (n[k] - 1))) q -= 1 << n[k];
        int ref = mid[k];
        int shift = depth[k] - n[k];
        if (mode == 0) {
          shift = qp[k];
          int a = i > 0 ? line[i - 1][k] : 0;
          int b = has_above_ ? get(above_[i], k) : 0;
          int c = has_above_ && i > 0 ? get(above_[i - 1], k) : 0;
          if (!has_above_)
            ref = i > 0 ? a : mid[k];
          else if (i == 0)
            ref = b;
          else if (c >= std::max(a, b))
            ref = std::min(a, b);
          else if (c <= std::min(a, b))
            ref = std::max(a, b);
          else
            ref = a + b - c;
        }
        line[i][k] = std::max(low[k], std::min(1023, ref + q * (1 << shift)));
      }
    }

    std::vector<Ycc> result(width_);
    for (int i = 0; i < width_; ++i) result[i] = Ycc{line[i][0], line[i][1], line[i][2]};
    above_ = result;
    has_above_ = true;
    return result;
  }

 private:
  static int get(const Ycc& p, int k) { return k == 0 ? p.y : k == 1 ? p.co : p.cg; }

  int              width_;
  bool             has_above_ = false;
  std::vector<Ycc> above_;
};

// Independent encoder, same spirit: chunk bytes must match the model's
class PlainEncoder {
 public:
  explicit PlainEncoder(int width) : width_(width) {}

  std::vector<uint8_t> encode(const uint32_t* rgb30, bool bpp10, bool first_line, bool missed) {
    if (first_line) has_above_ = false;
    std::vector<uint8_t> chunk(size_t(width_) * (bpp10 ? 10 : 8) / 8, 0);
    if (missed) {
      chunk[0] = 0x80;
      return chunk;
    }

    int    n[3] = {bpp10 ? 5 : 3, 2, 2};
    int    qp[3] = {bpp10 ? 2 : 3, 5, 5};
    int    depth[3] = {10, 11, 11};
    int    mid[3] = {512, 0, 0};
    int    low[3] = {0, -1024, -1024};
    size_t bit = 8;
    auto   write = [&](int value, int count) {
      for (int i = count - 1; i >= 0; --i, ++bit)
        if ((value >> i) & 1) chunk.at(bit / 8) |= uint8_t(0x80 >> (bit % 8));
    };

    std::vector<std::array<int, 3>> line(width_);
    int                             mode = 0;
    bool                            clamped = false;
    for (int i = 0; i < width_; ++i) {
      if (i % 3 == 0) {
        mode = (i > 0 && mode == 0 && clamped) ? 1 : 0;
        clamped = false;
        write(mode, 1);
      }
      int r = rgb30[i] & 1023, g = (rgb30[i] >> 10) & 1023, b = (rgb30[i] >> 20) & 1023;
      int co = r - b, t = b + (co >> 1), cg = g - t, y = t + (cg >> 1);
      int x[3] = {y, co, cg};
      for (int k = 0; k < 3; ++k) {
        int ref = mid[k];
        int shift = depth[k] - n[k];
        if (mode == 0) {
          shift = qp[k];
          int a = i > 0 ? line[i - 1][k] : 0;
          int above = has_above_ ? above_[i][k] : 0;
          int left_above = has_above_ && i > 0 ? above_[i - 1][k] : 0;
          if (!has_above_)
            ref = i > 0 ? a : mid[k];
          else if (i == 0)
            ref = above;
          else
            ref = std::max(std::min(a, above), std::min(std::max(a, above), a + above - left_above));
        }
        int e = x[k] - ref;
        int q = shift > 0 ? (e + (1 << (shift - 1))) >> shift : e;
        int top = (1 << (n[k] - 1)) - 1;
        if (q > top || q < -top - 1) clamped = true;
        q = std::max(-top - 1, std::min(top, q));
        write(q & ((1 << n[k]) - 1), n[k]);
        line[i][k] = std::max(low[k], std::min(1023, ref + q * (1 << shift)));
      }
    }
    above_ = line;
    has_above_ = true;
    return chunk;
  }

 private:
  int                             width_;
  bool                            has_above_ = false;
  std::vector<std::array<int, 3>> above_;
};

struct FrameResult {
  bool        match = true;   // decoder reconstruction equals the encoder's
  bool        framing = true; // chunk sizes, headers and padding
  std::string detail;
  double      squared_error = 0.0;
  size_t      samples = 0;
};

// -----------------------------------------------------------------------------
// One frame through four slice encoders and decoders
// -----------------------------------------------------------------------------
// missed[line] selects a copy-above line. Squared error is taken over coded
// lines only.
void run_frame(const std::vector<uint32_t>& image, int width, int height, bool bpp10,
               const std::vector<bool>& missed, std::vector<SliceEncoder>& encoders,
               std::vector<SliceDecoder>& decoders, std::vector<PlainDecoder>& plain,
               std::vector<PlainEncoder>& plain_encoders, FrameResult& result) {
  int    slice_width = width / kSlices;
  size_t bytes = chunk_bytes(slice_width, bpp10);

  for (int s = 0; s < kSlices; ++s) {
    encoders[s].set_bpp10(bpp10);
    decoders[s].set_bpp10(bpp10);
  }

  for (int line = 0; line < height; ++line) {
    bool first = line == 0;
    for (int s = 0; s < kSlices; ++s) {
      const uint32_t*      source = &image[size_t(line) * width + size_t(s) * slice_width];
      std::vector<uint8_t> chunk = missed[line] ? encoders[s].copy_above_line(first)
                                                : encoders[s].encode_line(source, first);
      std::vector<uint32_t> shown = decoders[s].decode_chunk(chunk.data(), chunk.size(), first);

      if (chunk != plain_encoders[s].encode(source, bpp10, first, missed[line])) {
        if (result.match)
          result.detail += "chunk differs from the independent encoder at line " +
                           std::to_string(line) + " slice " + std::to_string(s) + "; ";
        result.match = false;
      }

      // Framing
      bool header_ok = missed[line] ? chunk[0] == kCopyAboveHeader : chunk[0] == 0;
      if (chunk.size() != bytes || !header_ok || !decoders[s].padding_zero()) {
        if (result.framing)
          result.detail += "framing error at line " + std::to_string(line) + " slice " +
                           std::to_string(s) + "; ";
        result.framing = false;
      }

      // Bit-exact reconstruction
      bool same = encoders[s].recon() == decoders[s].recon() &&
                  encoders[s].recon() == plain[s].decode(chunk, bpp10, first) &&
                  encoders[s].has_above() == decoders[s].has_above() &&
                  encoders[s].above() == decoders[s].above();
      for (int i = 0; same && i < slice_width; ++i)
        same = shown[i] == ycc_to_rgb(encoders[s].recon()[i]);
      if (!same) {
        if (result.match)
          result.detail += "mismatch at line " + std::to_string(line) + " slice " +
                           std::to_string(s) + "; ";
        result.match = false;
      }

      // Error
      if (!missed[line]) {
        for (int i = 0; i < slice_width; ++i) {
          int dr = rgb30_r(shown[i]) - rgb30_r(source[i]);
          int dg = rgb30_g(shown[i]) - rgb30_g(source[i]);
          int db = rgb30_b(shown[i]) - rgb30_b(source[i]);
          result.squared_error += double(dr * dr + dg * dg + db * db);
          result.samples += 3;
        }
      }
    }
  }
}

double psnr(double squared_error, size_t samples) {
  if (squared_error == 0.0) return 99.0;
  double mse = squared_error / double(samples);
  return 10.0 * std::log10(1023.0 * 1023.0 / mse);
}

std::vector<bool> miss_pattern(int height, std::mt19937_64& random, bool first_missed) {
  std::vector<bool> missed(height);
  for (int line = 0; line < height; ++line) missed[line] = random() % 8 == 0;
  missed[0] = first_missed;
  if (height > 3) missed[1] = first_missed;  // two leading copy-above lines
  return missed;
}

// -----------------------------------------------------------------------------
// Hand-worked chunk
// -----------------------------------------------------------------------------
// Slice width 12 at 8 bpp, line 0. Pixel 0 is (1023, 0, 0), so Y = 255,
// Co = 1023, Cg = -511. From the midpoints the residuals quantize to -32, 32
// and -16, which clamp to -4, 1 and -2. Byte 1 is mode 0, 100, 01, 10. The
// clamp forces group 1 into midpoint mode (bit 30), where gray codes as zero.
void check_hand_worked(CheckLog& log) {
  std::vector<uint32_t> line(12, pack_rgb30(512, 512, 512));
  line[0] = line[1] = line[2] = pack_rgb30(1023, 0, 0);

  Ycc red = rgb_to_ycc(line[0]);
  log.check(red == Ycc{255, 1023, -511}, "YCoCg-R of (1023, 0, 0)");

  SliceEncoder         encoder(12, false);
  std::vector<uint8_t> chunk = encoder.encode_line(line.data(), true);
  log.check(chunk.size() == 12, "chunk of 12 bytes at 8 bpp, width 12");
  log.check(chunk[0] == 0x00 && chunk[1] == 0x46, "header and group 0 pixel 0 bits",
            "bytes " + std::to_string(chunk[0]) + " " + std::to_string(chunk[1]));
  log.check(encoder.recon()[0] == Ycc{480, 32, -64}, "pixel 0 reconstruction");
  log.check((chunk[3] & 0x02) != 0, "group 1 in midpoint mode after a clamp");
  log.check(encoder.recon()[3] == Ycc{512, 0, 0}, "midpoint reconstruction of gray");
  log.check(encoder.modes().size() == 4 && encoder.modes()[2] == 0, "group 2 back to predicted");

  // Copy-above on line 0 shows mid-gray
  SliceDecoder          decoder(12, false);
  std::vector<uint8_t>  missed = encoder.copy_above_line(true);
  std::vector<uint32_t> shown = decoder.decode_chunk(missed.data(), missed.size(), true);
  bool                  gray = missed[0] == 0x80;
  for (size_t i = 1; i < missed.size(); ++i) gray &= missed[i] == 0;
  for (uint32_t pixel : shown) gray &= pixel == pack_rgb30(512, 512, 512);
  log.check(gray && !decoder.has_above(), "copy-above first line is mid-gray and leaves no above");

  // Line after a copy-above first line predicts as a first line
  SliceEncoder         fresh(12, false);
  std::vector<uint8_t> after = encoder.encode_line(line.data(), false);
  log.check(after == fresh.encode_line(line.data(), true), "line below a copy-above line 0 has no above");

  // Copy-above in mid-frame keeps the above line
  std::vector<uint32_t> other(12, pack_rgb30(100, 700, 300));
  SliceEncoder          direct(12, false);
  direct.encode_line(line.data(), true);
  std::vector<uint8_t> expected = direct.encode_line(other.data(), false);
  std::vector<Ycc>     kept = encoder.recon();
  encoder.copy_above_line(false);
  log.check(encoder.recon() == kept, "copy-above line shows the last coded line");
  log.check(encoder.encode_line(other.data(), false) == expected, "copy-above line leaves the above line");

  // Sizes
  log.check(chunk_bytes(540, false) == 540 && chunk_bytes(540, true) == 675, "chunk sizes at W = 540");
  log.check(coded_bits(540, false) <= 4320 && coded_bits(540, true) <= 5400, "coded bits fit at W = 540");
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

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  std::string cases = "dv/tests/cases/model_content.txt";
  std::string work = "build/model/content";
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!std::strcmp(argv[i], "--cases")) cases = argv[i + 1];
    if (!std::strcmp(argv[i], "--work")) work = argv[i + 1];
  }

  CheckLog        log("model_codec");
  std::mt19937_64 random(0x5eed0c0dec);

  try {
    check_hand_worked(log);
    check_transform(log, random);

    // Random pixels, several frames per codec instance and a bit-rate change
    for (int width : {48, 256, 2160}) {
      int                       slice_width = width / kSlices;
      std::vector<SliceEncoder> encoders(kSlices, SliceEncoder(slice_width, false));
      std::vector<SliceDecoder> decoders(kSlices, SliceDecoder(slice_width, false));
      std::vector<PlainDecoder> plain(kSlices, PlainDecoder(slice_width));
      std::vector<PlainEncoder> plain_encoders(kSlices, PlainEncoder(slice_width));
      for (int frame = 0; frame < 4; ++frame) {
        bool                  bpp10 = frame & 1;
        int                   height = 32;
        std::vector<uint32_t> image(size_t(width) * height);
        for (auto& pixel : image) pixel = uint32_t(random()) & 0x3fffffffu;
        FrameResult result;
        run_frame(image, width, height, bpp10, miss_pattern(height, random, frame == 2), encoders,
                  decoders, plain, plain_encoders, result);
        std::string name = "random " + std::to_string(width) + " wide, frame " +
                           std::to_string(frame) + (bpp10 ? ", 10 bpp" : ", 8 bpp");
        log.check(result.match, name + " decoders and independent coder agree with the encoder", result.detail);
        log.check(result.framing, name + " chunk framing", result.detail);
      }
    }

    // Content at 256 and 2160 wide
    std::vector<ContentItem> items = load_content_list(cases);
    for (bool bpp10 : {false, true}) {
      double psnr_sum = 0.0;
      int    psnr_count = 0;
      for (const ContentItem& item : items) {
        for (int width : {256, 2160}) {
          int                       height = width == 256 ? 256 : 64;
          std::vector<uint32_t>     image = render_content(item, width, height, work);
          int                       slice_width = width / kSlices;
          std::vector<SliceEncoder> encoders(kSlices, SliceEncoder(slice_width, bpp10));
          std::vector<SliceDecoder> decoders(kSlices, SliceDecoder(slice_width, bpp10));
          std::vector<PlainDecoder> plain(kSlices, PlainDecoder(slice_width));
          std::vector<PlainEncoder> plain_encoders(kSlices, PlainEncoder(slice_width));
          std::string               name =
              item.name + " " + std::to_string(width) + " wide, " + (bpp10 ? "10 bpp" : "8 bpp");

          // All lines coded
          FrameResult coded;
          run_frame(image, width, height, bpp10, std::vector<bool>(height, false), encoders,
                    decoders, plain, plain_encoders, coded);
          log.check(coded.match && coded.framing, name + " all lines coded", coded.detail);
          double value = psnr(coded.squared_error, coded.samples);
          std::printf("INFO model_codec: PSNR %-10s %4d wide %2d bpp %6.2f dB\n", item.name.c_str(),
                      width, bpp10 ? 10 : 8, value);
          if (width == 256) {
            psnr_sum += value;
            ++psnr_count;
          }

          // Copy-above lines in between, first line included
          FrameResult mixed;
          run_frame(image, width, height, bpp10, miss_pattern(height, random, true), encoders,
                    decoders, plain, plain_encoders, mixed);
          log.check(mixed.match && mixed.framing, name + " with copy-above lines", mixed.detail);
        }
      }
      std::printf("INFO model_codec: mean PSNR at %d bpp, 256x256 content: %.2f dB (target %d dB)\n",
                  bpp10 ? 10 : 8, psnr_sum / psnr_count, bpp10 ? 46 : 40);
    }
  } catch (const std::exception& error) {
    log.check(false, "exception", error.what());
  }

  return log.finish();
}
