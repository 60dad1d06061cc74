// =============================================================================
// tb_coord_mesh.cpp : mesh fetcher feeding the coordinate generator
// =============================================================================
#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

#include "Vvgm_coord_mesh_harness.h"
#include "tb_common.h"
#include "tb_coord_ref.h"
#include "verilated.h"
#include "vgm_warp.h"

namespace {

const int          kLineWords = (coord_line_map().width() + 31) / 32;
constexpr uint32_t kWMin = 0x1000;

std::mt19937_64 rng(0xc0de5a7e);
int    rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
double rand_real(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); }
int32_t fix(double value, int frac) { return int32_t(std::llround(std::ldexp(value, frac))); }

struct Frame {
  int                          tag, h, v;
  uint64_t                     base;
  uint32_t                     pitch;
  int                          error_row;
  vgm::Mesh                    mesh;
  std::vector<vgm::Homography> hom;
  LineHom hom_of_line(int y) const {
    int band = y / 16;
    return line_hom(band == 0 ? hom[0] : hom[band - 1], hom[band], y % 16);
  }
};

struct Burst {
  int      tag, beats, sent = 0;
  uint64_t addr, ready_cycle;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto*    top = new Vvgm_coord_mesh_harness;
  uint64_t cycle = 0;
  int      errors = 0;
  auto     error = [&](const char* what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  };
  auto clock = [&]() {
    top->clk = 1;
    top->eval();
    cycle++;
    top->clk = 0;
    top->eval();
  };

  // Three frames, each with its own mesh base, the middle one with a row
  // whose burst returns an error
  std::vector<uint8_t> mem(1 << 21, 0);
  std::vector<Frame>   frames;
  for (int f = 0; f < 3; f++) {
    Frame fr;
    fr.tag = f;
    fr.h = 128 + 32 * f;
    fr.v = 64;
    fr.base = 0x10000 * uint64_t(f + 1) + 0xfc0 - 32 * f;
    fr.pitch = 1024 + 32 * f;
    fr.error_row = (f == 1) ? 1 : -1;
    fr.mesh.rows = vgm::mesh_rows(fr.v);
    fr.mesh.cols = vgm::mesh_columns(fr.h);
    fr.mesh.v.resize(size_t(fr.mesh.rows) * fr.mesh.cols);
    for (int r = 0; r < fr.mesh.rows; r++)
      for (int c = 0; c < fr.mesh.cols; c++) {
        auto& vx = fr.mesh.at(r, c);
        vx.u = fix(32.0 * c + rand_real(-3, 3), 16);
        vx.v = fix(32.0 * r + rand_real(-3, 3), 16);
        vx.du_r = int16_t(rand_int(-300, 300));
        vx.dv_r = int16_t(rand_int(-300, 300));
        vx.du_b = int16_t(rand_int(-300, 300));
        vx.dv_b = int16_t(rand_int(-300, 300));
      }
    std::vector<uint8_t> bytes = vgm::serialize_mesh(fr.mesh, fr.pitch);
    std::copy(bytes.begin(), bytes.end(), mem.begin() + fr.base);
    if (fr.error_row >= 0) {
      fr.mesh.row_error.assign(fr.mesh.rows, 0);
      fr.mesh.row_error[fr.error_row] = 1;
    }
    for (int b = 0; b < fr.v / 16; b++) {
      double           t = rand_real(-20, 20) * M_PI / 180, cx = fr.h / 2.0, cy = fr.v / 2.0;
      vgm::Homography  hom{};
      hom.h[0] = fix(std::cos(t), 28);
      hom.h[1] = fix(-std::sin(t), 28);
      hom.h[2] = fix(cx - std::cos(t) * cx + std::sin(t) * cy, 16);
      hom.h[3] = fix(std::sin(t), 28);
      hom.h[4] = fix(std::cos(t), 28);
      hom.h[5] = fix(cy - std::sin(t) * cx - std::cos(t) * cy, 16);
      hom.h[6] = fix(rand_real(-1e-3, 1e-3), 40);
      hom.h[8] = 1 << 28;
      fr.hom.push_back(hom);
    }
    frames.push_back(fr);
  }

