// =============================================================================
// tb_mesh_fetch.cpp : mesh fetcher unit testbench
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vvgm_mesh_fetch.h"
#include "tb_common.h"
#include "verilated.h"

namespace {

constexpr uint64_t kMemBytes = 1 << 22;

std::mt19937_64 rng(0x3e5bf37c4);
int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

struct Frame {
  int      tag, h, v;
  uint64_t base;    // bytes, 32-byte aligned
  uint32_t pitch;   // bytes
  int      error_row;   // -1 for none
  int cols() const { return (h + 31) / 32 + 1; }
  int rows() const { return (v + 31) / 32 + 1; }
};

struct Burst {
  int      tag, beats, sent = 0;
  uint64_t addr, ready_cycle;
  bool     error;
};

struct Bench {
  Vvgm_mesh_fetch*     top;
  uint64_t             cycle = 0;
  int                  errors = 0;
  std::vector<uint8_t> mem;
  std::vector<Burst>   bursts;
  std::vector<Frame>   frames;
  int                  frame_for_fetch = 0;   // frame whose rows the next requests belong to
  int                  error_bursts = 0, error_pulses = 0, requests = 0, max_interleave = 0;
  uint64_t             beats = 0;
  int                  last_beat_tag = -1, tag_switches = 0, early_rows = 0;
  uint64_t             trace_reads = 0, trace_timeouts = 0;
  std::vector<std::vector<bool>> rows_fetched;   // per frame, rows with a request this pass
  int                  busy_rollovers = 0;

