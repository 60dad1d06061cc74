// =============================================================================
// tb_coord_gen.cpp : coordinate generator unit testbench
// =============================================================================
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vvgm_coord_gen.h"
#include "Vvgm_coord_gen___024root.h"
#include "tb_common.h"
#include "tb_coord_ref.h"
#include "tb_trace_check.h"
#include "verilated.h"
#include "vgm_warp.h"

namespace {

#ifndef SEG_PIXELS
#define SEG_PIXELS 16
#endif
constexpr int kSegPixels = SEG_PIXELS;

// -----------------------------------------------------------------------------
// Port layouts
// -----------------------------------------------------------------------------
const int kLineWords = (coord_line_map().width() + 31) / 32;
const int kPairWords = (coord_pair_map().width() + 31) / 32;
const char* const kSrcFields[] = {"base", "pitch", "width", "height", "border_mode", "border_color"};

// -----------------------------------------------------------------------------
// Scenarios
// -----------------------------------------------------------------------------
struct Scenario {
  std::string                  name;
  int                          h = 256, v = 64;
  uint32_t                     w_min = 0x1000;
  vgm::Mesh                    mesh;
  std::vector<vgm::Homography> hom;
  int                          ready_pct = 100;
  int                          mesh_delay_max = 0;
  bool                         measure_rate = false;
  bool                         with_abort = false;
  int                          abort_line = -1;   // one abort of this line at the output
  int                          abort_x = 0;       // output pixel of the abort
  int                          abort_stall = 0;   // cycles the output blocks after it
  int                          ties = 0;          // pixels expected to be exact ties
  int                          saturated = 0;     // coordinates expected to saturate
  uint64_t                     reset_after = 0;   // pairs before a reset in mid-traffic
  std::set<int>                flip_bands;        // H_prev = H_b, as at band 0
  int                          line_gap_pct = 0;  // cycles without a line offered

  // Prefetch trace
  int                          lookahead = 3;
  int                          src_w = 0, src_h = 0;  // zero: output size plus 40
  bool                         border = false;
  uint32_t                     border_color = 0x2aaaaaaa;  // band number added by XOR
  int                          trace_ready_pct = 70;
  int                          flip_band = -1;       // armed flip with two poses
  vgm::Homography              flip_hom[2];
  TraceBuffer                  flip_buffer{0, 0, false};
  int                          flip_new_after = -1;  // run-0 segments before the newer pose
  uint64_t                     block_from = 0;       // pairs before the output blocks
  int                          block_cycles = 0;
  bool                         measure_cover = false;  // tiles named per line against touched
  bool                         peek_stale = false;     // the next frame's first pose comes late

  TraceBuffer buffer() const {
    return TraceBuffer{src_w ? src_w : h + 40, src_h ? src_h : v + 40, border};
  }

  // Homography of output line y
  LineHom hom_of_line(int y) const {
    int band = y / 16;
    bool restart = band == 0 || flip_bands.count(band);
    return line_hom(restart ? hom[band] : hom[band - 1], hom[band], y % 16);
  }
};

std::mt19937_64 rng(0x5eed0c00d);

int    rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
double rand_real(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); }

int32_t fix(double value, int frac) { return int32_t(std::llround(std::ldexp(value, frac))); }

vgm::Mesh make_mesh(int h, int v) {
  vgm::Mesh mesh;
  mesh.rows = vgm::mesh_rows(v);
  mesh.cols = vgm::mesh_columns(h);
  mesh.v.assign(size_t(mesh.rows) * mesh.cols, vgm::MeshVertex{});
  return mesh;
}

vgm::Homography rotation(double degrees, double cx, double cy, double scale = 1.0) {
  double t = degrees * M_PI / 180.0, c = std::cos(t) * scale, s = std::sin(t) * scale;
  vgm::Homography hom{};
  hom.h[0] = fix(c, 28);
  hom.h[1] = fix(-s, 28);
  hom.h[2] = fix(cx - c * cx + s * cy, 16);
  hom.h[3] = fix(s, 28);
  hom.h[4] = fix(c, 28);
  hom.h[5] = fix(cy - s * cx - c * cy, 16);
  hom.h[8] = 1 << 28;
  return hom;
}

void fill_grid(vgm::Mesh& mesh, double offset) {
  for (int r = 0; r < mesh.rows; r++)
    for (int c = 0; c < mesh.cols; c++) {
      mesh.at(r, c).u = fix(32.0 * c + offset, 16);
      mesh.at(r, c).v = fix(32.0 * r + offset, 16);
    }
}

