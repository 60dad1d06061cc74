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
#include "tb_bits.h"
#include "tb_coord_ref.h"
#include "verilated.h"
#include "vgm_warp.h"

namespace {

// -----------------------------------------------------------------------------
// Port layouts, bit 0 first
// -----------------------------------------------------------------------------
constexpr int kLineHom = 0, kLineIndex = 324, kJobSrc = 328, kJobWMin = 433, kJobVActive = 465;
constexpr int kJobHActive = 477, kJobFlip = 489, kJobEpoch = 490, kJobTag = 494, kJobLastBand = 496;
constexpr int kJobBand = 497, kSrcW = 105, kLineWords = (505 + 31) / 32;
constexpr int kPairValid = 288, kPairSrc = 294, kPairLast = 399, kPairTag = 400;
constexpr int kPairEpoch = 402, kPairX = 406, kPairLine = 418, kPairWords = (430 + 31) / 32;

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
  int                          ties = 0;          // pixels expected to be exact ties
  int                          saturated = 0;     // coordinates expected to saturate
  uint64_t                     reset_after = 0;   // pairs before a reset in mid-traffic
  std::set<int>                flip_bands;        // H_prev = H_b, as at band 0
  int                          line_gap_pct = 0;  // cycles without a line offered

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
    s.flip_bands = {3};
    s.ready_pct = 75;
    s.mesh_delay_max = 6;
    s.line_gap_pct = 30;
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
  return list;
}

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
struct Bench {
  Vvgm_coord_gen* top;
  uint64_t        cycle = 0;
  int             errors = 0;

  // Mesh row buffer model
  bool     mesh_ready = false;
  int      mesh_delay = 0;
  int      mesh_line = -1, mesh_tag = -1;
  bool     read_pending = false;
  int      read_row = 0, read_col = 0;
  const vgm::Mesh* mesh_by_tag[4] = {nullptr, nullptr, nullptr, nullptr};

