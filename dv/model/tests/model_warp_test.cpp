// =============================================================================
// model_warp_test.cpp : warp model and double-precision model checks
// =============================================================================
#include <cstdio>
#include <cmath>
#include <cstring>
#include <exception>
#include <random>
#include <string>
#include <vector>

#include "model_check.h"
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

// -----------------------------------------------------------------------------
// Per-line homography, poisoned tiles and chromatic meshes
// -----------------------------------------------------------------------------
void check_lines(CheckLog& log, std::mt19937_64& random) {
  double     center = kSource / 2.0;
  Homography first = random_homography(random, 20.0, 8.0, 1e-4, center, center);
  Homography second = random_homography(random, 20.0, 8.0, 1e-4, center, center);

  // End points and exact steps
  bool ends = interpolate_line(first, second, 15) == LineHomography::from(second);
  bool flat = true, steps = true;
  for (int line = 0; line < kBandLines; ++line) {
    flat &= interpolate_line(first, first, line) == LineHomography::from(first);
    LineHomography hom = interpolate_line(first, second, line);
    for (int i = 0; i < 9; ++i)
      steps &= hom.h[i] - int64_t(first.h[i]) * 16 == (int64_t(second.h[i]) - first.h[i]) * (line + 1);
  }
  log.check(ends && flat && steps, "line homography steps by (H_b - H_prev) / 16 and ends at H_b");

  // Four extra fraction bits leave the coordinates of a band homography alone
  Mesh     mesh = chromatic_mesh(kOutput, kOutput, kSource, kSource, 16.0 * kSource / 2700.0);
  SrcImage source = random_image(random, kSource, kSource);
  bool     same = true;
  for (int trial = 0; trial < 4; ++trial) {
    Homography hom = random_homography(random, 20.0, 8.0, 1e-4, center, center);
    if (trial == 3) hom.h[8] = (0x1000 << 12) + 7;
    for (int y = 0; y < kOutput; y += 37)
      for (int x = 0; x < kOutput; x += 3)
        for (int channel = 0; channel < 3; ++channel) {
          Coord a = warp_coord(mesh, hom, x, y, channel, 0x1000);
          Coord b = warp_coord(mesh, LineHomography::from(hom), x, y, channel, 0x1000);
          same &= a.valid == b.valid && (!a.valid || (a.cu == b.cu && a.cv == b.cv));
        }
  }
  log.check(same, "a line homography equal to H_b gives the coordinates of H_b");

  // Mid-band line against the real interpolated matrix in double precision
  double m1[9], m2[9], mid[9];
  homography_to_real(first, m1);
  homography_to_real(second, m2);
  for (int i = 0; i < 9; ++i) mid[i] = m1[i] + (m2[i] - m1[i]) * 8.0 / 16.0;
  LineHomography line7 = interpolate_line(first, second, 7);
  int            near = 0, total = 0;
  for (int y = 0; y < kOutput; y += 29)
    for (int x = 0; x < kOutput; x += 5) {
      // U / W carries a factor 2^-12 from the units of U and W
      Homogeneous point = warp_homogeneous(mesh, line7, x, y, kGreen);
      double px = 4096.0 * double(point.u) / double(point.w), py = 4096.0 * double(point.v) / double(point.w);
      Homogeneous flat_point = warp_homogeneous(mesh, Homography::identity(), x, y, kGreen);
      double qx = 4096.0 * double(flat_point.u) / double(flat_point.w);
      double qy = 4096.0 * double(flat_point.v) / double(flat_point.w);
      double w = mid[6] * qx + mid[7] * qy + mid[8];
      double ux = (mid[0] * qx + mid[1] * qy + mid[2]) / w, vy = (mid[3] * qx + mid[4] * qy + mid[5]) / w;
      ++total;
      if (std::fabs(px - ux) < 1e-6 && std::fabs(py - vy) < 1e-6) ++near;
    }
  log.check(near == total, "line 7 transforms as H_prev + (H_b - H_prev) 8 / 16 in double",
            std::to_string(near) + " of " + std::to_string(total));

  // Restart at band 0 and at a flip band
  std::vector<Homography> bands(kBands);
  for (auto& hom : bands) hom = random_homography(random, 10.0, 4.0, 0.0, center, center);
  std::vector<uint8_t> restart(kBands, 0);
  restart[5] = 1;
  WarpConfig config;
  std::vector<uint32_t> frame = warp_frame_lines(source, mesh, bands, restart, config);
  auto line_of = [&](int y) {
    return std::vector<uint32_t>(frame.begin() + size_t(y) * kOutput, frame.begin() + size_t(y + 1) * kOutput);
  };
  log.check(line_of(80) == warp_line(source, mesh, bands[5], 80, config) &&
                line_of(3) == warp_line(source, mesh, bands[0], 3, config) &&
                line_of(81) == warp_line(source, mesh, LineHomography::from(bands[5]), 81, config) &&
                line_of(97) == warp_line(source, mesh, interpolate_line(bands[5], bands[6], 1), 97, config),
            "interpolation restarts at band 0 and at the flip band");

  // Poisoned tile: border color on the channels whose footprint reads it
  PoisonMap poison;
  poison.columns = kSource / 4;
  poison.rows = kSource / 4;
  poison.tile.assign(size_t(poison.columns) * poison.rows, 0);
  poison.tile[size_t(10) * poison.columns + 12] = 1;
  WarpConfig poisoned = config;
  poisoned.border_rgb30 = 0x2aa55a5a & 0x3fffffff;
  poisoned.poison = &poison;
  Mesh     unit = identity_mesh(kOutput, kOutput, 1.0);
  int      count = 0;
  bool     exact = true;
  for (int y = 30; y < 50; ++y) {
    int                   row = 0;
    std::vector<uint32_t> got = warp_line(source, unit, LineHomography::from(Homography::identity()), y, poisoned, &row);
    count += row;
    for (int x = 0; x < kOutput; ++x) {
      // Identity at fraction zero: the footprint is (x, y) to (x + 1, y + 1)
      bool hit = (x >= 47 && x <= 51) && (y >= 39 && y <= 43);
      exact &= hit ? got[x] == poisoned.border_rgb30 : got[x] == (source.at(x, y) & 0x3fffffffu);
    }
  }
  log.check(exact && count == 25, "footprints that read a poisoned tile give the border color and count",
            std::to_string(count) + " pixels");

  // Chromatic meshes used by the top-level tests
  double full = chromatic_separation(chromatic_mesh(2160, 2160, 2700, 2700, 16.0));
  double ci = chromatic_separation(mesh);
  log.check(full >= 16.0 && ci >= 16.0 * kSource / 2700.0, "red-to-blue separation of the chromatic mesh",
            std::to_string(full) + " texels at full size, " + std::to_string(ci) + " at 256x256");
}