std::vector<Scenario> build_scenarios() {
  std::vector<Scenario> list;

  {
    Scenario s;
    s.name = "identity";
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.0);
    s.hom.assign(s.v / 16, vgm::Homography::identity());
    s.measure_rate = true;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "barrel_chroma";
    s.h = 208;
    s.mesh = make_mesh(s.h, s.v);
    double cx = s.h / 2.0, cy = s.v / 2.0;
    for (int r = 0; r < s.mesh.rows; r++)
      for (int c = 0; c < s.mesh.cols; c++) {
        double x = 32.0 * c - cx, y = 32.0 * r - cy, rr = (x * x + y * y) / (cx * cx);
        double k = 1.25 * (1.0 + 0.22 * rr);
        auto&  vertex = s.mesh.at(r, c);
        vertex.u = fix(1.25 * cx + x * k, 16);
        vertex.v = fix(1.25 * cy + y * k, 16);
        vertex.du_r = int16_t(fix(-0.012 * x * k, 8));
        vertex.dv_r = int16_t(fix(-0.012 * y * k, 8));
        vertex.du_b = int16_t(fix(0.017 * x * k, 8));
        vertex.dv_b = int16_t(fix(0.017 * y * k, 8));
      }
    for (int b = 0; b < s.v / 16; b++) s.hom.push_back(rotation(rand_real(-3, 3), 130, 40));
    s.ready_pct = 70;
    s.mesh_delay_max = 20;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "rotation_20";
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.25);
    s.block_from = 20 * 128;
    s.block_cycles = 6000;
    for (int b = 0; b < s.v / 16; b++)
      s.hom.push_back(rotation((b % 2 ? 1 : -1) * rand_real(10, 20), 128, 32));
    s.ready_pct = 85;
    s.mesh_delay_max = 5;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "near_90";
    s.h = 128;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.5);
    for (int b = 0; b < s.v / 16; b++) s.hom.push_back(rotation(rand_real(87.0, 90.0), 64, 32));
    s.hom[0] = rotation(90.0, 64, 32);
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "perspective";
    s.lookahead = 6;
    s.border = true;
    s.src_w = 200;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.125);
    for (int b = 0; b < s.v / 16; b++) {
      vgm::Homography hom = rotation(rand_real(-8, 8), 128, 32, rand_real(0.9, 1.1));
      hom.h[6] = fix(rand_real(-1.9e-3, 1.9e-3), 40);
      hom.h[7] = fix(rand_real(-1.9e-3, 1.9e-3), 40);
      hom.h[8] = fix(rand_real(0.8, 1.2), 28);
      s.hom.push_back(hom);
    }
    s.ready_pct = 90;
    s.mesh_delay_max = 3;
    list.push_back(s);
  }
  {
    // W = 2^-10 u + 0.375 crosses W_MIN = 0.5 exactly at u = 128
    Scenario s;
    s.name = "w_near_min";
    s.w_min = 0x8000;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.0);
    vgm::Homography hom = vgm::Homography::identity();
    hom.h[6] = 1 << 30;
    hom.h[8] = fix(0.375, 28);
    s.hom.push_back(hom);
    for (int b = 1; b < s.v / 16; b++) {
      vgm::Homography other = rotation(rand_real(-5, 5), 128, 32);
      other.h[6] = fix(rand_real(1.0e-3, 1.9e-3), 40);
      other.h[8] = fix(0.5 - 128 * std::ldexp(other.h[6], -40), 28);
      s.hom.push_back(other);
    }
    list.push_back(s);
  }
  {
    // Every pixel of band 0 and 1 lies exactly halfway between two codes
    Scenario s;
    s.name = "ties";
    s.h = 128;
    s.mesh = make_mesh(s.h, s.v);
    for (int r = 0; r < s.mesh.rows; r++)
      for (int c = 0; c < s.mesh.cols; c++) {
        s.mesh.at(r, c).u = (32 * c - 40) * 65536 + 128;
        s.mesh.at(r, c).v = (32 * r - 20) * 65536 - 128;
        s.mesh.at(r, c).du_r = 1;
        s.mesh.at(r, c).dv_b = -1;
      }
    vgm::Homography doubled{};
    doubled.h[0] = doubled.h[4] = doubled.h[8] = 1 << 29;
    vgm::Homography shifted = vgm::Homography::identity();
    shifted.h[2] = 128 * 3;
    shifted.h[5] = -128;
    s.hom = {vgm::Homography::identity(), doubled, shifted, doubled};
    s.flip_bands = {1, 2, 3};
    s.ties = 1;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "saturation";
    s.h = 128;
    s.mesh = make_mesh(s.h, s.v);
    for (int r = 0; r < s.mesh.rows; r++)
      for (int c = 0; c < s.mesh.cols; c++) {
        int64_t up = int64_t(INT32_MAX) - int64_t(c) * 1900 - r * 7;
        s.mesh.at(r, c).u = (r % 2) ? int32_t(up) : int32_t(-up - 1);
        s.mesh.at(r, c).v = int32_t(int64_t(INT32_MIN) + int64_t(c) * 1700 + r * 5);
        s.mesh.at(r, c).du_r = 32767;
        s.mesh.at(r, c).du_b = -32768;
      }
    vgm::Homography scale8{};
    scale8.h[0] = scale8.h[4] = INT32_MAX;
    scale8.h[8] = 1 << 28;
    vgm::Homography small_w = vgm::Homography::identity();
    small_w.h[8] = 1 << 25;
    small_w.h[6] = 3;
    s.hom = {vgm::Homography::identity(), scale8, small_w, vgm::Homography::identity()};
    s.flip_bands = {2};
    s.saturated = 1;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "random_moderate";
    s.h = 160;
    s.w_min = uint32_t(rand_int(0, 0x10000));
    s.mesh = make_mesh(s.h, s.v);
    for (auto& vertex : s.mesh.v) {
      vertex.u = fix(rand_real(-100, 3000), 16) ^ rand_int(0, 255);
      vertex.v = fix(rand_real(-100, 3000), 16) ^ rand_int(0, 255);
      vertex.du_r = int16_t(rand_int(-600, 600));
      vertex.dv_r = int16_t(rand_int(-600, 600));
      vertex.du_b = int16_t(rand_int(-600, 600));
      vertex.dv_b = int16_t(rand_int(-600, 600));
    }
    for (int b = 0; b < s.v / 16; b++) {
      vgm::Homography hom{};
      for (int i : {0, 1, 3, 4}) hom.h[i] = fix(rand_real(-2, 2), 28) ^ rand_int(0, 65535);
      hom.h[2] = fix(rand_real(-2000, 2000), 16);
      hom.h[5] = fix(rand_real(-2000, 2000), 16);
      hom.h[6] = fix(rand_real(-1.9e-3, 1.9e-3), 40) ^ rand_int(0, 65535);
      hom.h[7] = fix(rand_real(-1.9e-3, 1.9e-3), 40) ^ rand_int(0, 65535);
      hom.h[8] = fix(rand_real(0.5, 4), 28) ^ rand_int(0, 65535);
      s.hom.push_back(hom);
    }
    s.ready_pct = 60;
    s.mesh_delay_max = 30;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "random_full";
    s.h = 160;
    s.v = 96;
    s.w_min = uint32_t(rand_int(0, 0x20000));
    s.mesh = make_mesh(s.h, s.v);
    s.mesh.row_error.assign(s.mesh.rows, 0);
    for (auto& vertex : s.mesh.v) {
      vertex.u = int32_t(rng());
      vertex.v = int32_t(rng() >> 20) - (1 << 11);
      vertex.du_r = int16_t(rng());
      vertex.dv_r = int16_t(rng());
      vertex.du_b = int16_t(rng());
      vertex.dv_b = int16_t(rng());
    }
    s.mesh.row_error[3] = 1;
    for (int b = 0; b < s.v / 16; b++) {
      vgm::Homography hom{};
      for (int i = 0; i < 9; i++) hom.h[i] = int32_t(rng());
      if (b % 2) {
        hom.h[6] >>= rand_int(16, 31);
        hom.h[7] >>= rand_int(16, 31);
        hom.h[8] = int32_t(rng() >> 33);
      }
      s.hom.push_back(hom);
    }
    s.ready_pct = 50;
    s.mesh_delay_max = 40;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "abort";
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.375);
    for (int b = 0; b < s.v / 16; b++) s.hom.push_back(rotation(rand_real(-20, 20), 128, 32));
    s.with_abort = true;
    s.ready_pct = 80;
    s.mesh_delay_max = 8;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "reset_mid";
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.0);
    for (int b = 0; b < s.v / 16; b++) s.hom.push_back(rotation(rand_real(-20, 20), 128, 32));
    s.ready_pct = 70;
    s.mesh_delay_max = 10;
    s.reset_after = 3000;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "full_width";
    s.h = 2160;
    s.v = 16;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.0);
    for (auto& vertex : s.mesh.v) vertex.u += rand_int(-20000, 20000), vertex.du_b = 77;
    s.hom.push_back(rotation(rand_real(-20, 20), 1080, 8));
    s.measure_rate = true;
    list.push_back(s);
  }
  {
    // Large changes between bands, with a flip band that restarts the blend
    Scenario s;
    s.name = "interp_flip";
    s.h = 192;
    s.v = 96;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.0625);
    for (auto& vertex : s.mesh.v) vertex.du_r = int16_t(rand_int(-900, 900)), vertex.dv_b = 300;
    for (int b = 0; b < s.v / 16; b++) {
      vgm::Homography hom = rotation(rand_real(-25, 25), 96, 48, rand_real(0.8, 1.25));
      hom.h[6] = fix(rand_real(-1.5e-3, 1.5e-3), 40) ^ rand_int(0, 4095);
      hom.h[7] = fix(rand_real(-1.5e-3, 1.5e-3), 40) ^ rand_int(0, 4095);
      hom.h[8] = fix(rand_real(0.7, 1.4), 28) ^ rand_int(0, 4095);
      hom.h[2] ^= rand_int(0, 65535);
      s.hom.push_back(hom);
    }
    s.flip_bands = {4};
    s.flip_band = 4;
    s.flip_hom[0] = rotation(rand_real(-25, 25), 150, 90, rand_real(0.8, 1.25));
    s.flip_hom[1] = rotation(rand_real(-25, 25), 150, 90, rand_real(0.8, 1.25));
    s.flip_hom[1].h[6] = fix(1.2e-3, 40);
    s.flip_buffer = TraceBuffer{300, 180, true};
    // The flip trace takes only the time the lookahead leaves, so the pixel
    // path is slow enough for both runs to finish before the flip band
    s.ready_pct = 40;
    s.mesh_delay_max = 6;
    s.line_gap_pct = 30;
    list.push_back(s);
  }
  {
    // A newer flip pose arrives while the first flip line is being traced
    Scenario s;
    s.name = "flip_restart";
    s.v = 96;
    s.lookahead = 5;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.5);
    for (int b = 0; b < s.v / 16; b++) s.hom.push_back(rotation(rand_real(-15, 15), 128, 48));
    s.flip_bands = {5};
    s.flip_band = 5;
    s.flip_hom[0] = rotation(rand_real(-15, 15), 200, 60);
    s.flip_hom[1] = rotation(rand_real(-15, 15), 200, 60, 1.1);
    s.flip_new_after = 6;
    s.flip_buffer = TraceBuffer{400, 200, false};
    s.ready_pct = 45;
    s.trace_ready_pct = 50;
    list.push_back(s);
  }
  {
    Scenario s;
    s.name = "rate_rotated";
    s.h = 128;
    s.v = 96;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.0);
    for (int b = 0; b < s.v / 16; b++) s.hom.push_back(rotation(rand_real(-20, 20), 64, 48));
    s.measure_rate = true;
    list.push_back(s);
  }
  {
    // A line dropped in mid-cell while the cache blocks, so the queue is
    // refilled with the next line before the steppers move on
    Scenario s;
    s.name = "full_width_abort";
    s.h = 2160;
    s.v = 16;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.25);
    for (auto& vertex : s.mesh.v) vertex.v += rand_int(-30000, 30000), vertex.dv_r = -50;
    s.hom.push_back(rotation(rand_real(-20, 20), 1080, 8));
    s.with_abort = true;
    s.abort_line = 5;
    s.abort_x = 614;
    s.abort_stall = 300;
    list.push_back(s);
  }
  {
    // Every field at the end of its format: the widest U, V and W, W through
    // zero and a W of one step, with no W_MIN. No random draws, so the other
    // scenarios keep their sequences.
    Scenario s;
    s.name = "extremes";
    s.h = 128;
    s.w_min = 0;
    s.mesh = make_mesh(s.h, s.v);
    for (int r = 0; r < s.mesh.rows; r++)
      for (int c = 0; c < s.mesh.cols; c++) {
        auto& vertex = s.mesh.at(r, c);
        vertex.u = ((r + c) % 2) ? INT32_MAX : INT32_MIN;
        vertex.v = (r % 2) ? INT32_MIN : INT32_MAX;
        vertex.du_r = (c % 2) ? INT16_MAX : INT16_MIN;
        vertex.dv_r = (r % 2) ? INT16_MIN : INT16_MAX;
        vertex.du_b = (c % 2) ? INT16_MIN : INT16_MAX;
        vertex.dv_b = ((r + c) % 2) ? INT16_MAX : INT16_MIN;
      }
    vgm::Homography widest{}, through_zero{}, one_step{}, sign_flip{};
    for (int i = 0; i < 9; i++) widest.h[i] = (i % 2) ? INT32_MIN : INT32_MAX;
    widest.h[6] = widest.h[7] = widest.h[8] = INT32_MAX;
    through_zero = widest;
    through_zero.h[6] = through_zero.h[7] = INT32_MIN;
    one_step.h[0] = one_step.h[4] = INT32_MAX;
    one_step.h[2] = INT32_MIN;
    one_step.h[5] = INT32_MAX;
    one_step.h[8] = 1;
    sign_flip.h[0] = sign_flip.h[4] = INT32_MIN;
    sign_flip.h[6] = 1;
    sign_flip.h[7] = -1;
    s.hom = {widest, through_zero, one_step, sign_flip};
    s.saturated = 1;
    list.push_back(s);
  }
  {
    // The midpoint test at its widest W, about 2^77 in the generator's units,
    // with U = c W exactly. Odd multiples of 1/512 texel for c put every
    // coordinate on a midpoint, positive ones rounding away from zero and
    // negative ones towards it. Bands 2 and 3 move h02 by one step either
    // way, so u lands just above or just below its midpoint by the smallest
    // difference the format allows. The 144-pixel line ends in a half cell at
    // the mesh's last column. No random draws.
    Scenario s;
    s.name = "ties_widest";
    s.h = 144;
    s.w_min = 0;
    s.mesh = make_mesh(s.h, s.v);
    for (int r = 0; r < s.mesh.rows; r++)
      for (int c = 0; c < s.mesh.cols; c++) {
        auto& vertex = s.mesh.at(r, c);
        vertex.u = INT32_MAX - c * 1048577 - r * 3;
        vertex.v = INT32_MAX - r * 1048579 - c * 5;
        vertex.du_r = int16_t((c % 2) ? INT16_MIN : INT16_MAX);
        vertex.dv_r = int16_t(-7 * c - r);
        vertex.du_b = int16_t(13 * r);
        vertex.dv_b = int16_t((r % 2) ? INT16_MIN : INT16_MAX);
      }
    // h20, h21 and h22 near their largest multiples of 2^21, and the u and v
    // rows c_u and c_v times the w row
    const int32_t step = 1 << 21, w_row = INT32_MAX / step * step;
    const int     multiples[4][2] = {{2001, -4095}, {-1, 1}, {4093, -3}, {-2047, 8191}};
    for (int b = 0; b < s.v / 16; b++) {
      vgm::Homography hom{};
      hom.h[6] = hom.h[7] = hom.h[8] = w_row;
      for (int row = 0; row < 2; row++)
        for (int col = 0; col < 3; col++)
          hom.h[3 * row + col] = multiples[b][row] * (w_row / step);
      s.hom.push_back(hom);
    }
    s.hom[2].h[2] += 1;
    s.hom[3].h[2] -= 1;
    s.flip_bands = {1, 2, 3};
    s.ties = 1;
    s.measure_rate = true;
    list.push_back(s);
  }
  {
    // W of one step of h22, 2^42 in the generator's units, with quotients of
    // twice the mesh position, so u crosses the upper saturation limit at
    // x = 84 and v the lower one at y = 24. Bands 2 and 3 tilt W by h20 and
    // h21 of one step. No random draws.
    Scenario s;
    s.name = "w_tiny";
    s.h = 144;
    s.w_min = 0;
    s.mesh = make_mesh(s.h, s.v);
    for (int r = 0; r < s.mesh.rows; r++)
      for (int c = 0; c < s.mesh.cols; c++) {
        auto& vertex = s.mesh.at(r, c);
        vertex.u = (16300 + 32 * c) << 16;
        vertex.v = (16360 + 32 * r) << 16;
        vertex.du_r = int16_t(c);
        vertex.dv_b = int16_t(-r);
      }
    vgm::Homography tiny{}, tilted{};
    tiny.h[0] = 2;
    tiny.h[4] = -2;
    tiny.h[8] = 1;
    tilted = tiny;
    tilted.h[6] = 1;
    tilted.h[7] = -1;
    s.hom = {tiny, tiny, tilted, tilted};
    s.flip_bands = {2};
    s.saturated = 1;
    list.push_back(s);
  }
  // A late first pose for the next frame: the trace begins that frame's first
  // lines with a stale pose and must start over when the newer one comes.
  // No random draws.
  for (double degrees : {10.0, -12.0}) {
    Scenario s;
    s.name = degrees > 0.0 ? "late_pose" : "late_pose_next";
    s.v = 32;
    s.mesh = make_mesh(s.h, s.v);
    fill_grid(s.mesh, 0.25);
    s.hom.assign(s.v / 16, rotation(degrees, 128, 16));
    s.peek_stale = degrees > 0.0;
    // A pixel path at half rate lets the trace reach the next frame in time
    s.ready_pct = 50;
    list.push_back(s);
  }
  // Cover of whole lines at full width: lines 1376 to 1407 of a 2160-line
  // frame through the full-size chromatic barrel mesh into a 2700-texel
  // buffer, unrotated and at 20 degrees. No random draws.
  for (double degrees : {0.0, 20.0}) {
    Scenario s;
    s.name = degrees == 0.0 ? "cover_0" : "cover_20";
    s.h = 2160;
    s.v = 32;
    s.src_w = s.src_h = 2700;
    s.mesh = make_mesh(s.h, s.v);
    const double k1 = 0.22, k2 = 0.08, red = -0.006, blue = 0.009, first_row = 1376.0;
    for (int r = 0; r < s.mesh.rows; r++)
      for (int c = 0; c < s.mesh.cols; c++) {
        double nx = (32.0 * c - 1080.0) / 1080.0, ny = (32.0 * r + first_row - 1080.0) / 1080.0;
        double r2 = nx * nx + ny * ny, gain = (1.0 + k1 * r2 + k2 * r2 * r2) / (1.0 + k1 + k2);
        double dx = nx * gain * 1350.0, dy = ny * gain * 1350.0;
        auto&  vertex = s.mesh.at(r, c);
        vertex.u = fix(1350.0 + dx, 16);
        vertex.v = fix(1350.0 + dy, 16);
        vertex.du_r = int16_t(fix(red * dx, 8));
        vertex.dv_r = int16_t(fix(red * dy, 8));
        vertex.du_b = int16_t(fix(blue * dx, 8));
        vertex.dv_b = int16_t(fix(blue * dy, 8));
      }
    s.hom.assign(s.v / 16, rotation(degrees, 1350, 1350));
    s.measure_cover = true;
    list.push_back(s);
  }
  return list;
}

