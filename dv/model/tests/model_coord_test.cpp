// =============================================================================
// model_coord_test.cpp : exactness of the warp coordinate codes
// =============================================================================
#include <cstdio>
#include <exception>
#include <random>
#include <string>

#include "model_check.h"
#include "vgm_gen.h"
#include "vgm_warp.h"
#include "vgm_warp_double.h"

using namespace vgm;

namespace {

using Wide = __int128;

// -----------------------------------------------------------------------------
// Second formulation
// -----------------------------------------------------------------------------
// Interpolates the vertex positions bilinearly first and transforms once, which
// gives the same rational values. The code comes from a long double estimate
// corrected by exact midpoint comparisons, and validity from a floor of W.
Coord reference_coord(const Mesh& mesh, const Homography& hom, int x, int y, int channel,
                      uint32_t w_min) {
  int r = y / 32, a = y % 32, c = x / 32, b = x % 32;

  auto position = [&](int row, int column, Wide& px, Wide& py) {
    const MeshVertex& vertex = mesh.at(row, column);
    int offset_u = channel == kRed ? vertex.du_r : channel == kBlue ? vertex.du_b : 0;
    int offset_v = channel == kRed ? vertex.dv_r : channel == kBlue ? vertex.dv_b : 0;
    px = Wide(vertex.u) + Wide(offset_u) * 256;
    py = Wide(vertex.v) + Wide(offset_v) * 256;
  };

  // Bilinear position in units of 2^-26
  Wide x00, y00, x01, y01, x10, y10, x11, y11;
  position(r, c, x00, y00);
  position(r, c + 1, x01, y01);
  position(r + 1, c, x10, y10);
  position(r + 1, c + 1, x11, y11);
  Wide w00 = (32 - a) * (32 - b), w01 = (32 - a) * b, w10 = a * (32 - b), w11 = a * b;
  Wide px = w00 * x00 + w01 * x01 + w10 * x10 + w11 * x11;
  Wide py = w00 * y00 + w01 * y01 + w10 * y10 + w11 * y11;

  // U, V in units of 2^-54, W in units of 2^-66
  const int32_t* h = hom.h;
  Wide           u = Wide(h[0]) * px + Wide(h[1]) * py + (Wide(h[2]) << 38);
  Wide           v = Wide(h[3]) * px + Wide(h[4]) * py + (Wide(h[5]) << 38);
  Wide           w = Wide(h[6]) * px + Wide(h[7]) * py + (Wide(h[8]) << 38);

  Coord coord{false, 0, 0};
  if (w <= 0) return coord;
  Wide whole = w >> 50;  // floor(W 2^16), W_MIN is an integer
  if (whole < Wide(w_min)) return coord;
  if (!mesh.row_error.empty() && (mesh.row_error[r] || mesh.row_error[r + 1])) return coord;
  coord.valid = true;

  auto code = [&](Wide numerator) {
    long double estimate = (long double)numerator / (long double)w * 1048576.0L;
    estimate = std::min(1.0e12L, std::max(-1.0e12L, estimate));
    Wide q = Wide(std::floor(estimate + 0.5L));
    // q is right when (2q - 1) W <= 2^21 U < (2q + 1) W
    Wide target = numerator * (Wide(1) << 21);
    while ((2 * q + 1) * w <= target) ++q;
    while ((2 * q - 1) * w > target) --q;
    return int32_t(std::min(Wide(8388607), std::max(Wide(-8388608), q)));
  };
  coord.cu = code(u);
  coord.cv = code(v);
  return coord;
}

bool same(const Coord& left, const Coord& right) {
  if (left.valid != right.valid) return false;
  return !left.valid || (left.cu == right.cu && left.cv == right.cv);
}

std::string describe(const Coord& coord) {
  if (!coord.valid) return "invalid";
  return "(" + std::to_string(coord.cu) + ", " + std::to_string(coord.cv) + ")";
}

Mesh uniform_mesh(int size, int32_t u, int32_t v) {
  Mesh mesh = identity_mesh(size, size, 1.0);
  for (auto& vertex : mesh.v) vertex = MeshVertex{u, v, 0, 0, 0, 0};
  return mesh;
}

Homography scaled_identity(int32_t diagonal) {
  Homography hom{};
  hom.h[0] = hom.h[4] = diagonal;
  hom.h[8] = diagonal;
  return hom;
}

}  // namespace