// -----------------------------------------------------------------------------
// Double-precision model
// -----------------------------------------------------------------------------
void check_double(CheckLog& log, std::mt19937_64& random) {
  // Filter by hand: red 0 and 1023 in alternate columns, green and blue 0,
  // border green and blue 255
  SrcImage small;
  small.width = small.height = 2;
  small.texel = {0, 1023, 0, 1023};
  uint32_t border = 0x0ff3fc00;
  bool     inside = false;
  double   quarter = sample_channel_double(small, kRed, RealCoord{true, 0.25, 0.5}, false, border, &inside);
  double   clamped = sample_channel_double(small, kRed, RealCoord{true, 5.75, -3.0}, false, border);
  double   bordered = sample_channel_double(small, kGreen, RealCoord{true, -0.5, 0.0}, true, border);
  double   invalid = sample_channel_double(small, kBlue, RealCoord{false, 0.5, 0.5}, false, border);
  log.check(quarter == 255.75 && inside && clamped == 1023.0 && bordered == 127.5 && invalid == 255.0,
            "double filter by hand, clamp, border and invalid");

  // On a 1/256 grid the 16.8 code and the 8-bit weights are exact, so the
  // fixed model must equal the double model there bit for bit
  Mesh grid = identity_mesh(kOutput, kOutput, 1.25);
  for (MeshVertex& vertex : grid.v) {
    vertex.du_r = -64;
    vertex.dv_r = 32;
    vertex.du_b = 96;
    vertex.dv_b = -160;
  }
  SrcImage   source = random_image(random, kSource, kSource);
  double     center = kSource / 2.0;
  Homography behind = Homography::identity();
  behind.h[8] = -0x10000000;
  std::vector<Homography> homs = {Homography::identity(),
                                  shifted_homography(90.0, center, center, 0.0, 0.0, -6.5, 3.25),
                                  shifted_homography(180.0, center, center, 0.0, 0.0, 14.75, -9.5),
                                  shifted_homography(270.0, center, center, 0.0, 0.0, 0.0, 7.125), behind};
  long differing = 0, inside_pixels = 0, pixels = 0;
  for (const Homography& hom : homs)
    for (bool border_mode : {false, true}) {
      WarpConfig config;
      config.border_mode = border_mode;
      config.border_rgb30 = border;
      std::vector<Homography> bands(kBands, hom);
      std::vector<uint8_t>    restart, flags;
      std::vector<uint32_t>   fixed = warp_frame_lines(source, grid, bands, restart, config);
      std::vector<uint32_t>   reference =
          warp_frame_lines_double(source, grid, bands, restart, config, &flags);
      for (size_t i = 0; i < fixed.size(); ++i) {
        differing += fixed[i] != reference[i];
        inside_pixels += flags[i];
        ++pixels;
      }
    }
  log.check(differing == 0 && inside_pixels > pixels / 2 && inside_pixels < pixels,
            "fixed equals double on a 1/256 grid, rotations by quarter turns, both modes, negative W",
            std::to_string(differing) + " of " + std::to_string(pixels) + " pixels differ, " +
                std::to_string(inside_pixels) + " inside");

  // The unrounded position rounds to the model's exact code, on interpolated
  // lines of a chromatic barrel mesh, away from midpoints
  Mesh mesh = chromatic_mesh(kOutput, kOutput, kSource, kSource, 16.0 * kSource / 2700.0);
  long compared = 0, near_midpoint = 0, mismatches = 0;
  for (int trial = 0; trial < 8; ++trial) {
    Homography     previous = random_homography(random, 20.0, 8.0, 1e-4, center, center);
    Homography     band = random_homography(random, 20.0, 8.0, 1e-4, center, center);
    LineHomography line = interpolate_line(previous, band, trial % kBandLines);
    double         h[9];
    real_homography(line, h);
    for (int y = trial; y < kOutput; y += 7)
      for (int x = 0; x < kOutput; x += 3)
        for (int channel = 0; channel < 3; ++channel) {
          Coord     model = warp_coord(mesh, line, x, y, channel, 0x1000);
          RealCoord real = warp_coord_double(mesh, h, x, y, channel, 0x1000);
          double    tie = std::min(std::fabs(256.0 * real.u - std::floor(256.0 * real.u) - 0.5),
                                   std::fabs(256.0 * real.v - std::floor(256.0 * real.v) - 0.5));
          if (real.valid && tie < 1e-6) {
            ++near_midpoint;
            continue;
          }
          Coord code = round_to_code(real);
          ++compared;
          mismatches += model.valid != code.valid ||
                        (model.valid && (model.cu != code.cu || model.cv != code.cv));
        }
  }
  log.check(mismatches == 0 && compared > 50000, "double position rounds to the model's code",
            std::to_string(compared) + " coordinates, " + std::to_string(near_midpoint) +
                " near a midpoint left out");
}

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main() {
  CheckLog        log("model_warp");
  std::mt19937_64 random(0x3a7b5eed);

  try {
    check_formats(log, random);
    check_lines(log, random);
    check_double(log, random);
  } catch (const std::exception& error) {
    log.check(false, "exception", error.what());
  }

  return log.finish();
}