// One band with a black border in border mode, for the power-up run. No random
// draws.
std::vector<Scenario> build_power_up_scenarios() {
  Scenario s;
  s.name = "border_black";
  s.h = 64;
  s.v = 16;
  s.border = true;
  s.border_color = 0;
  s.mesh = make_mesh(s.h, s.v);
  fill_grid(s.mesh, 0.0);
  s.hom.assign(s.v / 16, vgm::Homography::identity());
  return {s};
}

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
struct Bench {
  Vvgm_coord_gen* top;
  uint64_t        cycle = 0;
  int             errors = 0;

  // Mesh row buffer model, one requester for the pixel path and one for the
  // trace
  struct MeshPort {
    bool ready = false;
    int  delay = 0, line = -1, tag = -1;
  };
  MeshPort         setup_port, trace_port;
  bool             read_pending = false;
  int              read_row = 0, read_col = 0, read_tag = 0;
  uint64_t         trace_reads = 0;

  // Prefetch trace bookkeeping across scenarios, with the line in progress of
  // each trace, lookahead and flip
  struct TraceLine {
    int                       expect = 0, tag = -1, line = -1;
    std::vector<TraceLineRef> refs;
    std::set<TileKey>         named;
    bool                      cover = false;
  };
  TraceTally trace;
  TraceLine  trace_line[2];
  uint64_t   line_first_cycle = 0, prev_line_first_cycle = 0;
  bool       look_any = false, last_flip = false;
  uint64_t   flip_resumes = 0, peek_switches = 0, peek_restarts = 0, next_last_lines = 0;
  uint64_t   resized_lines = 0;
  int        peek_switch_tag = -1;
  int        look_tag = -1, look_line = -1, look_band = -1;
  uint64_t   look_lines = 0, flip_lines = 0, unchecked = 0, strict_lines = 0;
  const vgm::Mesh* mesh_by_tag[4] = {nullptr, nullptr, nullptr, nullptr};

