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

// -----------------------------------------------------------------------------
// Directed frame sequences
// -----------------------------------------------------------------------------
// The pixel path walks its frames at one line per line_cycles, with
// blank_lines of blanking after each frame. A line whose rows are not ready in
// time is missed, as the line buffer's abort drops it, and the walk moves on.
// Memory answers in order after a fixed latency.
struct Mark {
  int walk = -1, line = 0, cycles = 0;   // walk position, line, cycles into it
};

struct Rollover {
  Mark at;
  int  frame;
};

struct Sequence {
  const char*           name;
  std::vector<Frame>    frames;
  std::vector<int>      walk;        // frames the pixel path requests, in order
  std::vector<Rollover> rollovers;
  Mark                  hold_from, hold_until;     // no beat in between
  Mark                  stall_from, stall_until;   // request ready low in between
  std::vector<std::pair<int, int>> coded_from;     // walk position, first line coded
  std::vector<int>      early;       // walk positions with rows 0 and 1 read ahead
  int                   line_cycles = 112, blank_lines = 20, lead_lines = 4, latency = 60;
};

void run_sequence(Bench& tb, const Sequence& seq) {
  Vvgm_mesh_fetch* top = tb.top;
  const int        errors_before = tb.errors;
  char             text[160];
  tb.frames = seq.frames;
  tb.bursts.clear();

  // Reset
  top->rst_n = 0;
  top->timing_mesh_rollover = 0;
  top->axi_mesh_req_ready = 0;
  top->axi_mesh_beat_valid = 0;
  top->coord_mesh_line_valid = 0;
  top->coord_mesh_trace_line_valid = 0;
  top->coord_mesh_rd_trace = 0;
  top->coord_mesh_rd_en = 0;
  top->eval();
  for (int i = 0; i < 4; i++) tb.clock();
  top->rst_n = 1;
  top->eval();

  // Walk state
  const int nframes = int(seq.frames.size());
  int       walk = 0, line = -seq.lead_lines, in_line = 0, rollovers = 0;
  int       read_step = -1;   // next read of the current line, -1 before ready
  bool      presented = false, read_pending = false;
  int       pend_frame = 0, pend_row = 0, pend_col = 0;
  int       left_rows = 0, requests = 0;
  std::vector<int>      announced(nframes, -1);   // rollover order
  std::vector<uint64_t> first_line(seq.walk.size(), 0);
  std::vector<std::vector<uint64_t>> row_request(nframes);
  std::vector<std::vector<int>>      coded(seq.walk.size());
  for (int f = 0; f < nframes; f++) row_request[f].assign(seq.frames[f].rows(), 0);
  for (size_t w = 0; w < seq.walk.size(); w++) coded[w].assign(seq.frames[seq.walk[w]].v, 0);

  auto reached = [&](const Mark& m) {
    if (m.walk < 0) return false;
    if (walk != m.walk) return walk > m.walk;
    if (line != m.line) return line > m.line;
    return in_line >= m.cycles;
  };

  while (walk < int(seq.walk.size())) {
    const Frame& fr = seq.frames[seq.walk[walk]];
    const int    cols = fr.cols();

    // Rollovers
    top->timing_mesh_rollover = 0;
    if (rollovers < int(seq.rollovers.size()) && reached(seq.rollovers[rollovers].at)) {
      const Frame& next = seq.frames[seq.rollovers[rollovers].frame];
      for (int i = 0; i < 3; i++) top->timing_mesh_frame[i] = 0;
      put_mesh_frame(top->timing_mesh_frame, next.tag, next.h, next.v, next.base, next.pitch);
      top->timing_mesh_rollover = 1;
      announced[seq.rollovers[rollovers].frame] = rollovers;
      rollovers++;
    }

    // Memory
    top->axi_mesh_req_ready = !(reached(seq.stall_from) && !reached(seq.stall_until));
    top->axi_mesh_beat_valid = 0;
    const bool held = reached(seq.hold_from) && !reached(seq.hold_until);
    if (!held && !tb.bursts.empty() && tb.bursts.front().ready_cycle <= tb.cycle) {
      Burst&   b = tb.bursts.front();
      uint64_t addr = b.addr + uint64_t(b.sent) * 32;
      bool     last = b.sent == b.beats - 1;
      put_mesh_beat(top->axi_mesh_beat, &tb.mem[addr], false, last, b.tag);
      top->axi_mesh_beat_valid = 1;
      b.sent++;
      if (last) tb.bursts.erase(tb.bursts.begin());
    }

    // Pixel path: a new line in the first cycle of each active line, the
    // last line held through blanking
    if (line == 0 && in_line == 0) first_line[walk] = tb.cycle;
    if (line >= 0 && line < fr.v) {
      if (in_line == 0) read_step = -1;
      presented = true;
      top->coord_mesh_line = line;
      top->coord_mesh_frame_tag = fr.tag;
    }
    top->coord_mesh_line_valid = presented;
    top->coord_mesh_rd_en = 0;
    int issue_row = -1, issue_col = 0;
    const bool active = line >= 0 && line < fr.v;
    if (active && read_step < 0 && in_line >= 1 && top->mesh_coord_ready &&
        in_line + 2 * cols <= seq.line_cycles)
      read_step = 0;
    if (active && read_step >= 0 && read_step < 2 * cols) {
      top->coord_mesh_rd_en = 1;
      top->coord_mesh_rd_lower = read_step & 1;
      top->coord_mesh_rd_col = read_step >> 1;
      issue_row = line / 32 + (read_step & 1);
      issue_col = read_step >> 1;
      if (++read_step == 2 * cols) coded[walk][line] = 1;
    }
    top->eval();

    // Read issued last cycle
    if (read_pending) {
      const Frame& pf = seq.frames[pend_frame];
      uint64_t     addr = pf.base + uint64_t(pend_row) * pf.pitch + uint64_t(pend_col) * 16;
      bool         match = true;
      for (int k = 0; k < mesh_vertex_map().width() / 8; k++)
        if (get_bits(top->mesh_coord_rd_vertex, 8 * k, 8) != tb.mem[addr + k]) match = false;
      if (!match || top->mesh_coord_rd_error) {
        std::snprintf(text, sizeof text, "%s: vertex frame %d row %d col %d wrong", seq.name,
                      pend_frame, pend_row, pend_col);
        tb.error(text);
      }
    }
    read_pending = issue_row >= 0;
    pend_frame = seq.walk[walk], pend_row = issue_row, pend_col = issue_col;

    // Address handshake
    if (top->mesh_axi_req_valid && top->axi_mesh_req_ready) {
      const FieldMap& req = mesh_req_map();
      int      tag = int(req.get(top->mesh_axi_req, "tag")), len = int(req.get(top->mesh_axi_req, "len"));
      uint64_t addr = req.get(top->mesh_axi_req, "addr");
      int      f = -1, r = -1;
      requests++;
      if (!tb.row_of(addr, f, r)) {
        std::snprintf(text, sizeof text, "%s: burst at 0x%llx outside every row", seq.name,
                      (unsigned long long)addr);
        tb.error(text);
      } else {
        Burst b;
        b.tag = tag;
        b.beats = len + 1;
        b.addr = addr;
        b.ready_cycle = tb.cycle + seq.latency;
        b.error = false;
        tb.bursts.push_back(b);
        const Frame& rf = seq.frames[f];
        if (addr == rf.base + uint64_t(r) * rf.pitch) {
          if (row_request[f][r] == 0) row_request[f][r] = tb.cycle;
          // A row of a frame announced before the one the pixel path requests
          if (presented && announced[f] < announced[seq.walk[walk]]) left_rows++;
        }
      }
    }

    // Walk
    if (++in_line == seq.line_cycles) {
      in_line = 0;
      if (++line == fr.v + seq.blank_lines) {
        line = 0;
        walk++;
      }
    }
    tb.clock();
  }

  // Bursts still due are answered before the verdict
  for (int i = 0; i < 400 && !tb.bursts.empty(); i++) {
    top->timing_mesh_rollover = 0;
    top->coord_mesh_rd_en = 0;
    top->axi_mesh_req_ready = 1;
    top->axi_mesh_beat_valid = 0;
    if (tb.bursts.front().ready_cycle <= tb.cycle) {
      Burst& b = tb.bursts.front();
      bool   last = b.sent == b.beats - 1;
      put_mesh_beat(top->axi_mesh_beat, &tb.mem[b.addr + uint64_t(b.sent) * 32], false, last, b.tag);
      top->axi_mesh_beat_valid = 1;
      b.sent++;
      if (last) tb.bursts.erase(tb.bursts.begin());
    }
    top->eval();
    tb.clock();
  }
  if (!tb.bursts.empty()) tb.error("bursts left unanswered");

  // Verdict
  int missed = 0, lines = 0;
  for (const auto& from : seq.coded_from) {
    const std::vector<int>& walk_coded = coded[from.first];
    for (int l = from.second; l < int(walk_coded.size()); l++) {
      lines++;
      if (!walk_coded[l]) missed++;
    }
  }
  if (missed) {
    std::snprintf(text, sizeof text, "%s: %d of %d lines that must be coded were missed", seq.name,
                  missed, lines);
    tb.error(text);
  }
  if (left_rows > 2) {
    std::snprintf(text, sizeof text, "%s: %d rows of left frames requested", seq.name, left_rows);
    tb.error(text);
  }
  for (int w : seq.early) {
    const int f = seq.walk[w];
    for (int r = 0; r < 2; r++)
      if (row_request[f][r] == 0 || row_request[f][r] >= first_line[w]) {
        std::snprintf(text, sizeof text, "%s: row %d of walk frame %d not read ahead", seq.name, r, w);
        tb.error(text);
      }
  }
  int coded_total = 0, line_total = 0;
  for (const auto& walk_coded : coded)
    for (int c : walk_coded) coded_total += c, line_total++;
  std::printf("mesh fetch: %s: %d of %d lines coded, %d of %d required lines missed, "
              "%d requests, %d left-frame rows: %s\n",
              seq.name, coded_total, line_total, missed, lines, requests, left_rows,
              tb.errors == errors_before ? "pass" : "FAIL");
}