  void error(const char* what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  bool row_of(uint64_t addr, int& frame, int& row) {
    for (int f = 0; f < int(frames.size()); f++) {
      const Frame& fr = frames[f];
      if (addr < fr.base) continue;
      uint64_t off = addr - fr.base;
      int      r = int(off / fr.pitch);
      if (r < fr.rows() && off - uint64_t(r) * fr.pitch < uint64_t(fr.cols()) * 16) {
        frame = f;
        row = r;
        return true;
      }
    }
    return false;
  }

  void clock() {
    top->clk = 1;
    top->eval();
    cycle++;
    top->clk = 0;
    top->eval();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // +seed=N replaces the fixed seed for exploration runs
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) rng.seed(std::strtoull(seed_arg + 6, nullptr, 0));
  Bench tb;
  tb.top = new Vvgm_mesh_fetch;
  Vvgm_mesh_fetch* top = tb.top;

  // Memory with distinct content everywhere
  tb.mem.resize(kMemBytes);
  for (auto& byte : tb.mem) byte = uint8_t(rng());

  // Frames: a mesh swap to a new base at every rollover, rows that cross
  // 4 KiB boundaries, one full-width frame and one row read with an error.
  tb.frames = {
      {0, 256, 128, 0x001000 - 0x120, 1120, -1},
      {1, 256, 128, 0x040000 + 0xfa0, 320, 2},
      {2, 2160, 96, 0x080000 - 0x40, 1120, -1},
      {3, 208, 160, 0x100000 + 0x7e0, 4096 + 32, 5},
      {0, 256, 64, 0x200000 - 0x20, 1120, -1},
  };
  for (const Frame& f : tb.frames)
    if (f.error_row >= 0) tb.error_bursts++;

  auto set_cfg = [&](const Frame& f) {
    for (int i = 0; i < 3; i++) top->timing_mesh_frame[i] = 0;
    put_mesh_frame(top->timing_mesh_frame, f.tag, f.h, f.v, f.base, f.pitch);
  };

  // Reset
  top->clk = 0;
  top->rst_n = 0;
  top->timing_mesh_rollover = 0;
  top->axi_mesh_req_ready = 0;
  top->axi_mesh_beat_valid = 0;
  top->coord_mesh_line_valid = 0;
  top->coord_mesh_trace_line_valid = 0;
  top->coord_mesh_rd_trace = 0;
  top->coord_mesh_rd_en = 0;
  top->eval();
  for (int i = 0; i < 5; i++) tb.clock();
  top->rst_n = 1;
  top->eval();
  for (int i = 0; i < 3; i++) {
    if (top->mesh_axi_req_valid || top->mesh_coord_ready) tb.error("activity after reset");
    tb.clock();
  }

  // Consumer state: the line it requests and the column it reads next
  uint64_t reads = 0, error_reads = 0, limit = 800000;

  // The first pass stops in frame 1 for a reset in mid-traffic. The memory
  // model drops its bursts with the reset, as the interconnect would.
  for (int pass = 0; pass < 2; pass++) {
  int  frame = 0, line = 0, col = 0, lower = 0, settle = 0, rollovers = 0;
  bool read_pending = false, reading = false;
  int  pend_frame = 0, pend_row = 0, pend_col = 0;
  bool started = false;
  // Trace requester: a line ahead of the consumer, or of the next frame
  bool t_active = false, t_reading = false;
  int  t_frame = 0, t_line = 0, t_settle = 0, t_left = 0, t_wait = 0;
  reads = error_reads = 0;
  tb.error_pulses = tb.early_rows = tb.busy_rollovers = 0;
  tb.rows_fetched.clear();
  for (const Frame& f : tb.frames) tb.rows_fetched.emplace_back(f.rows(), false);

  while (frame < int(tb.frames.size())) {
    if (pass == 0 && frame == 1 && line >= 40 && !tb.bursts.empty()) break;
    if (tb.cycle > limit) {
      std::printf("ERROR watchdog: frame %d line %d\n", frame, line);
      tb.errors++;
      break;
    }
    const Frame& fr = tb.frames[frame];

    // Rollover for frame 0 at the start, and for frame f + 1 during the last
    // band of frame f, as the timing unit issues it. In frame 1 it comes in
    // band 0, while the four rows held are 0 to 3 and row 4 cannot be fetched
    // yet. The fetcher must hold the next frame's configuration until row 4
    // of frame 1 has been allocated, and only then fetch the new mesh.
    top->timing_mesh_rollover = 0;
    int rollover_line = frame == 1 ? 16 : fr.v - 16;
    if (rollovers == 0 || (rollovers == frame + 1 && line >= rollover_line && rollovers < int(tb.frames.size()))) {
      if (rollovers > 0) {
        bool rows_left = false;
        for (bool fetched : tb.rows_fetched[frame]) rows_left = rows_left || !fetched;
        if (rows_left) tb.busy_rollovers++;
      }
      set_cfg(tb.frames[rollovers]);
      top->timing_mesh_rollover = 1;
      rollovers++;
      started = true;
    }

    // Address channel
    top->axi_mesh_req_ready = rand_int(0, 99) < 70;

    // Response beats, one eligible burst chosen at random
    top->axi_mesh_beat_valid = 0;
    std::vector<int> eligible;
    for (int i = 0; i < int(tb.bursts.size()); i++)
      if (tb.bursts[i].ready_cycle <= tb.cycle) eligible.push_back(i);
    if (int(eligible.size()) > tb.max_interleave) tb.max_interleave = int(eligible.size());
    if (!eligible.empty() && rand_int(0, 99) < 85) {
      int    pick = eligible[rand_int(0, int(eligible.size()) - 1)];
      Burst& b = tb.bursts[pick];
      uint64_t addr = b.addr + uint64_t(b.sent) * 32;
      bool last = b.sent == b.beats - 1;
      put_mesh_beat(top->axi_mesh_beat, &tb.mem[addr], b.error && b.sent == 0, last, b.tag);
      top->axi_mesh_beat_valid = 1;
      if (b.tag != tb.last_beat_tag) tb.tag_switches++;
      tb.last_beat_tag = b.tag;
      tb.beats++;
      b.sent++;
      if (last) tb.bursts.erase(tb.bursts.begin() + pick);
    }

    // Consumer: present the line, wait one cycle, wait for ready, read all
    // vertices of both rows, then move on by a random number of lines
    top->coord_mesh_rd_en = 0;
    top->coord_mesh_line_valid = started;
    top->coord_mesh_line = line;
    top->coord_mesh_frame_tag = fr.tag;
    if (settle > 0) {
      settle--;
    } else if (!reading && top->mesh_coord_ready) {
      reading = true;
      col = 0;
      lower = 0;
    }
    int issue_row = -1, issue_col = 0, issue_frame = frame;
    if (reading && started) {
      top->coord_mesh_rd_en = 1;
      top->coord_mesh_rd_lower = lower;
      top->coord_mesh_rd_col = col;
      issue_row = line / 32 + lower;
      issue_col = col;
    }

    // The trace reads a few vertices of its line in cycles the consumer
    // leaves free
    top->coord_mesh_rd_trace = 0;
    if (!t_active && started && rand_int(0, 3) == 0) {
      t_line = line + rand_int(1, 15);
      t_frame = frame;
      if (t_line >= fr.v) t_line -= fr.v, t_frame++;
      if (t_frame < int(tb.frames.size()) && t_frame <= rollovers - 1) {
        t_active = true, t_reading = false, t_settle = 1, t_left = rand_int(2, 8), t_wait = 0;
      }
    }
    top->coord_mesh_trace_line_valid = t_active;
    top->coord_mesh_trace_line = t_line;
    top->coord_mesh_trace_frame_tag = tb.frames[t_frame].tag;
    if (t_active) {
      if (t_settle > 0) {
        t_settle--;
      } else if (!t_reading && top->mesh_coord_trace_ready) {
        t_reading = true;
      } else if (!t_reading && ++t_wait > 2000) {
        t_active = false;
        tb.trace_timeouts++;
      }
      if (t_reading && !top->coord_mesh_rd_en) {
        int lower_row = rand_int(0, 1);
        int c = rand_int(0, tb.frames[t_frame].cols() - 1);
        top->coord_mesh_rd_en = 1;
        top->coord_mesh_rd_trace = 1;
        top->coord_mesh_rd_lower = lower_row;
        top->coord_mesh_rd_col = c;
        issue_row = t_line / 32 + lower_row, issue_col = c, issue_frame = t_frame;
        tb.trace_reads++;
        if (--t_left == 0) t_active = false;
      }
    }
    top->eval();

    // Check the read issued last cycle
    if (read_pending) {
      const Frame& pf = tb.frames[pend_frame];
      uint64_t     addr = pf.base + uint64_t(pend_row) * pf.pitch + uint64_t(pend_col) * 16;
      bool         match = true;
      // The vertex fields lie in memory byte order, byte k in bits 8k+7:8k
      for (int k = 0; k < mesh_vertex_map().width() / 8; k++)
        if (get_bits(top->mesh_coord_rd_vertex, 8 * k, 8) != tb.mem[addr + k]) match = false;
      if (!match) {
        char text[120];
        std::snprintf(text, sizeof text, "vertex frame %d row %d col %d wrong", pend_frame, pend_row,
                      pend_col);
        tb.error(text);
      }
      bool expect_error = pend_row == pf.error_row;
      if (bool(top->mesh_coord_rd_error) != expect_error) tb.error("row error flag");
      if (expect_error) error_reads++;
      reads++;
    }
    read_pending = issue_row >= 0;
    pend_frame = issue_frame, pend_row = issue_row, pend_col = issue_col;
    if (top->mesh_regs_error) tb.error_pulses++;

    // Address handshake
    if (top->mesh_axi_req_valid && top->axi_mesh_req_ready) {
      const FieldMap& req = mesh_req_map();
      int             tag = int(req.get(top->mesh_axi_req, "tag")), len = int(req.get(top->mesh_axi_req, "len"));
      uint64_t        addr = req.get(top->mesh_axi_req, "addr");
      int      f = -1, r = -1;
      tb.requests++;
      if (addr % 32) tb.error("unaligned burst");
      if ((addr % 4096) + uint64_t(len + 1) * 32 > 4096) tb.error("burst crosses 4 KiB");
      for (const Burst& b : tb.bursts)
        if (b.tag == tag) tb.error("second burst on a tag");
      if (!tb.row_of(addr, f, r) || !tb.row_of(addr + uint64_t(len) * 32 + 31 - 16, f, r)) {
        tb.error("burst outside every mesh row");
      } else {
        // The row's last vertex may end half way into the last beat
        Burst b;
        b.tag = tag;
        b.beats = len + 1;
        b.addr = addr;
        b.ready_cycle = tb.cycle + rand_int(20, 200);
        b.error = (r == tb.frames[f].error_row) && addr == tb.frames[f].base + uint64_t(r) * tb.frames[f].pitch;
        tb.bursts.push_back(b);
        tb.rows_fetched[f][r] = true;
        if (f > frame) tb.early_rows++;
      }
    }

    // Consumer progress
    if (reading) {
      if (lower == 0) {
        lower = 1;
      } else {
        lower = 0;
        col++;
        if (col == fr.cols()) {
          reading = false;
          line += rand_int(1, 9);
          if (line >= fr.v) {
            line = 0;
            frame++;
          }
          settle = 1;
        }
      }
    }

    tb.clock();
  }
  if (pass == 0) {
    top->rst_n = 0;
    top->timing_mesh_rollover = 0;
    top->axi_mesh_beat_valid = 0;
    top->coord_mesh_rd_en = 0;
    top->coord_mesh_trace_line_valid = 0;
    top->eval();
    tb.bursts.clear();
    for (int i = 0; i < 4; i++) {
      if (top->mesh_axi_req_valid || top->mesh_coord_ready || top->mesh_regs_error ||
          top->mesh_coord_trace_ready)
        tb.error("output active in reset");
      tb.clock();
    }
    top->rst_n = 1;
    std::printf("mesh fetch: reset in mid-traffic at cycle %llu\n", (unsigned long long)tb.cycle);
  }
  }

  // Drain any read still in flight
  top->final();
  std::printf("mesh fetch: frames %d, requests %d, beats %llu, reads %llu, error reads %llu, "
              "error pulses %d, max bursts ready at once %d, tag switches %d, "
              "next-frame bursts during the last band %d\n",
              int(tb.frames.size()), tb.requests, (unsigned long long)tb.beats,
              (unsigned long long)reads, (unsigned long long)error_reads, tb.error_pulses,
              tb.max_interleave, tb.tag_switches, tb.early_rows);
  if (tb.error_pulses != tb.error_bursts) tb.error("mesh error pulses differ from error bursts");
  if (error_reads == 0) tb.error("no read of an error row");
  if (tb.max_interleave < 2) tb.error("responses never interleaved");
  if (reads == 0) tb.error("nothing read");
  if (tb.early_rows == 0) tb.error("next frame never fetched during the last band");
  if (tb.busy_rollovers == 0) tb.error("no rollover while rows of the frame were unfetched");

  // Every row of every frame fetched in the full pass
  for (int f = 0; f < int(tb.frames.size()); f++)
    for (int r = 0; r < tb.frames[f].rows(); r++)
      if (!tb.rows_fetched[f][r]) {
        char text[80];
        std::snprintf(text, sizeof text, "frame %d row %d never fetched", f, r);
        tb.error(text);
      }
  std::printf("mesh fetch: trace reads %llu, trace lines given up %llu\n",
              (unsigned long long)tb.trace_reads, (unsigned long long)tb.trace_timeouts);
  if (tb.trace_reads == 0) tb.error("no trace read");
  if (tb.errors) {
    std::printf("FAIL tb_mesh_fetch: %d errors\n", tb.errors);
    return 1;
  }
  std::printf("PASS tb_mesh_fetch\n");
  delete top;
  return 0;
}