  auto set_cfg = [&](const Frame& fr) {
    for (int i = 0; i < 3; i++) top->timing_mesh_frame[i] = 0;
    put_mesh_frame(top->timing_mesh_frame, fr.tag, fr.h, fr.v, fr.base, fr.pitch);
  };
  auto set_line = [&](const Frame& fr, int band, int index) {
    const FieldMap& map = coord_line_map();
    auto&           line = top->pose_coord_line;
    for (int i = 0; i < kLineWords; i++) line[i] = 0;
    LineHom hom = fr.hom_of_line(16 * band + index);
    for (int i = 0; i < 9; i++) map.set(line, "hom" + std::to_string(i), uint64_t(hom.l[i]));
    map.set(line, "line_in_band", index);
    map.set(line, "border_color", 0x1234567);
    map.set(line, "w_min", kWMin);
    map.set(line, "v_active", fr.v);
    map.set(line, "h_active", fr.h);
    map.set(line, "epoch", 0);
    map.set(line, "frame_tag", fr.tag);
    map.set(line, "last_band", band == fr.v / 16 - 1);
    map.set(line, "band", band);
  };

  // Reset
  top->clk = 0;
  top->rst_n = 0;
  top->eval();
  for (int i = 0; i < 4; i++) clock();
  top->rst_n = 1;

  std::vector<Burst> bursts;
  int      job_frame = 0, job_band = 0, out_frame = 0, out_line = 0, out_x = 0;
  int      bands_done = 0, jobs_sent = 0, error_pulses = 0;
  uint64_t pairs = 0, checked = 0, invalid = 0;
  bool     first = true;
  int      issued_frame = 0, issued_band = 0, line_index = 16;
  int      trace_next_segment = 0;
  uint64_t trace_segments = 0, trace_lines = 0;
  top->pose_coord_line_valid = 0;