  void error(const char* what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  void drive_vertex() {
    const vgm::Mesh* mesh = mesh_by_tag[read_tag & 3];
    for (int i = 0; i < 4; i++) top->mesh_coord_rd_vertex[i] = 0;
    top->mesh_coord_rd_error = 0;
    if (!read_pending || !mesh || read_row >= mesh->rows || read_col >= mesh->cols) return;
    const vgm::MeshVertex& vx = mesh->at(read_row, read_col);
    const FieldMap&        map = mesh_vertex_map();
    map.set(top->mesh_coord_rd_vertex, "u", uint32_t(vx.u));
    map.set(top->mesh_coord_rd_vertex, "v", uint32_t(vx.v));
    map.set(top->mesh_coord_rd_vertex, "du_red", uint16_t(vx.du_r));
    map.set(top->mesh_coord_rd_vertex, "dv_red", uint16_t(vx.dv_r));
    map.set(top->mesh_coord_rd_vertex, "du_blue", uint16_t(vx.du_b));
    map.set(top->mesh_coord_rd_vertex, "dv_blue", uint16_t(vx.dv_b));
    top->mesh_coord_rd_error = !mesh->row_error.empty() && mesh->row_error[read_row];
  }

  void port_edge(MeshPort& port, bool valid, int line, int tag, int delay_max) {
    line = valid ? line : -1;
    if (line != port.line || tag != port.tag) {
      port.line = line;
      port.tag = tag;
      port.ready = false;
      port.delay = delay_max ? rand_int(0, delay_max) : 0;
    } else if (port.delay > 0) {
      port.delay--;
    } else {
      port.ready = line >= 0;
    }
  }

  // Samples the requests at the clock edge, as a registered ready would
  void mesh_edge(int delay_max) {
    bool issued = top->coord_mesh_rd_en;
    if (issued) {
      bool      trace = top->coord_mesh_rd_trace;
      MeshPort& port = trace ? trace_port : setup_port;
      if (!port.ready) error("vertex read without mesh ready");
      int row = (port.line >> 5) + (top->coord_mesh_rd_lower ? 1 : 0);
      const vgm::Mesh* mesh = mesh_by_tag[port.tag & 3];
      // A trace of the next frame may read past a smaller mesh, as it would
      // read stale rows in the row buffer
      if (!trace && (!mesh || row >= mesh->rows || int(top->coord_mesh_rd_col) >= mesh->cols))
        error("vertex read outside the mesh");
      read_row = row, read_col = top->coord_mesh_rd_col, read_tag = port.tag;
      if (trace) trace_reads++;
    }
    read_pending = issued;
    port_edge(setup_port, top->coord_mesh_line_valid, top->coord_mesh_line,
              top->coord_mesh_frame_tag, delay_max);
    port_edge(trace_port, top->coord_mesh_trace_line_valid, top->coord_mesh_trace_line,
              top->coord_mesh_trace_frame_tag, delay_max);
  }

  // Source descriptor of a band: base, pitch and border color vary with the
  // band, size and border mode come from the scenario
  template <typename Words>
  static void set_src(const Scenario& s, int band, const FieldMap& map, Words& words) {
    TraceBuffer buf = s.buffer();
    map.set(words, "border_color", s.border_color ^ uint32_t(band));
    map.set(words, "border_mode", buf.border);
    map.set(words, "height", uint32_t(buf.height));
    map.set(words, "width", uint32_t(buf.width));
    map.set(words, "pitch", 0x2a0u + uint32_t(band));
    map.set(words, "base", 0x123456789ull ^ uint64_t(band) << 20);
  }

  void set_line(const Scenario& s, int band, int index, int tag, int epoch) {
    auto& line = top->pose_coord_line;
    const FieldMap& map = coord_line_map();
    for (int i = 0; i < kLineWords; i++) line[i] = 0;
    LineHom hom = s.hom_of_line(16 * band + index);
    for (int i = 0; i < 9; i++) map.set(line, "hom" + std::to_string(i), uint64_t(hom.l[i]));
    map.set(line, "line_in_band", index);
    set_src(s, band, map, line);
    map.set(line, "w_min", s.w_min);
    map.set(line, "v_active", s.v);
    map.set(line, "h_active", s.h);
    map.set(line, "flip", s.flip_bands.count(band) ? 1 : 0);
    map.set(line, "epoch", epoch);
    map.set(line, "frame_tag", tag);
    map.set(line, "last_band", band == s.v / 16 - 1);
    map.set(line, "band", band);
  }

  void clock() {
    top->clk = 1;
    top->eval();
    cycle++;
    top->clk = 0;
    top->eval();
  }
};

struct Tally {
  uint64_t checked = 0, invalid = 0, ties = 0, saturated = 0, dropped = 0;
};

int seg_of(Vvgm_coord_gen* top) { return decode_trace(top->coord_cache_trace).segment; }

bool run_scenario(Bench& tb, const Scenario& s, const Scenario* next, int index, Tally& total) {
  Vvgm_coord_gen* top = tb.top;
  const int tag = index & 3, epoch = index & 15;
  const int bands = s.v / 16, pairs_per_line = s.h / 2;
  const int next_tag = (tag + 1) & 3;
  tb.mesh_by_tag[tag] = &s.mesh;
  tb.mesh_by_tag[next_tag] = next ? &next->mesh : nullptr;
  // The newest pose is the frame's own first until its band 0 is taken, and
  // the next frame's first from then on. With peek_stale a stale pose stands
  // in for the next frame's first until the trace has begun its line 1 with
  // it, which must start the lookahead over at line 0.
  const vgm::Homography next_first = next ? next->hom[0] : s.hom[0];
  const vgm::Homography stale = rotation(7.0, s.h / 2.0, s.v / 2.0);
  bool                  peek_switched = false;

  // Trace of this scenario
  std::vector<uint64_t> band_accept(bands, ~uint64_t(0));
  uint64_t block_until = 0, blocked_segments = 0;
  bool     block_done = false;
  int      flip_runs = 0, flip_next_line = 0;
  bool     flip_pose = false, flip_pulsed = false, flip_armed = s.flip_band >= 0;
  bool     rolled = false;
  int      flip_done_lines[2] = {0, 0};
  int      flip_first_segments = 0;
  const int segments = s.h / kSegPixels;
  const TraceTally trace_before = tb.trace;

  int      sent = 0, cur_band = 0, cur_line = 0, cur_x = 0;
  bool     offering = false;
  uint64_t cross_checked = 0;
  uint64_t pairs = 0, first_cycle = 0, last_cycle = 0, stalled = 0;
  std::set<int> aborted;
  int      abort_step = 0;
  uint64_t abort_stall_until = 0;
  Tally    tally;
  int      errors_before = tb.errors;
  bool     held = false;
  std::vector<uint32_t> held_words;
  uint64_t limit = tb.cycle + uint64_t(s.h) * s.v * 40 + 20000;


  while (cur_band < bands) {
    if (tb.cycle > limit) {
      std::printf("ERROR %s: watchdog at band %d line %d x %d\n", s.name.c_str(), cur_band,
                  cur_line, cur_x);
      tb.errors++;
      return false;
    }

    // Inputs for this cycle
    bool ready = rand_int(0, 99) < s.ready_pct;
    if (tb.cycle < abort_stall_until) ready = false;
    if (s.block_from && pairs >= s.block_from && !block_done) {
      if (!block_until) block_until = tb.cycle + s.block_cycles;
      ready = false;
    }
    top->cache_coord_ready = ready;
    bool trace_ready = rand_int(0, 99) < s.trace_ready_pct;
    // The cache refuses the trace for four lines before the output blocks, so
    // the trace is behind when the block begins and must catch up during it
    if (s.block_from && pairs + uint64_t(4 * pairs_per_line) >= s.block_from && pairs < s.block_from)
      trace_ready = false;
    top->cache_coord_trace_ready = trace_ready;
    top->regs_coord_lookahead = s.lookahead;
    top->pose_coord_peek_valid = 1;
    {
      const bool band0_taken = band_accept[0] != ~uint64_t(0);
      vgm::Homography peek = band0_taken ? next_first : s.hom[0];
      if (s.peek_stale && band0_taken && next && !peek_switched) peek = stale;
      for (int i = 0; i < 9; i++) top->pose_coord_peek_hom[i] = uint32_t(peek.h[i]);
    }

    // Armed flip: the first pose after eight lines, a newer one once the first
    // run's line is traced or part of it, and the flip band's issue ends it
    top->pose_coord_flip_new = 0;
    if (flip_armed && !flip_pose && pairs >= uint64_t(8 * pairs_per_line)) flip_pose = true;
    const bool new_due = s.flip_new_after < 0 ? flip_done_lines[0] == 1
                                              : flip_first_segments == s.flip_new_after;
    if (flip_armed && flip_pose && !flip_pulsed && new_due) {
      flip_pulsed = true;
      top->pose_coord_flip_new = 1;
    }
    top->timing_flip_valid = flip_armed;
    top->timing_flip_band = s.flip_band < 0 ? 0 : s.flip_band;
    {
      TraceBuffer fb = s.flip_buffer;
      for (int i = 0; i < 4; i++) top->timing_flip_src[i] = 0;
      const FieldMap& map = src_desc_map();
      map.set(top->timing_flip_src, "border_mode", fb.border);
      map.set(top->timing_flip_src, "height", uint32_t(fb.height));
      map.set(top->timing_flip_src, "width", uint32_t(fb.width));
      map.set(top->timing_flip_src, "base", 0x3c0ffeeull);
    }
    top->pose_coord_flip_valid = flip_armed && flip_pose;
    const vgm::Homography& flip_now = s.flip_hom[flip_pulsed ? 1 : 0];
    for (int i = 0; i < 9; i++) top->pose_coord_flip_hom[i] = uint32_t(flip_now.h[i]);
    // Rollover at the issue of the last band, ahead of its lines, with the
    // next frame's tag and source
    top->timing_rollover = 0;
    if (!rolled && sent == 16 * (bands - 1)) {
      rolled = true;
      top->timing_rollover = 1;
      TraceBuffer nb = next ? next->buffer() : s.buffer();
      for (int i = 0; i < 4; i++) top->timing_frame_src[i] = 0;
      const FieldMap& map = src_desc_map();
      map.set(top->timing_frame_src, "border_mode", nb.border);
      map.set(top->timing_frame_src, "height", uint32_t(nb.height));
      map.set(top->timing_frame_src, "width", uint32_t(nb.width));
      frame_cfg_map().set(top->timing_frame_cfg, "frame_tag", uint64_t(next_tag));
    }
    // Line stream, held until taken
    if (!offering && sent < 16 * bands && rand_int(0, 99) >= s.line_gap_pct) {
      tb.set_line(s, sent / 16, sent % 16, tag, epoch);
      offering = true;
    }
    top->pose_coord_line_valid = offering;
    top->mesh_coord_ready = tb.setup_port.ready;
    top->mesh_coord_trace_ready = tb.trace_port.ready;
    top->lb_coord_abort = 0;
    int line_now = 16 * cur_band + cur_line;
    if (s.abort_line >= 0) {
      if (abort_step == 0 && line_now == s.abort_line && cur_x >= s.abort_x) {
        top->lb_coord_abort = 1;
        top->lb_coord_abort_line = line_now;
        aborted.insert(line_now);
        abort_stall_until = tb.cycle + 1 + s.abort_stall;
        abort_step = 1;
      }
    } else if (s.with_abort && abort_step == 0 && line_now == 21 && cur_x >= 40) {
      top->lb_coord_abort = 1;
      top->lb_coord_abort_line = line_now;
      aborted.insert(line_now);
      abort_step = 1;
    } else if (s.with_abort && abort_step == 1 && line_now == 37 && cur_x == 0) {
      top->lb_coord_abort = 1;
      top->lb_coord_abort_line = line_now + 1;
      aborted.insert(line_now + 1);
      abort_step = 2;
    } else if (s.with_abort && abort_step == 2 && line_now == 50 && cur_x == 64) {
      // A line already generated: nothing may be dropped now or in a later frame
      top->lb_coord_abort = 1;
      top->lb_coord_abort_line = 12;
      abort_step = 3;
    }
    tb.drive_vertex();
    top->eval();
    bool line_taken = offering && top->coord_pose_line_ready;
    if (line_taken && sent % 16 == 0) band_accept[sent / 16] = tb.cycle;

    // Prefetch trace segments. Each trace keeps its own line in progress,
    // because a newer pose leaves a flip line unfinished.
    // A line of more than 512 segments does not fit the segment field, so
    // such a scenario's trace is not checked.
    if (top->coord_cache_trace_valid && trace_ready) {
      TraceSeg   seg = decode_trace(top->coord_cache_trace);
      Bench::TraceLine& tl = tb.trace_line[seg.flip ? 1 : 0];
      if (segments > 512) {
        tl.expect = seg.last ? 0 : -1;
        tl.refs.clear();
        tb.unchecked++;
      } else if (tl.expect < 0 && seg.segment != 0) {
        // The rest of a line begun in a scenario that was not checked
        tl.expect = seg.last ? 0 : -1;
        tb.unchecked++;
      } else {
        if (tl.expect < 0) tl.expect = 0;
        if (block_until && !block_done) blocked_segments++;
        if (seg.flip && seg.segment != 0 && !tb.last_flip) tb.flip_resumes++;
        tb.last_flip = seg.flip;
        const int y = seg.line;
        auto make_ref = [&](const Scenario& sc, const LineHom& hom, TraceBuffer buf) {
          return TraceLineRef{&sc.mesh, hom, y, s.h, kSegPixels, s.w_min, buf};
        };
        if (seg.segment == 0) {
          // Only a start over ends a line early: the flip trace's at a newer
          // pose and the lookahead's at a late first pose
          const bool start_over = seg.restart &&
              (seg.flip ? seg.line == 16 * s.flip_band : seg.line == 0 && seg.tag == tb.peek_switch_tag);
          if (tl.expect != 0 && !start_over) tb.error("trace line ended early");
          tb.prev_line_first_cycle = tb.line_first_cycle;
          tb.line_first_cycle = tb.cycle;
          tl.tag = seg.tag, tl.line = seg.line;
          tl.refs.clear();
          tl.named.clear();
          if (seg.flip) {
            if (seg.restart) flip_runs++, flip_next_line = 16 * s.flip_band;
            if (seg.line != flip_next_line) tb.error("flip trace line out of order");
            if (seg.restart != (seg.line == 16 * s.flip_band)) tb.error("flip trace restart");
            flip_next_line++;
            tb.flip_lines++;
            if (flip_runs < 1 || flip_runs > 2 || s.flip_band < 0) {
              tb.error("flip trace without a pose");
            } else {
              const vgm::Homography& hf = s.flip_hom[flip_runs - 1];
              tl.refs.push_back(make_ref(s, line_hom(hf, hf, 15), s.flip_buffer));
            }
          } else {
            // Band 0, the first line after reset and a start over at line 0
            // after a newer pose begin a new run
            int  band = y / 16;
            bool new_band = band != tb.look_band || seg.tag != tb.look_tag;
            bool back = tb.look_any && seg.tag == tb.look_tag && y < tb.look_line;
            bool expect = !tb.look_any || (new_band && band == 0) || back;
            bool either = new_band && s.flip_bands.count(band);
            if (!either && seg.restart != expect) tb.error("lookahead trace restart");
            if (back) {
              if (y != 0 || seg.tag != tb.peek_switch_tag) tb.error("lookahead line out of order");
              tb.peek_restarts++;
              tb.peek_switch_tag = -1;
            }
            // Never further ahead of the pixel path than the lookahead, and
            // one line more from the last line of a frame, for the blanking
            int mesh_line = int(top->coord_mesh_line), mesh_tag = int(top->coord_mesh_frame_tag);
            if (mesh_tag == tag && (seg.tag == tag || seg.tag == next_tag)) {
              int ahead = seg.tag == tag ? y - mesh_line : y + s.v - mesh_line;
              int limit = s.lookahead + (seg.tag == next_tag && mesh_line == s.v - 1 ? 1 : 0);
              if (ahead > limit) tb.error("lookahead trace too far ahead");
              if (seg.tag == next_tag && y == s.lookahead) tb.next_last_lines++;
            }
            tb.look_any = true, tb.look_tag = seg.tag, tb.look_line = y, tb.look_band = band;
            tb.look_lines++;
            if (seg.tag == tag && y < s.v) {
              if (band_accept[band] < tb.prev_line_first_cycle) {
                tl.refs.push_back(make_ref(s, s.hom_of_line(y), s.buffer()));
                tb.strict_lines++;
              } else if (band_accept[0] < tb.prev_line_first_cycle) {
                // Possibly not issued when the line started, so possibly the
                // newest pose, which is the next frame's first by then
                tl.refs.push_back(make_ref(s, s.hom_of_line(y), s.buffer()));
                tl.refs.push_back(make_ref(s, line_hom(next_first, next_first, 15), s.buffer()));
              }
              // Otherwise the line may have been traced with the previous
              // frame's sizes and is left unchecked
            } else if (seg.tag == next_tag && next && next->h == s.h && y < 16) {
              // The next frame's first lines, traced with the newest pose, its
              // H_0, or a stale one given before the line began, in the source
              // taken at the rollover
              tl.refs.push_back(make_ref(*next, next->hom_of_line(y), next->buffer()));
              const TraceBuffer nb = next->buffer(), ob = s.buffer();
              if (nb.width != ob.width || nb.height != ob.height || nb.border != ob.border)
                tb.resized_lines++;
              if (s.peek_stale && !peek_switched)
                tl.refs.push_back(make_ref(*next, line_hom(stale, stale, 15), next->buffer()));
              else
                tb.strict_lines++;
              if (s.peek_stale && !peek_switched && y >= 1) {
                peek_switched = true;
                tb.peek_switches++;
                tb.peek_switch_tag = next_tag;
              }
            }
          }
        } else if (seg.segment != tl.expect || seg.line != tl.line || seg.tag != tl.tag) {
          tb.error("trace segment out of order");
        }
        tl.expect = seg.last ? 0 : seg.segment + 1;
        if (seg.segment == 0) tl.cover = s.measure_cover && tl.refs.size() == 1;
        if (seg.flip && seg.last && flip_runs >= 1 && flip_runs <= 2) flip_done_lines[flip_runs - 1]++;
        if (seg.flip && flip_runs == 1) flip_first_segments++;
        if (tl.refs.empty()) {
          tb.unchecked++;
        } else {
          // A line begun in the scenario before keeps that scenario's width
          const int line_segments = tl.refs[0].h_active / kSegPixels;
          if (seg.last != (seg.segment == line_segments - 1)) tb.error("trace last segment");
          const TraceVerdict verdict = check_segment(tl.refs, seg, tb.trace);
          if (verdict != TraceVerdict::kPass || tl.refs.size() != 1) tl.cover = false;
          if (tl.cover) add_range_tiles(seg, tl.named);
          if (tl.cover && seg.last) {
            std::set<TileKey> touched;
            add_footprint_tiles(tl.refs[0], touched);
            tb.trace.cover_lines++;
            tb.trace.named_tiles += tl.named.size();
            tb.trace.touched_tiles += touched.size();
          }
          if (verdict == TraceVerdict::kFail) {
            char text[200];
            std::snprintf(text, sizeof text, "%s: trace %s line %d segment %d misses a footprint",
                          s.name.c_str(), seg.flip ? "flip" : "lookahead", seg.line, seg.segment);
            tb.error(text);
            if (tb.errors < 4) {
              for (int c = 0; c < 3; c++) {
                ChannelNeed need = channel_need(tl.refs[0], seg.segment, c);
                std::printf("  ch %d valid %d range x %d..%d y %d..%d  need any %d x %d..%d y %d..%d "
                            "ends_valid %d accurate %d refs %zu\n",
                            c, seg.valid[c], seg.lo_x[c], seg.hi_x[c], seg.lo_y[c], seg.hi_y[c],
                            need.any, need.lo_x, need.hi_x, need.lo_y, need.hi_y, need.ends_valid,
                            need.accurate, tl.refs.size());
              }
            }
          }
        }
      }
    }
    if (block_until && !block_done && tb.cycle >= block_until) {
      // The trace has kept running up to the lookahead while the output was
      // blocked
      block_done = true;
      int mesh_line = int(top->coord_mesh_line);
      int ahead = tb.look_tag == tag ? tb.look_line - mesh_line : tb.look_line + s.v - mesh_line;
      std::printf("%-14s output blocked %d cycles at line %d: %llu trace segments, trace %d lines "
                  "ahead\n", s.name.c_str(), s.block_cycles, mesh_line,
                  (unsigned long long)blocked_segments, ahead);
      if (ahead != s.lookahead) tb.error("trace did not reach the lookahead while blocked");
      if (blocked_segments < uint64_t(segments)) tb.error("too little trace while the output was blocked");
    }

    // Output stability under backpressure
    std::vector<uint32_t> words;
    for (int i = 0; i < kPairWords; i++) words.push_back(top->coord_cache_pair[i]);
    if (held && (!top->coord_cache_valid || words != held_words))
      tb.error("pair changed while stalled");
    held = top->coord_cache_valid && !ready;
    held_words = words;
    if (top->coord_cache_valid && !ready) stalled++;

    // The issue stage, reported for the deadline slack, runs at most one line
    // ahead of the output because the pipeline holds fewer pairs than a line
    if (top->coord_cache_valid && top->coord_timing_line_valid) {
      int ahead = (int(top->coord_timing_line) - int(coord_pair_map().get(top->coord_cache_pair, "line"))) & 4095;
      if (ahead > 1 && !s.with_abort) tb.error("timing line far from the output line");
    }
    if (top->coord_cache_valid && !top->coord_timing_line_valid) tb.error("timing line not valid");

    if (top->coord_cache_valid && ready) {
      const auto&     pw = top->coord_cache_pair;
      const FieldMap& pair = coord_pair_map();
      int             line = int(pair.get(pw, "line")), x = int(pair.get(pw, "x"));
      int expect_line = 16 * cur_band + cur_line;
      if (!(line == expect_line && x == cur_x)) {
        int next_line = expect_line + 1;
        if (aborted.count(expect_line) && x == 0 && line == next_line) {
          tally.dropped += pairs_per_line - cur_x / 2;
          cur_line++;
          if (cur_line == 16) cur_line = 0, cur_band++;
          cur_x = 0;
          expect_line = next_line;
        }
      }
      if (line != expect_line || x != cur_x) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: pair (%d, %d), expected (%d, %d)", s.name.c_str(),
                      line, x, expect_line, cur_x);
        tb.error(text);
        return false;
      }
      if (pairs == 0) first_cycle = tb.cycle;
      last_cycle = tb.cycle;
      pairs++;

      bool last = x == s.h - 2;
      if (int(pair.get(pw, "last_in_line")) != last) tb.error("last_in_line");
      if (int(pair.get(pw, "frame_tag")) != tag) tb.error("frame_tag");
      if (int(pair.get(pw, "epoch")) != epoch) tb.error("epoch");
      uint32_t src[4] = {0, 0, 0, 0};
      Bench::set_src(s, cur_band, src_desc_map(), src);
      for (const char* name : kSrcFields) {
        const uint64_t got = pair.get(pw, name), expect = src_desc_map().get(src, name);
        if (got != expect) {
          char text[200];
          std::snprintf(text, sizeof text, "%s: (%d, %d) source %s 0x%llx, expected 0x%llx",
                        s.name.c_str(), x, line, name, (unsigned long long)got,
                        (unsigned long long)expect);
          tb.error(text);
        }
      }

      const LineHom   hom = s.hom_of_line(line);
      vgm::Homography plain;
      const bool      plain_line = as_homography(hom, plain);
      for (int f = 0; f < 6; f++) {
        int      px = x + f / 3, channel = f % 3;
        RefCoord ref = ref_coord(s.mesh, hom, px, line, channel, s.w_min);
        // Lines whose homography is a pose-port one are also checked against
        // the fixed-point warp model
        if (plain_line) {
          vgm::Coord model = vgm::warp_coord(s.mesh, plain, px, line, channel, s.w_min);
          if (model.valid != ref.valid ||
              (ref.valid && (model.cu != ref.cu || model.cv != ref.cv))) {
            char text[200];
            std::snprintf(text, sizeof text, "%s: references disagree at (%d, %d) ch %d",
                          s.name.c_str(), px, line, channel);
            tb.error(text);
          }
          cross_checked++;
        }
        bool    valid = ((pair.get(pw, "chan_valid") >> f) & 1) != 0;
        int32_t cu = int32_t(sign_extend(pair.get(pw, "u" + std::to_string(f)), 24));
        int32_t cv = int32_t(sign_extend(pair.get(pw, "v" + std::to_string(f)), 24));
        bool    ok = valid == ref.valid && (ref.valid ? (cu == ref.cu && cv == ref.cv) : (cu == 0 && cv == 0));
        if (!ok) {
          char text[240];
          std::snprintf(text, sizeof text,
                        "%s: (%d, %d) ch %d got %d (%d, %d) expected %d (%d, %d)", s.name.c_str(),
                        px, line, channel, valid, cu, cv, ref.valid, ref.cu, ref.cv);
          tb.error(text);
        }
        tally.checked++;
        if (!ref.valid) tally.invalid++;
        if (ref.valid) {
          Wide num = ref.u * (Wide(1) << 21) + ref.w;
          if (num % (2 * ref.w) == 0) tally.ties++;
          const int32_t top_code = (1 << 23) - 1, low_code = -(1 << 23);
          if (ref.cu == top_code || ref.cu == low_code || ref.cv == top_code || ref.cv == low_code)
            tally.saturated++;
        }
      }

      cur_x += 2;
      if (cur_x == s.h) {
        cur_x = 0;
        cur_line++;
        if (cur_line == 16) cur_line = 0, cur_band++;
      }
    }