  void error(const char* what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  void drive_vertex() {
    const vgm::Mesh* mesh = mesh_by_tag[mesh_tag & 3];
    for (int i = 0; i < 4; i++) top->mesh_coord_rd_vertex[i] = 0;
    top->mesh_coord_rd_error = 0;
    if (!read_pending || !mesh) return;
    const vgm::MeshVertex& vx = mesh->at(read_row, read_col);
    put_bits(top->mesh_coord_rd_vertex, 0, 32, uint32_t(vx.u));
    put_bits(top->mesh_coord_rd_vertex, 32, 32, uint32_t(vx.v));
    put_bits(top->mesh_coord_rd_vertex, 64, 16, uint16_t(vx.du_r));
    put_bits(top->mesh_coord_rd_vertex, 80, 16, uint16_t(vx.dv_r));
    put_bits(top->mesh_coord_rd_vertex, 96, 16, uint16_t(vx.du_b));
    put_bits(top->mesh_coord_rd_vertex, 112, 16, uint16_t(vx.dv_b));
    top->mesh_coord_rd_error = !mesh->row_error.empty() && mesh->row_error[read_row];
  }

  // Samples the request at the clock edge, as a registered ready would
  void mesh_edge(int delay_max) {
    bool issued = top->coord_mesh_rd_en;
    if (issued) {
      if (!mesh_ready) error("vertex read without mesh ready");
      int row = (mesh_line >> 5) + (top->coord_mesh_rd_lower ? 1 : 0);
      const vgm::Mesh* mesh = mesh_by_tag[mesh_tag & 3];
      if (!mesh || row >= mesh->rows || int(top->coord_mesh_rd_col) >= mesh->cols)
        error("vertex read outside the mesh");
      else
        read_row = row, read_col = top->coord_mesh_rd_col;
    }
    read_pending = issued;
    int line = top->coord_mesh_line_valid ? int(top->coord_mesh_line) : -1;
    int tag = top->coord_mesh_frame_tag;
    if (line != mesh_line || tag != mesh_tag) {
      mesh_line = line;
      mesh_tag = tag;
      mesh_ready = false;
      mesh_delay = delay_max ? rand_int(0, delay_max) : 0;
    } else if (mesh_delay > 0) {
      mesh_delay--;
    } else {
      mesh_ready = line >= 0;
    }
  }

  void set_line(const Scenario& s, int band, int index, int tag, int epoch) {
    auto& line = top->pose_coord_line;
    for (int i = 0; i < kLineWords; i++) line[i] = 0;
    LineHom hom = s.hom_of_line(16 * band + index);
    for (int i = 0; i < 9; i++)
      put_bits(line, kLineHom + 36 * i, 36, uint64_t(hom.l[i]) & ((uint64_t(1) << 36) - 1));
    put_bits(line, kLineIndex, 4, index);
    put_bits(line, kJobSrc, 64, 0x0123456789abcdefull ^ uint64_t(band) << 40);
    put_bits(line, kJobSrc + 64, kSrcW - 64, 0x5a5a5a5a5ull + band);
    put_bits(line, kJobWMin, 32, s.w_min);
    put_bits(line, kJobVActive, 12, s.v);
    put_bits(line, kJobHActive, 12, s.h);
    put_bits(line, kJobFlip, 1, s.flip_bands.count(band) ? 1 : 0);
    put_bits(line, kJobEpoch, 4, epoch);
    put_bits(line, kJobTag, 2, tag);
    put_bits(line, kJobLastBand, 1, band == s.v / 16 - 1);
    put_bits(line, kJobBand, 8, band);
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

bool run_scenario(Bench& tb, const Scenario& s, int index, Tally& total) {
  Vvgm_coord_gen* top = tb.top;
  const int tag = index & 3, epoch = index & 15;
  const int bands = s.v / 16, pairs_per_line = s.h / 2;
  tb.mesh_by_tag[tag] = &s.mesh;

  int      sent = 0, cur_band = 0, cur_line = 0, cur_x = 0;
  bool     offering = false;
  uint64_t cross_checked = 0;
  uint64_t pairs = 0, first_cycle = 0, last_cycle = 0, stalled = 0;
  std::set<int> aborted;
  int      abort_step = 0;
  Tally    tally;
  int      errors_before = tb.errors;
  bool     held = false;
  std::vector<uint32_t> held_words;
  uint64_t limit = tb.cycle + uint64_t(s.h) * s.v * 40 + 20000;

  auto src_word = [&](int band, int lsb, int width) {
    uint64_t lo = 0x0123456789abcdefull ^ uint64_t(band) << 40, hi = 0x5a5a5a5a5ull + band;
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int      bit = lsb + i;
      uint64_t b = bit < 64 ? (lo >> bit) & 1 : (hi >> (bit - 64)) & 1;
      value |= b << i;
    }
    return value;
  };

  while (cur_band < bands) {
    if (tb.cycle > limit) {
      std::printf("ERROR %s: watchdog at band %d line %d x %d\n", s.name.c_str(), cur_band,
                  cur_line, cur_x);
      tb.errors++;
      return false;
    }

    // Inputs for this cycle
    bool ready = rand_int(0, 99) < s.ready_pct;
    top->cache_coord_ready = ready;
    // Line stream, held until taken
    if (!offering && sent < 16 * bands && rand_int(0, 99) >= s.line_gap_pct) {
      tb.set_line(s, sent / 16, sent % 16, tag, epoch);
      offering = true;
    }
    top->pose_coord_line_valid = offering;
    top->mesh_coord_ready = tb.mesh_ready;
    top->lb_coord_abort = 0;
    int line_now = 16 * cur_band + cur_line;
    if (s.with_abort && abort_step == 0 && line_now == 21 && cur_x >= 40) {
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
      int ahead = (int(top->coord_timing_line) - int(get_bits(top->coord_cache_pair, kPairLine, 12))) & 4095;
      if (ahead > 1 && !s.with_abort) tb.error("timing line far from the output line");
    }
    if (top->coord_cache_valid && !top->coord_timing_line_valid) tb.error("timing line not valid");

    if (top->coord_cache_valid && ready) {
      const auto& pw = top->coord_cache_pair;
      int line = int(get_bits(pw, kPairLine, 12)), x = int(get_bits(pw, kPairX, 12));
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
      if (int(get_bits(pw, kPairLast, 1)) != last) tb.error("last_in_line");
      if (int(get_bits(pw, kPairTag, 2)) != tag) tb.error("frame_tag");
      if (int(get_bits(pw, kPairEpoch, 4)) != epoch) tb.error("epoch");
      for (int lsb = 0; lsb < kSrcW; lsb += 32) {
        int width = std::min(32, kSrcW - lsb);
        if (get_bits(pw, kPairSrc + lsb, width) != src_word(cur_band, lsb, width))
          tb.error("src descriptor");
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
        bool    valid = (get_bits(pw, kPairValid + f, 1) != 0);
        int32_t cu = int32_t(sign_extend(get_bits(pw, 48 * f + 24, 24), 24));
        int32_t cv = int32_t(sign_extend(get_bits(pw, 48 * f, 24), 24));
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
    }

    if (s.reset_after && pairs >= s.reset_after) {
      top->rst_n = 0;
      top->pose_coord_line_valid = 0;
      top->lb_coord_abort = 0;
      top->eval();
      for (int i = 0; i < 4; i++) {
        if (top->coord_cache_valid || top->coord_mesh_rd_en || top->coord_mesh_line_valid ||
            top->coord_timing_line_valid || top->coord_pose_line_ready)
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
  if (s.with_abort && tally.dropped < uint64_t(pairs_per_line)) tb.error("abort dropped too few pairs");
  if (tally.checked == 0) tb.error("nothing checked");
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
  Bench tb;
  tb.top = new Vvgm_coord_gen;
  Vvgm_coord_gen* top = tb.top;

  // Reset
  top->clk = 0;
  top->rst_n = 0;
  top->pose_coord_line_valid = 0;
  top->cache_coord_ready = 0;
  top->lb_coord_abort = 0;
  top->mesh_coord_ready = 0;
  top->eval();
  for (int i = 0; i < 5; i++) tb.clock();
  top->rst_n = 1;
  top->eval();
  for (int i = 0; i < 3; i++) {
    if (top->coord_cache_valid || top->coord_mesh_rd_en) tb.error("activity after reset");
    tb.clock();
  }

  std::vector<Scenario> scenarios = build_scenarios();
  Tally total;
  for (size_t i = 0; i < scenarios.size(); i++) {
    bool ok = run_scenario(tb, scenarios[i], int(i), total);
    if (!ok) break;
  }
  top->final();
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