  while (out_frame < int(frames.size())) {
    if (cycle > 600000) {
      std::printf("ERROR watchdog at frame %d line %d x %d\n", out_frame, out_line, out_x);
      errors++;
      break;
    }

    // Frame rollover with the first job and with every frame's last band
    // job, then the band's sixteen lines
    top->timing_mesh_rollover = 0;
    if (first) {
      set_cfg(frames[0]);
      top->timing_mesh_rollover = 1;
      first = false;
    } else if (line_index == 16 && job_frame < int(frames.size()) && jobs_sent - bands_done < 4 &&
               rand_int(0, 7) == 0) {
      const Frame& fr = frames[job_frame];
      issued_frame = job_frame;
      issued_band = job_band;
      line_index = 0;
      jobs_sent++;
      if (job_band == fr.v / 16 - 1 && job_frame + 1 < int(frames.size())) {
        set_cfg(frames[job_frame + 1]);
        top->timing_mesh_rollover = 1;
      }
      if (++job_band == fr.v / 16) job_band = 0, job_frame++;
    }
    if (line_index < 16 && !top->pose_coord_line_valid) {
      set_line(frames[issued_frame], issued_band, line_index);
      top->pose_coord_line_valid = 1;
    }

    // Memory
    top->axi_mesh_req_ready = rand_int(0, 99) < 60;
    top->axi_mesh_beat_valid = 0;
    std::vector<int> eligible;
    for (int i = 0; i < int(bursts.size()); i++)
      if (bursts[i].ready_cycle <= cycle) eligible.push_back(i);
    if (!eligible.empty()) {
      int    pick = eligible[rand_int(0, int(eligible.size()) - 1)];
      Burst& b = bursts[pick];
      uint64_t addr = b.addr + uint64_t(b.sent) * 32;
      bool bad = false;
      for (const Frame& fr : frames)
        if (fr.error_row >= 0 && addr >= fr.base + uint64_t(fr.error_row) * fr.pitch &&
            addr < fr.base + uint64_t(fr.error_row) * fr.pitch + 32)
          bad = true;
      bool last = b.sent == b.beats - 1;
      put_mesh_beat(top->axi_mesh_beat, &mem[addr], bad, last, b.tag);
      top->axi_mesh_beat_valid = 1;
      b.sent++;
      if (last) bursts.erase(bursts.begin() + pick);
    }

    bool ready = rand_int(0, 99) < 80;
    top->cache_coord_ready = ready;
    bool trace_ready = rand_int(0, 99) < 60;
    top->cache_coord_trace_ready = trace_ready;
    top->eval();
    if (top->coord_cache_trace_valid && trace_ready) {
      // Whole lines of segments, in order; the unit test checks the ranges
      int segment = int(trace_seg_map().get(top->coord_cache_trace, "segment"));
      bool last = trace_seg_map().get(top->coord_cache_trace, "last_segment") != 0;
      if (segment != trace_next_segment) error("trace segment out of order");
      trace_next_segment = last ? 0 : segment + 1;
      trace_segments++;
      if (last) trace_lines++;
    }
    bool line_taken = top->pose_coord_line_valid && top->coord_pose_line_ready;

    if (top->mesh_axi_req_valid && top->axi_mesh_req_ready) {
      const FieldMap& req = mesh_req_map();
      Burst           b;
      b.tag = int(req.get(top->mesh_axi_req, "tag"));
      b.beats = int(req.get(top->mesh_axi_req, "len")) + 1;
      b.addr = req.get(top->mesh_axi_req, "addr");
      b.ready_cycle = cycle + rand_int(30, 300);
      bursts.push_back(b);
    }
    if (top->mesh_regs_error) error_pulses++;

    if (top->coord_cache_valid && ready) {
      const Frame& fr = frames[out_frame];
      const auto&     pw = top->coord_cache_pair;
      const FieldMap& pair = coord_pair_map();
      int             line = int(pair.get(pw, "line")), x = int(pair.get(pw, "x"));
      if (line != out_line || x != out_x || int(pair.get(pw, "frame_tag")) != fr.tag) {
        char text[120];
        std::snprintf(text, sizeof text, "pair (%d, %d) expected (%d, %d) of frame %d", line, x,
                      out_line, out_x, out_frame);
        error(text);
        break;
      }
      if (bool(pair.get(pw, "last_in_line")) != (x == fr.h - 2)) error("last_in_line");
      for (int f = 0; f < 6; f++) {
        RefCoord   model = ref_coord(fr.mesh, fr.hom_of_line(line), x + f / 3, line, f % 3, kWMin);
        bool       valid = ((pair.get(pw, "chan_valid") >> f) & 1) != 0;
        int32_t    cu = int32_t(sign_extend(pair.get(pw, "u" + std::to_string(f)), 24));
        int32_t    cv = int32_t(sign_extend(pair.get(pw, "v" + std::to_string(f)), 24));
        if (valid != model.valid || (valid && (cu != model.cu || cv != model.cv))) {
          char text[160];
          std::snprintf(text, sizeof text, "frame %d (%d, %d) ch %d got %d (%d, %d) expected %d (%d, %d)",
                        out_frame, x + f / 3, line, f % 3, valid, cu, cv, model.valid, model.cu, model.cv);
          error(text);
        }
        checked++;
        if (!model.valid) invalid++;
      }
      pairs++;
      out_x += 2;
      if (out_x == fr.h) {
        out_x = 0;
        if (++out_line % 16 == 0) bands_done++;
        if (out_line == fr.v) out_line = 0, out_frame++;
      }
    }
    clock();
    if (line_taken) {
      top->pose_coord_line_valid = 0;
      line_index++;
    }
  }

  top->final();
  std::printf("coord and mesh: frames %d, pairs %llu, coordinates checked %llu, invalid %llu, "
              "mesh error pulses %d\n",
              int(frames.size()), (unsigned long long)pairs, (unsigned long long)checked,
              (unsigned long long)invalid, error_pulses);
  std::printf("coord and mesh: trace lines %llu, trace segments %llu\n",
              (unsigned long long)trace_lines, (unsigned long long)trace_segments);
  if (trace_lines < 100) error("too few trace lines through the row buffer");
  if (error_pulses != 1) error("expected one mesh error pulse");
  if (invalid == 0) error("no channel invalidated by the mesh error");
  if (errors) {
    std::printf("FAIL tb_coord_mesh: %d errors\n", errors);
    return 1;
  }
  std::printf("PASS tb_coord_mesh\n");
  delete top;
  return 0;
}