std::vector<Sequence> sequences() {
  std::vector<Sequence> list;

  // A rollover that prepares a frame which never runs (tag 1), then a start
  // (tag 2) in blanking. The pixel path goes from tag 0 to tag 2.
  {
    Sequence s;
    s.name = "dead frame";
    s.frames = {{0, 64, 64, 0x010000, 1120, -1},
                {1, 64, 64, 0x020000, 1120, -1},
                {2, 64, 64, 0x030000, 1120, -1},
                {3, 64, 64, 0x040000, 1120, -1}};
    s.walk = {0, 2, 3};
    s.rollovers = {{{0, -4, 0}, 0}, {{0, 46, 56}, 1}, {{0, 65, 0}, 2}, {{1, 46, 56}, 3}};
    s.coded_from = {{0, 0}, {1, 0}, {2, 0}};
    s.early = {2};
    list.push_back(s);
  }

  // A memory stall from the first row to the next frame's line 20 leaves
  // every slot in fill, so the fetch frame still has rows to start when the
  // pixel path moves on.
  {
    Sequence s;
    s.name = "frame left";
    s.frames = {{0, 64, 256, 0x100000, 1120, -1},
                {1, 64, 256, 0x140000, 1120, -1},
                {2, 64, 64, 0x180000, 1120, -1}};
    s.walk = {0, 1, 2};
    s.rollovers = {{{0, -4, 0}, 0}, {{0, 238, 56}, 1}, {{1, 238, 56}, 2}};
    s.hold_from = {0, 8, 0};
    s.hold_until = {1, 20, 0};
    s.coded_from = {{1, 22}, {2, 0}};
    s.early = {2};
    list.push_back(s);
  }

  // A stop and a start (tag 2, the tag in between went to a frame that never
  // ran) while the fetch waits for a slot and beats are due to every slot,
  // which arrive once the pixel path requests the started frame.
  {
    Sequence s;
    s.name = "start while waiting";
    s.frames = {{0, 64, 256, 0x200000, 1120, -1},
                {2, 64, 64, 0x240000, 1120, -1},
                {3, 64, 64, 0x280000, 1120, -1}};
    s.walk = {0, 1, 2};
    s.rollovers = {{{0, -4, 0}, 0}, {{0, 257, 0}, 1}, {{1, 46, 56}, 2}};
    s.hold_from = {0, 8, 0};
    s.hold_until = {1, 0, 10};
    s.coded_from = {{1, 0}, {2, 0}};
    s.early = {2};
    list.push_back(s);
  }

  // The same with two bursts per row and the request channel stalled, so that
  // a row of the old frame is still being issued when the pixel path
  // requests the started frame.
  {
    Sequence s;
    s.name = "start while issuing";
    s.frames = {{0, 1024, 256, 0x300000, 1120, -1},
                {2, 1024, 64, 0x340000, 1120, -1},
                {3, 1024, 64, 0x380000, 1120, -1}};
    s.walk = {0, 1, 2};
    s.rollovers = {{{0, -4, 0}, 0}, {{0, 257, 0}, 1}, {{1, 46, 56}, 2}};
    s.stall_from = {0, 8, 0};
    s.stall_until = {1, 0, 10};
    s.coded_from = {{1, 1}, {2, 0}};
    s.early = {2};
    list.push_back(s);

    // The stall ends in the last cycle of blanking, so that the row's issue
    // ends and a slot is free in the cycle of the started frame's first line.
    s.name = "start as issue ends";
    s.stall_until = {0, 256 + 19, 111};
    list.push_back(s);
  }
  return list;
}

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

  for (const Sequence& seq : sequences()) run_sequence(tb, seq);

  // Drain any read still in flight
  top->final();
  if (tb.errors) {
    std::printf("FAIL tb_mesh_fetch: %d errors\n", tb.errors);
    return 1;
  }
  std::printf("PASS tb_mesh_fetch\n");
  delete top;
  return 0;
}