int main() {
  CheckLog        log("model_coord");
  std::mt19937_64 random(0xc00d5eed);

  try {
    // -------------------------------------------------------------------------
    // Random meshes and homographies
    // -------------------------------------------------------------------------
    {
      long compared = 0, mismatches = 0, valid = 0, double_differs = 0;
      std::string first_failure;
      for (int trial = 0; trial < 400; ++trial) {
        Mesh mesh = random_mesh(random, 256, 256, trial % 2 ? 32767.0 : 3000.0);
        Homography hom;
        if (trial % 4 == 0) {
          for (auto& coefficient : hom.h) coefficient = int32_t(random());
        } else {
          hom = random_homography(random, 180.0, 4000.0, trial % 4 == 1 ? 1.9e-3 : 1e-4, 1350.0,
                                  1350.0);
        }
        uint32_t w_min = trial % 3 == 0 ? 0 : uint32_t(random() % 0x20000);
        for (int sample = 0; sample < 500; ++sample) {
          int   x = int(random() % 256), y = int(random() % 256), channel = int(random() % 3);
          Coord model = warp_coord(mesh, hom, x, y, channel, w_min);
          Coord reference = reference_coord(mesh, hom, x, y, channel, w_min);
          ++compared;
          valid += model.valid;
          if (!same(model, reference)) {
            if (!mismatches++)
              first_failure = "trial " + std::to_string(trial) + " pixel (" + std::to_string(x) +
                              ", " + std::to_string(y) + ") channel " + std::to_string(channel) +
                              " model " + describe(model) + " reference " + describe(reference);
          }
          double_differs += !same(model, round_to_code(warp_coord_double(mesh, hom, x, y, channel, w_min)));
        }
      }
      log.check(mismatches == 0 && valid > compared / 4,
                "random inputs, " + std::to_string(compared) + " coordinates, " +
                    std::to_string(valid) + " valid",
                first_failure);
      std::printf("INFO model_coord: double model differs on %ld of %ld random coordinates\n",
                  double_differs, compared);
    }

    // -------------------------------------------------------------------------
    // Exact midpoints
    // -------------------------------------------------------------------------
    {
      // u = k + 1/512 rounds up to 256k + 1, u = -(k + 1/512) to -256k
      bool        ok = true;
      std::string detail;
      for (int k : {0, 1, 7, 100, 2699, 32000}) {
        for (int32_t diagonal : {0x10000000, 0x30000000, 0x08000000}) {
          Homography hom = scaled_identity(diagonal);
          Mesh       positive = uniform_mesh(64, k * 65536 + 128, k * 65536 + 128);
          Mesh       negative = uniform_mesh(64, -(k * 65536 + 128), -(k * 65536 + 128));
          for (int channel = 0; channel < 3; ++channel) {
            Coord up = warp_coord(positive, hom, 17, 45, channel, 0x1000);
            Coord down = warp_coord(negative, hom, 17, 45, channel, 0x1000);
            bool  pass = up.valid && up.cu == 256 * k + 1 && up.cv == 256 * k + 1 && down.valid &&
                        down.cu == -256 * k && down.cv == -256 * k;
            pass &= same(up, reference_coord(positive, hom, 17, 45, channel, 0x1000));
            if (!pass && ok) detail = "k " + std::to_string(k) + " " + describe(up) + " " + describe(down);
            ok &= pass;
          }
        }
      }
      log.check(ok, "vertex positions at exact midpoints round up", detail);

      // Horizontal interpolation at b = 16 between 0 and (2k + 1) / 256 texel
      ok = true;
      detail.clear();
      for (int k : {0, 3, 250}) {
        Mesh mesh = uniform_mesh(64, 0, 0);
        for (int r = 0; r < mesh.rows; ++r) mesh.at(r, 1).u = (2 * k + 1) * 256;
        Coord coord = warp_coord(mesh, Homography::identity(), 16, 5, kGreen, 0x1000);
        bool  pass = coord.valid && coord.cu == k + 1 && coord.cv == 0;
        if (!pass && ok) detail = "k " + std::to_string(k) + " " + describe(coord);
        ok &= pass;
      }
      log.check(ok, "interpolated midpoints round up", detail);

      // Red offset landing on a midpoint, negative side
      Mesh mesh = uniform_mesh(64, -5 * 65536, 3 * 65536);
      for (auto& vertex : mesh.v) vertex.dv_b = int16_t(-1);  // v - 1/256 texel
      Coord blue = warp_coord(mesh, Homography::identity(), 40, 40, kBlue, 0x1000);
      log.check(blue.valid && blue.cu == -1280 && blue.cv == 767, "blue offset of -1/256 texel",
                describe(blue));
    }

    // -------------------------------------------------------------------------
    // Saturation
    // -------------------------------------------------------------------------
    {
      Mesh  top = uniform_mesh(64, 0x7fffffff, int32_t(0x80000000));
      Coord coord = warp_coord(top, Homography::identity(), 3, 3, kGreen, 0x1000);
      log.check(coord.valid && coord.cu == 8388607 && coord.cv == -8388608,
                "largest mesh positions saturate high and stay exact low", describe(coord));

      Coord scaled = warp_coord(top, scaled_identity(0x20000000), 3, 3, kGreen, 0x1000);
      Homography doubled = Homography::identity();
      doubled.h[0] = doubled.h[4] = 0x20000000;
      Coord twice = warp_coord(top, doubled, 3, 3, kGreen, 0x1000);
      log.check(scaled.valid && scaled.cu == 8388607 && scaled.cv == -8388608 && twice.valid &&
                    twice.cu == 8388607 && twice.cv == -8388608,
                "scaled coordinates saturate both ways", describe(scaled) + " " + describe(twice));

      // W of one code unit with W_MIN = 0
      Homography tiny = Homography::identity();
      tiny.h[8] = 1;
      Mesh  near = uniform_mesh(64, 65536, -65536);
      Coord far = warp_coord(near, tiny, 9, 9, kGreen, 0);
      log.check(far.valid && far.cu == 8388607 && far.cv == -8388608, "tiny positive W saturates",
                describe(far));

      Homography zero{};
      log.check(!warp_coord(near, zero, 9, 9, kGreen, 0).valid, "W = 0 is invalid with W_MIN = 0");
      tiny.h[8] = -1;
      log.check(!warp_coord(near, tiny, 9, 9, kGreen, 0).valid, "negative W is invalid");
    }

    // -------------------------------------------------------------------------
    // W at and around W_MIN
    // -------------------------------------------------------------------------
    {
      bool        ok = true;
      std::string detail;
      Mesh        mesh = uniform_mesh(64, 100 * 65536, 50 * 65536);
      for (uint32_t w_min : {1u, 0x1000u, 0x10000u, 0x7ffffu}) {
        Homography hom = Homography::identity();
        hom.h[8] = int32_t(w_min << 12);  // W = W_MIN exactly
        Coord at = warp_coord(mesh, hom, 5, 5, kRed, w_min);
        hom.h[8] -= 1;
        Coord below = warp_coord(mesh, hom, 5, 5, kRed, w_min);
        bool  pass = at.valid && !below.valid;
        if (!pass && ok) detail = "W_MIN " + std::to_string(w_min);
        ok &= pass;
      }
      log.check(ok, "W equal to W_MIN is valid, one unit below is not", detail);

      // Random W, W_MIN set to floor and floor + 1 of W 2^16
      long checked = 0, errors = 0;
      for (int trial = 0; trial < 20000; ++trial) {
        Mesh       random_vertices = random_mesh(random, 64, 64, 3000.0);
        Homography hom = random_homography(random, 30.0, 100.0, 1.9e-3, 1350.0, 1350.0);
        hom.h[8] = int32_t(random() % 0x20000000);
        int         x = int(random() % 64), y = int(random() % 64), channel = int(random() % 3);
        Homogeneous point = warp_homogeneous(random_vertices, hom, x, y, channel);
        if (point.w <= 0 || (point.w >> 50) >= (Wide(1) << 32) - 1) continue;
        uint32_t floor_w = uint32_t(point.w >> 50);
        Coord    at = warp_coord(random_vertices, hom, x, y, channel, floor_w);
        Coord    above = warp_coord(random_vertices, hom, x, y, channel, floor_w + 1);
        ++checked;
        errors += !at.valid || above.valid;
        errors += !same(at, reference_coord(random_vertices, hom, x, y, channel, floor_w));
      }
      log.check(errors == 0 && checked > 10000,
                "random W against W_MIN at its boundary, " + std::to_string(checked) + " cases");
    }
  } catch (const std::exception& error) {
    log.check(false, "exception", error.what());
  }

  return log.finish();
}
