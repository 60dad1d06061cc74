// =============================================================================
// model_warp_test.cpp : warp model checks and accuracy against double
// =============================================================================
#include <cstdio>
#include <cstring>
#include <exception>
#include <random>
#include <string>
#include <vector>

#include "model_check.h"
#include "vgm_content.h"
#include "vgm_gen.h"
#include "vgm_warp.h"
#include "vgm_warp_double.h"

using namespace vgm;

namespace {

constexpr int kOutput = 256;
constexpr int kSource = 320;  // 1.25x oversampled
constexpr int kBands = kOutput / kBandLines;

SrcImage random_image(std::mt19937_64& random, int width, int height) {
  SrcImage image;
  image.width = width;
  image.height = height;
  image.texel.resize(size_t(width) * height);
  for (auto& texel : image.texel) texel = uint32_t(random());
  return image;
}

bool all_equal(const std::vector<uint32_t>& frame, uint32_t value) {
  for (uint32_t pixel : frame)
    if ((pixel & 0x3fffffffu) != value) return false;
  return true;
}

// -----------------------------------------------------------------------------
// Formats and directed cases
// -----------------------------------------------------------------------------
void check_formats(CheckLog& log, std::mt19937_64& random) {
  // Filter
  log.check(filter_channel(0, 1023, 0, 1023, 128, 0) == 512, "filter half way across 0 to 1023");
  log.check(filter_channel(1023, 1023, 1023, 1023, 255, 255) == 1023, "filter of a flat 1023");
  log.check(filter_channel(100, 200, 300, 400, 0, 0) == 100, "filter at fraction zero takes t00");
  log.check(filter_channel(0, 0, 0, 1023, 1, 1) == 0 && filter_channel(0, 0, 0, 1023, 16, 16) == 4,
            "filter rounding near zero");

  // Tiled layout
  log.check(texel_offset(5, 6, 3) == 64 * 4 + 4 * 9, "texel (5, 6) at pitch 3");
  SrcImage             image = random_image(random, 37, 23);
  std::vector<uint8_t> tiled = tile_image(image, 11);
  SrcImage             back = untile_image(tiled.data(), tiled.size(), 37, 23, 11);
  uint32_t             word = image.at(36, 22);
  size_t               at = 64 * (5 * 11 + 9) + 4 * (4 * 2 + 0);
  log.check(back.texel == image.texel && tiled.size() == 64 * 11 * 6 && tiled[at] == (word & 255) &&
                tiled[at + 3] == (word >> 24),
            "tiled buffer layout and round trip");

  // Mesh memory image
  Mesh mesh = identity_mesh(64, 64);
  mesh.at(1, 2) = MeshVertex{0x01020304, -2, -2, 0x1234, 3, -32768};
  std::vector<uint8_t> bytes = serialize_mesh(mesh, 96);
  const uint8_t*       vertex = &bytes[96 + 32];
  const uint8_t        expected[16] = {4, 3, 2, 1, 0xfe, 0xff, 0xff, 0xff,
                                       0xfe, 0xff, 0x34, 0x12, 3, 0, 0, 0x80};
  Mesh                 parsed = parse_mesh(bytes.data(), bytes.size(), mesh.rows, mesh.cols, 96);
  bool                 same_mesh = true;
  for (size_t i = 0; i < mesh.v.size(); ++i)
    same_mesh &= std::memcmp(&mesh.v[i], &parsed.v[i], sizeof(MeshVertex)) == 0;
  log.check(std::memcmp(vertex, expected, 16) == 0 && bytes.size() == 96 * 3 && same_mesh,
            "mesh vertex bytes and round trip");
  log.check(mesh_columns(2160) == 69 && mesh_rows(256) == 9, "mesh sizes");

  // Identity mapping reproduces the source
  SrcImage   source = random_image(random, kOutput, kOutput);
  WarpConfig config;
  config.border_rgb30 = 0x12345678 & 0x3fffffff;
  std::vector<Homography> identity(kBands, Homography::identity());
  std::vector<uint32_t>   frame = warp_frame(source, identity_mesh(kOutput, kOutput, 1.0), identity, config);
  bool                    copy = true;
  for (size_t i = 0; i < frame.size(); ++i) copy &= frame[i] == (source.texel[i] & 0x3fffffffu);
  log.check(copy, "identity mesh and homography copy the source");

  // One pixel at 1.25x: source x 1.25, fraction 64
  Mesh     scaled = identity_mesh(kOutput, kOutput, 1.25);
  uint32_t pixel = warp_pixel(source, scaled, Homography::identity(), 1, 0, 0x1000, false, 0);
  bool     hand = true;
  for (int channel = 0; channel < 3; ++channel) {
    int t1 = component(source.at(1, 0), channel), t2 = component(source.at(2, 0), channel);
    hand &= component(pixel, channel) == (192 * 256 * t1 + 64 * 256 * t2 + 32768) >> 16;
  }
  log.check(hand, "pixel (1, 0) at 1.25x scale");

  // Coordinates entirely outside the buffer
  Homography away = Homography::identity();
  away.h[2] = -5000 * 65536;
  std::vector<Homography> outside(kBands, away);
  config.border_mode = true;
  log.check(all_equal(warp_frame(source, scaled, outside, config), config.border_rgb30),
            "footprints outside the buffer read the border color in border mode");
  config.border_mode = false;
  std::vector<uint32_t> clamped = warp_frame(source, scaled, outside, config);
  bool                  edge = true;
  for (int y = 0; y < kOutput; ++y) {
    int y0 = (320 * y) >> 8, fy = (320 * y) & 255;
    for (int x = 0; x < kOutput; ++x)
      for (int channel = 0; channel < 3; ++channel) {
        int t0 = component(source.at(0, std::min(kOutput - 1, y0)), channel);
        int t1 = component(source.at(0, std::min(kOutput - 1, y0 + 1)), channel);
        int want = ((256 - fy) * 256 * t0 + fy * 256 * t1 + 32768) >> 16;
        edge &= component(clamped[size_t(y) * kOutput + x], channel) == want;
      }
  }
  log.check(edge, "clamp mode repeats the edge column left of the buffer");

  // Invalid channels in clamp mode
  Homography behind = Homography::identity();
  behind.h[8] = -0x10000000;
  log.check(all_equal(warp_frame(source, scaled, std::vector<Homography>(kBands, behind), config),
                      config.border_rgb30),
            "negative W gives the border color in clamp mode");
  Homography low = Homography::identity();
  low.h[8] = (0x1000 << 12) - 1;
  log.check(all_equal(warp_frame(source, scaled, std::vector<Homography>(kBands, low), config),
                      config.border_rgb30),
            "W below W_MIN gives the border color");

  // Mesh row error
  Mesh broken = scaled;
  broken.row_error.assign(broken.rows, 0);
  broken.row_error[2] = 1;
  std::vector<uint32_t> damaged = warp_frame(source, broken, identity, config);
  std::vector<uint32_t> intact = warp_frame(source, scaled, identity, config);
  bool                  rows_ok = true;
  for (int y = 0; y < kOutput; ++y) {
    bool uses = y / 32 == 1 || y / 32 == 2;
    for (int x = 0; x < kOutput; ++x) {
      uint32_t got = damaged[size_t(y) * kOutput + x];
      rows_ok &= uses ? got == config.border_rgb30 : got == intact[size_t(y) * kOutput + x];
    }
  }
  log.check(rows_ok, "mesh row error gives the border color in both cells that use the row");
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

  CheckLog        log("model_warp");
  std::mt19937_64 random(0x3a7b5eed);

  try {
    check_formats(log, random);

    // -------------------------------------------------------------------------
    // Accuracy against the double-precision model
    // -------------------------------------------------------------------------
    double center = kSource / 2.0;
    struct Motion {
      std::string             name;
      std::vector<Homography> bands;
    };
    std::vector<Motion> motions(4);
    motions[0].name = "rotation -20 to 20 deg";
    motions[1].name = "near 90 deg";
    motions[2].name = "random 20 deg, perspective 1e-4";
    motions[3].name = "identity";
    for (int band = 0; band < kBands; ++band) {
      motions[0].bands.push_back(rotation_homography(-20.0 + 40.0 * band / (kBands - 1), center, center));
      motions[1].bands.push_back(rotation_homography(band % 2 ? 90.0 : 88.7, center, center));
      motions[2].bands.push_back(random_homography(random, 20.0, 8.0, 1e-4, center, center));
      motions[3].bands.push_back(Homography::identity());
    }

    std::vector<std::pair<std::string, Mesh>> meshes = {
        {"barrel", barrel_mesh(kOutput, kOutput, kSource, kSource)},
        {"scaled", identity_mesh(kOutput, kOutput, 1.25)}};

    AccuracyHistogram        total;
    std::vector<ContentItem> items = load_content_list(cases);
    for (const ContentItem& item : items) {
      SrcImage source;
      source.width = source.height = kSource;
      source.texel = render_content(item, kSource, kSource, work);
      AccuracyHistogram content;
      for (const auto& mesh : meshes)
        for (const Motion& motion : motions)
          for (bool border : {false, true}) {
            if (mesh.first == "scaled" && motion.name != "identity" && border) continue;
            WarpConfig config;
            config.h_active = config.v_active = kOutput;
            config.border_mode = border;
            config.border_rgb30 = 0x0ff3fc00;
            content.merge(measure_accuracy(source, mesh.second, motion.bands, config));
          }
      std::printf("INFO model_warp: %-10s %llu components, %.5f%% within 1 LSB, max %d LSB\n",
                  item.name.c_str(), (unsigned long long)content.components,
                  100.0 * double(content.within(1)) / double(content.components),
                  content.max_difference);
      total.merge(content);
    }

    std::printf("INFO model_warp: |fixed - double| histogram over all content\n%s\n",
                total.format().c_str());
    double share = double(total.within(1)) / double(total.components);
    char   detail[96];
    std::snprintf(detail, sizeof(detail), "%.5f%% of %llu components", 100.0 * share,
                  (unsigned long long)total.components);
    log.check(total.components > 0 && share >= 0.999, "within 1 LSB of double for 99.9%", detail);
    log.check(total.components > 0 && total.max_difference <= 2, "never more than 2 LSB from double",
              "max " + std::to_string(total.max_difference));
  } catch (const std::exception& error) {
    log.check(false, "exception", error.what());
  }

  return log.finish();
}