    tb.mesh_edge(s.mesh_delay_max);
    tb.clock();
    if (line_taken) {
      offering = false;
      sent++;
      if (flip_armed && sent == 16 * s.flip_band + 1) flip_armed = false;
    }

    if (s.reset_after && pairs >= s.reset_after) {
      top->rst_n = 0;
      top->pose_coord_line_valid = 0;
      top->lb_coord_abort = 0;
      top->pose_coord_flip_valid = 0;
      top->timing_flip_valid = 0;
      top->eval();
      tb.trace_line[0].expect = tb.trace_line[1].expect = 0;
      tb.look_any = false;
      for (int i = 0; i < 4; i++) {
        if (top->coord_cache_valid || top->coord_mesh_rd_en || top->coord_mesh_line_valid ||
            top->coord_timing_line_valid || top->coord_pose_line_ready ||
            top->coord_cache_trace_valid || top->coord_mesh_trace_line_valid)
          tb.error("output active in reset");
        tb.mesh_edge(0);
        tb.clock();
      }
      top->rst_n = 1;
      std::printf("%-14s reset after %llu pairs, at line %d\n", s.name.c_str(),
                  (unsigned long long)pairs, 16 * cur_band + cur_line);
      return tb.errors == errors_before;
    }
  }

  uint64_t span = last_cycle - first_cycle + 1;
  double   rate = double(pairs) / double(span);
  std::printf("%-14s pairs %6llu  cycles %6llu  pairs/clock %.4f  stalled %6llu  checked %7llu  "
              "invalid %6llu  ties %5llu  saturated %5llu  dropped %4llu  model %7llu\n",
              s.name.c_str(), (unsigned long long)pairs, (unsigned long long)span, rate,
              (unsigned long long)stalled, (unsigned long long)tally.checked,
              (unsigned long long)tally.invalid, (unsigned long long)tally.ties,
              (unsigned long long)tally.saturated, (unsigned long long)tally.dropped,
              (unsigned long long)cross_checked);
  if (s.measure_rate && span != pairs) tb.error("generator did not sustain one pair per clock");
  if (s.ties && tally.ties == 0) tb.error("no exact ties exercised");
  if (s.saturated && tally.saturated == 0) tb.error("no saturation exercised");
  // A single abort drops what the pipeline had not yet issued of its line
  const uint64_t min_dropped = s.abort_line >= 0 ? 1 : uint64_t(pairs_per_line);
  if (s.with_abort && tally.dropped < min_dropped) tb.error("abort dropped too few pairs");
  if (tally.checked == 0) tb.error("nothing checked");
  if (s.block_from && !block_done) tb.error("output block not reached");
  {
    uint64_t ranges = tb.trace.ranges - trace_before.ranges;
    if (ranges)
      std::printf("%-14s trace segments %llu, mean tiles per channel range %.2f, exact %.2f\n",
                  s.name.c_str(), (unsigned long long)(tb.trace.segments - trace_before.segments),
                  (tb.trace.reported_tiles - trace_before.reported_tiles) / double(ranges),
                  (tb.trace.exact_tiles - trace_before.exact_tiles) / double(ranges));
    const uint64_t cover_lines = tb.trace.cover_lines - trace_before.cover_lines;
    const uint64_t named = tb.trace.named_tiles - trace_before.named_tiles;
    const uint64_t touched = tb.trace.touched_tiles - trace_before.touched_tiles;
    if (s.measure_cover) {
      std::printf("%-14s cover: %llu lines, %.1f tiles named and %.1f touched per line, factor %.3f\n",
                  s.name.c_str(), (unsigned long long)cover_lines, double(named) / double(cover_lines),
                  double(touched) / double(cover_lines), double(named) / double(touched));
      if (cover_lines == 0) tb.error("no line measured for the cover factor");
    }
  }
  if (s.flip_band >= 0) {
    std::printf("%-14s flip band %d: runs %d, lines traced per run %d and %d\n", s.name.c_str(),
                s.flip_band, flip_runs, flip_done_lines[0], flip_done_lines[1]);
    // Each run traces the flip band's first line once. A newer pose in mid-line
    // drops the first run's line, and the second run traces it in full.
    const int first_lines = s.flip_new_after < 0 ? 1 : 0;
    if (flip_runs != 2 || flip_done_lines[0] != first_lines || flip_done_lines[1] != 1)
      tb.error("flip trace runs incomplete");
  }
  total.checked += tally.checked;
  total.invalid += tally.invalid;
  total.ties += tally.ties;
  total.saturated += tally.saturated;
  total.dropped += tally.dropped;
  return tb.errors == errors_before;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // +seed=N replaces the fixed seed for exploration runs
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) rng.seed(std::strtoull(seed_arg + 6, nullptr, 0));
  // +power_up sets the cell build's flops to a power-up state before the first
  // clock edge and runs the power-up scenario alone
  const bool power_up = *Verilated::commandArgsPlusMatch("power_up") != '\0';
  Bench tb;
  tb.top = new Vvgm_coord_gen;
  Vvgm_coord_gen* top = tb.top;

  // Reset
  top->clk = 0;
  top->rst_n = 0;
  top->pose_coord_line_valid = 0;
  top->cache_coord_ready = 0;
  top->cache_coord_trace_ready = 0;
  top->pose_coord_flip_valid = 0;
  top->pose_coord_flip_new = 0;
  top->timing_flip_valid = 0;
  top->timing_frame_start = 0;
  top->timing_rollover = 0;
  for (int i = 0; i < 4; i++) top->timing_frame_cfg[i] = 0;
  for (int i = 0; i < 4; i++) top->timing_frame_src[i] = 0;
  top->pose_coord_peek_valid = 0;
  top->regs_coord_lookahead = 3;
  top->lb_coord_abort = 0;
  top->mesh_coord_ready = 0;
  top->eval();
  if (power_up) {
    // The cell build's valid, a reset flop, powers up set and is seen at the
    // first edge together with an entry number past the last (NUM_QTY = 9)
    // and an all-ones step, as happens when rst_n is low from power-up
    auto* root = top->rootp;
    root->vgm_coord_gen__DOT__u_setup__DOT__delta_valid_q = 1;
    root->vgm_coord_gen__DOT__u_setup__DOT__delta_qty_q = 9;
    for (int i = 0; i < 3; i++) {
      root->vgm_coord_gen__DOT__u_setup__DOT__left_q[i] = i < 2 ? ~0u : 0x7ffu;   // 75 bits
      root->vgm_coord_gen__DOT__u_setup__DOT__delta_q[i] = i < 2 ? ~0u : 0xfffu;  // 76 bits
    }
  }
  for (int i = 0; i < 5; i++) tb.clock();
  top->rst_n = 1;
  top->eval();
  for (int i = 0; i < 3; i++) {
    if (top->coord_cache_valid || top->coord_mesh_rd_en) tb.error("activity after reset");
    tb.clock();
  }

  std::vector<Scenario> scenarios = power_up ? build_power_up_scenarios() : build_scenarios();
  Tally total;
  for (size_t i = 0; i < scenarios.size(); i++) {
    const Scenario* next = i + 1 < scenarios.size() ? &scenarios[i + 1] : nullptr;
    bool            ok = run_scenario(tb, scenarios[i], next, int(i), total);
    if (!ok) break;
  }
  top->final();
  const TraceTally& tt = tb.trace;
  std::printf("trace: %d-pixel segments %llu, lookahead lines %llu (%llu with the line's own "
              "homography fixed), flip lines %llu, unchecked segments %llu, outside the accuracy "
              "precondition %llu, failures %llu\n",
              kSegPixels, (unsigned long long)tt.segments, (unsigned long long)tb.look_lines,
              (unsigned long long)tb.strict_lines, (unsigned long long)tb.flip_lines,
              (unsigned long long)tb.unchecked, (unsigned long long)tt.outside_accuracy,
              (unsigned long long)tt.failures);
  std::printf("trace: channel ranges %llu, dropped channels %llu, mean tiles reported %.3f, "
              "exact %.3f\n",
              (unsigned long long)tt.ranges, (unsigned long long)tt.dropped_channels,
              tt.ranges ? tt.reported_tiles / double(tt.ranges) : 0.0,
              tt.ranges ? tt.exact_tiles / double(tt.ranges) : 0.0);
  if (tt.segments == 0 || tb.look_lines == 0) tb.error("no trace checked");
  // Properties of the full scenario list
  if (!power_up) {
    std::printf("trace: flip lines interleaved with a lookahead line %llu, late first poses %llu, "
                "lookahead started over %llu, next frame's last lookahead line from a frame's last "
                "line %llu, next frame's lines under a source changed at the rollover %llu\n",
                (unsigned long long)tb.flip_resumes, (unsigned long long)tb.peek_switches,
                (unsigned long long)tb.peek_restarts, (unsigned long long)tb.next_last_lines,
                (unsigned long long)tb.resized_lines);
    if (tb.flip_resumes != 0) tb.error("a flip line was interleaved with a lookahead line");
    if (tb.peek_switches == 0) tb.error("no late first pose");
    if (tb.peek_restarts < tb.peek_switches) tb.error("lookahead did not start over after a newer pose");
    if (tb.next_last_lines == 0) tb.error("the next frame's last lookahead line waited for its band 0");
    if (tb.resized_lines == 0) tb.error("no next frame's line traced under a source changed at the rollover");
  }
  std::printf("coordinates checked %llu, invalid %llu, exact ties %llu, saturated %llu\n",
              (unsigned long long)total.checked, (unsigned long long)total.invalid,
              (unsigned long long)total.ties, (unsigned long long)total.saturated);
  if (tb.errors) {
    std::printf("FAIL tb_coord_gen: %d errors\n", tb.errors);
    return 1;
  }
  std::printf("PASS tb_coord_gen\n");
  delete top;
  return 0;
}
