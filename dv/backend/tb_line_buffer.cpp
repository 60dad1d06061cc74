// =============================================================================
// tb_line_buffer.cpp : vgm_line_buffer deadline and slice stream testbench
// =============================================================================
#include <algorithm>
#include <deque>
#include <map>
#include <memory>

#include "Vvgm_line_buffer.h"
#include "tb_util.h"
#include "verilated.h"

static const unsigned NUM_SLICES = 4;
static const unsigned MAX_PIXEL_OFFSET = 8;

// -----------------------------------------------------------------------------
// Case parameters
// -----------------------------------------------------------------------------
struct Config {
  uint64_t seed;
  unsigned h_active, h_total, v_active, v_blank, frames;
  int source_percent;    // chance of offering a pair in a free cycle
  int stall_permille;    // chance of a stall at the start of a line
  int stall_max;         // longest stall in cycles
  int late_max;          // pairs still sent after an abort
  int room_miss_percent; // chance that one encoder lacks room at a slot
  bool random_order;     // pairs of a line in random order
  bool expect_all_coded;
  long reset_cycle;      // reset in mid-traffic at this cycle, 0 for none
  bool tag_gap;          // the frame tag skips one after frame 0, as after a stop
  bool late_pair;        // one pair of frame 0's last line arrives after frame 1's first slot
};

struct Slot {
  long cycle;
  unsigned frame, line;
  bool first, last, bpp10;
  unsigned tag;
  unsigned epoch;
  bool coded = false;
};

struct LineKey {
  unsigned frame, line;
  bool operator<(const LineKey &o) const { return frame != o.frame ? frame < o.frame : line < o.line; }
};

struct LineData {
  std::vector<uint32_t> rgb;   // pixel x
  std::vector<bool> written;   // pair x / 2
  unsigned written_count = 0;
  long open_cycle = -1, close_cycle = -1;
};

struct PixelBeat {
  long cycle;
  uint32_t pix[NUM_SLICES];
};

class LineBufferBench {
 public:
  LineBufferBench(VerilatedContext *context, const Config &config) : dut(new Vvgm_line_buffer(context)), cfg(config) {
    rng.seed(cfg.seed);
  }

  std::unique_ptr<Vvgm_line_buffer> dut;
  Config cfg;
  TbErrors errors;
  std::mt19937_64 rng;
  long cycle = 0;

  // Raster schedule
  std::map<long, Slot> slots;
  std::map<long, unsigned> blanks;  // vblank cycle, frame that follows
  std::map<unsigned, long> blank_of;  // frame, its vblank cycle
  std::map<unsigned, long> first_slot_of;
  long end_cycle = 0;

  // Line contents and windows
  std::map<LineKey, LineData> lines;

  // Source state
  unsigned src_frame = 0, src_line = 0;
  std::vector<unsigned> src_order;
  unsigned src_pos = 0;
  bool src_valid = false;
  unsigned src_x = 0;
  long src_stall = 0;
  long src_hold_cycles = 0;
  bool src_done = false;
  std::map<LineKey, int> aborted;  // pairs still to send after an abort

  // Pair withheld from frame 0's last line and sent after frame 1's first slot
  bool held = false, held_sent = false, injecting = false;
  unsigned held_x = 0;
  long held_release = 0;
  long held_wait = 0;

  // Expected outputs
  std::deque<Slot> slots_pending;
  std::deque<PixelBeat> pixels_expected;
  long pixel_offset = -1;
  long slots_seen = 0, coded_lines = 0, missed_lines = 0, miss_pulses = 0;
  long pairs_written = 0, pairs_dropped = 0;

  int chance(int percent) { return int(rng() % 100) < percent; }

  // ---------------------------------------------------------------------------
  // Schedule and contents
  // ---------------------------------------------------------------------------
  void build_schedule(long first_blank) {
    long blank = first_blank;
    for (unsigned f = 0; f < cfg.frames; ++f) {
      blanks[blank] = f;
      blank_of[f] = blank;
      first_slot_of[f] = blank + long(cfg.v_blank) * cfg.h_total;
      bool bpp10 = rng() & 1;
      for (unsigned l = 0; l < cfg.v_active; ++l) {
        Slot s;
        s.cycle = blank + long(cfg.v_blank + l) * cfg.h_total;
        s.frame = f;
        s.line = l;
        s.first = l == 0;
        s.last = l == cfg.v_active - 1;
        s.tag = frame_tag(f);
        s.bpp10 = bpp10;
        s.epoch = (f * 5 + 3) & 0xF;
        slots[s.cycle] = s;

        LineData &data = lines[{f, l}];
        data.rgb.resize(cfg.h_active);
        for (auto &p : data.rgb) p = uint32_t(rng()) & 0x3FFFFFFF;
        data.written.assign(cfg.h_active / 2, false);
        data.close_cycle = s.cycle;
        data.open_cycle = l >= 2 ? s.cycle - cfg.h_total : blank;
      }
      blank += long(cfg.v_blank + cfg.v_active) * cfg.h_total;
    }
    end_cycle = blank + 50;
  }

  unsigned frame_epoch(unsigned f) const { return (f * 5 + 3) & 0xF; }
  unsigned frame_tag(unsigned f) const { return (f + (cfg.tag_gap && f >= 1 ? 1 : 0)) & 3; }

  void start_source_line() {
    src_order.clear();
    for (unsigned i = 0; i < cfg.h_active / 2; ++i) src_order.push_back(2 * i);
    if (cfg.random_order) std::shuffle(src_order.begin(), src_order.end(), rng);
    src_pos = 0;
    if (int(rng() % 1000) < cfg.stall_permille) src_stall = long(rng() % (cfg.stall_max + 1));
  }

  void next_source_line() {
    if (++src_line == cfg.v_active) {
      src_line = 0;
      if (++src_frame == cfg.frames) {
        src_done = true;
        return;
      }
    }
    start_source_line();
  }

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  void drive_pair() {
    auto &pair = dut->filter_lb_pair;
    if (!src_valid) {
      for (int w = 0; w < 3; ++w) pair[w] = uint32_t(rng());
      pair[2] &= 0x03FFFFFF;
      dut->filter_lb_valid = 0;
      return;
    }
    unsigned frame = injecting ? 0 : src_frame;
    unsigned line = injecting ? cfg.v_active - 1 : src_line;
    unsigned x = injecting ? held_x : src_x;
    const LineData &data = lines[{frame, line}];
    put_bits(pair, 0, 30, data.rgb[x]);
    put_bits(pair, 30, 30, data.rgb[x + 1]);
    put_bits(pair, 60, 1, x + 2 == cfg.h_active);
    put_bits(pair, 61, 2, frame_tag(frame));
    put_bits(pair, 63, 4, frame_epoch(frame));
    put_bits(pair, 67, 12, x);
    put_bits(pair, 79, 12, line);
    // Poison flags follow from the pixel data, so a held pair keeps them
    dut->filter_lb_poison = (data.rgb[x] ^ (data.rgb[x + 1] >> 1)) & 3;
    dut->filter_lb_valid = 1;
  }

  void choose_pair() {
    if (src_valid) return;
    if (held && !held_sent && cycle >= held_release) {
      injecting = true;
      held_sent = true;
      src_valid = true;
      src_hold_cycles = 0;
      return;
    }
    if (src_done) return;
    // A frame after a stop starts no earlier than its blanking.
    if (cfg.tag_gap && src_frame >= 1 && src_line == 0 && cycle <= blank_of[src_frame]) return;
    if (src_stall > 0) {
      --src_stall;
      return;
    }
    auto it = aborted.find({src_frame, src_line});
    if (it != aborted.end() && it->second <= 0) {
      next_source_line();
      return choose_pair();
    }
    if (!offer_now && !chance(cfg.source_percent)) return;
    offer_now = false;
    src_x = src_order[src_pos];
    if (cfg.late_pair && !held && src_frame == 0 && src_line == cfg.v_active - 1 &&
        src_pos + 1 == src_order.size() && first_slot_of.count(1)) {
      held = true;
      held_x = src_x;
      held_release = first_slot_of[1] + 3;
      if (++src_pos == src_order.size()) next_source_line();
      return;
    }
    src_valid = true;
    src_hold_cycles = 0;
    if (it != aborted.end()) --it->second;
  }

  void drive_slot(bool &is_slot, bool &is_blank) {
    auto slot = slots.find(cycle);
    is_slot = slot != slots.end();
    auto blank = blanks.find(cycle);
    is_blank = blank != blanks.end();
    dut->timing_lb_vblank = is_blank;
    dut->timing_lb_slot_valid = is_slot;
    if (is_slot) {
      const Slot &s = slot->second;
      uint64_t v = cfg.h_active & 0xFFF;
      v |= uint64_t(s.epoch & 0xF) << 12;
      v |= uint64_t(s.bpp10) << 16;
      v |= uint64_t(s.tag & 3) << 17;
      v |= uint64_t(s.last) << 19;
      v |= uint64_t(s.first) << 20;
      v |= uint64_t(s.line & 0xFFF) << 21;
      dut->timing_lb_slot = v;
    } else {
      dut->timing_lb_slot = rng() & ((1ull << 33) - 1);
    }
    dut->timing_lb_vblank_tag = is_blank ? frame_tag(blank->second) : uint32_t(rng() & 3);
    uint32_t room = 0xF;
    bool pack_room = true;
    if (is_slot && chance(cfg.room_miss_percent)) {
      if (chance(25)) {
        pack_room = false;
      } else {
        room &= ~(1u << (rng() % NUM_SLICES));
      }
    }
    if (!is_slot && chance(10)) {
      room = uint32_t(rng()) & 0xF;
      pack_room = chance(50);
    }
    dut->enc_lb_room = room;
    dut->pack_lb_room = pack_room;
  }

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  // Reset in mid-traffic, then the raster restarts from blanking
  void reset_now() {
    dut->rst_n = 0;
    dut->eval();
    for (int i = 0; i < 3; ++i) {
      if (dut->lb_filter_ready || dut->lb_enc_line_valid || dut->lb_pack_line_valid || dut->lb_enc_pix_valid ||
          dut->lb_coord_abort || dut->lb_regs_miss) {
        errors.fail("cycle %ld: outputs active in reset", cycle);
      }
      dut->filter_lb_valid = rng() & 1;
      dut->timing_lb_slot_valid = 0;
      dut->timing_lb_vblank = 0;
      dut->clk = 1;
      dut->eval();
      ++cycle;
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
    slots_expected -= long(slots_pending.size());
    slots_pending.clear();
    pixels_expected.clear();
    slots.clear();
    blanks.clear();
    blank_of.clear();
    first_slot_of.clear();
    lines.clear();
    held = held_sent = injecting = false;
    aborted.clear();
    src_frame = src_line = 0;
    src_valid = false;
    src_done = false;
    src_stall = 0;
    build_schedule(cycle + 1 + long(rng() % 20));
    start_source_line();
    src_stall = 0;
    offer_now = true;  // a pair in the first cycle after reset, which must wait
    ++resets;
  }

  long slots_expected = 0;
  long resets = 0;
  bool offer_now = false;
  long late_pairs_dropped = 0;

  void step() {
    if (cfg.reset_cycle > 0 && cycle == cfg.reset_cycle) reset_now();
    choose_pair();
    drive_pair();
    bool is_slot, is_blank;
    drive_slot(is_slot, is_blank);
    dut->eval();

    bool ready = dut->lb_filter_ready;
    bool fire = src_valid && ready;
    uint32_t room = dut->enc_lb_room;
    bool pack_room = dut->pack_lb_room;
    check_ready(is_slot || is_blank, ready);
    check_outputs();

    // Expected decision at the slot, from the pairs written before it
    if (is_slot) {
      Slot s = slots[cycle];
      LineData &data = lines[{s.frame, s.line}];
      s.coded = data.written_count == cfg.h_active / 2 && room == 0xF && pack_room;
      if (cfg.expect_all_coded && !s.coded) {
        errors.fail("cycle %ld: frame %u line %u missed (%u of %u pairs, room 0x%x)", cycle, s.frame, s.line,
                    data.written_count, cfg.h_active / 2, room);
      }
      slots_pending.push_back(s);
      ++slots_expected;
    }

    if (fire) accept_pair();

    dut->clk = 1;
    dut->eval();
    ++cycle;
    dut->clk = 0;
    dut->eval();

    if (src_valid && ++src_hold_cycles > 4L * cfg.h_total * (cfg.v_active + cfg.v_blank)) {
      errors.fail("cycle %ld: watchdog, pair of frame %u line %u x %u never taken", cycle, src_frame, src_line,
                  src_x);
      src_valid = false;
      src_done = true;
    }
  }

  void accept_pair() {
    if (injecting) {
      // Frame 0's window closed long ago, so the pair must be dropped.
      injecting = false;
      src_valid = false;
      ++pairs_dropped;
      ++late_pairs_dropped;
      held_wait = src_hold_cycles;
      return;
    }
    LineData &data = lines[{src_frame, src_line}];
    if (cycle >= data.open_cycle && cycle < data.close_cycle) {
      if (data.written[src_x / 2]) errors.fail("pair written twice");
      data.written[src_x / 2] = true;
      ++data.written_count;
      ++pairs_written;
    } else {
      ++pairs_dropped;
    }
    src_valid = false;
    if (++src_pos == src_order.size()) next_source_line();
  }

  // Ready against the write windows; slot and blanking cycles may go either way
  void check_ready(bool event_cycle, bool ready) {
    if (!src_valid || event_cycle) return;
    if (injecting) {
      if (!ready) errors.fail("cycle %ld: pair of an older frame stalls the warp path", cycle);
      return;
    }
    const LineData &data = lines[{src_frame, src_line}];
    // Free from the window's opening on, and late pairs are taken and dropped
    bool expect = cycle > data.open_cycle;
    if (ready != expect) {
      errors.fail("cycle %ld: ready %d for frame %u line %u (window %ld..%ld), expected %d", cycle, ready, src_frame,
                  src_line, data.open_cycle, data.close_cycle, expect);
    }
  }

  void check_outputs() {
    bool line_valid = dut->lb_enc_line_valid;
    bool pack_valid = dut->lb_pack_line_valid;
    uint64_t enc_cmd = dut->lb_enc_line, pack_cmd = dut->lb_pack_line;
    if (line_valid != pack_valid || (line_valid && enc_cmd != pack_cmd)) {
      errors.fail("cycle %ld: encoder and packer line commands differ", cycle);
    }
    if (dut->lb_regs_miss) ++miss_pulses;

    if (line_valid) {
      if (slots_pending.empty()) {
        errors.fail("cycle %ld: line command without a slot", cycle);
      } else {
        Slot s = slots_pending.front();
        slots_pending.pop_front();
        ++slots_seen;
        long latency = cycle - s.cycle;
        const FieldMap &map = line_cmd_map();
        unsigned line = unsigned(map.get(enc_cmd, "line"));
        bool first = map.get(enc_cmd, "first_line"), last = map.get(enc_cmd, "last_line");
        unsigned tag = unsigned(map.get(enc_cmd, "frame_tag"));
        bool copy = map.get(enc_cmd, "copy_above");
        bool bpp10 = map.get(enc_cmd, "bpp10");
        unsigned epoch = unsigned(map.get(enc_cmd, "epoch")), width = unsigned(map.get(enc_cmd, "slice_width"));
        if (latency < 1 || latency > 3 || line != s.line || first != s.first || last != s.last ||
            tag != s.tag || copy == s.coded || bpp10 != s.bpp10 || epoch != s.epoch ||
            width != cfg.h_active / 4) {
          errors.fail("cycle %ld: line command (line %u first %d last %d tag %u copy %d bpp10 %d epoch %u width %u)"
                      " latency %ld for frame %u line %u coded %d",
                      cycle, line, first, last, tag, copy, bpp10, epoch, width, latency, s.frame, s.line, s.coded);
        }
        bool abort = dut->lb_coord_abort, miss = dut->lb_regs_miss;
        if (abort != !s.coded || miss != !s.coded || (abort && dut->lb_coord_abort_line != s.line)) {
          errors.fail("cycle %ld: abort %d line %u miss %d for frame %u line %u coded %d", cycle, abort,
                      dut->lb_coord_abort_line, miss, s.frame, s.line, s.coded);
        }
        if (s.coded) {
          ++coded_lines;
          expect_pixels(s);
        } else {
          ++missed_lines;
          aborted[{s.frame, s.line}] = int(rng() % (cfg.late_max + 1));
        }
      }
    } else if (dut->lb_coord_abort || dut->lb_regs_miss) {
      errors.fail("cycle %ld: abort or miss outside a line command", cycle);
    }
    check_pixels();
  }

  void expect_pixels(const Slot &s) {
    // The first coded line fixes the offset; later lines must keep it.
    long offset = pixel_offset < 0 ? -1 : pixel_offset;
    const LineData &data = lines[{s.frame, s.line}];
    unsigned width = cfg.h_active / 4;
    for (unsigned k = 0; k < width; ++k) {
      PixelBeat beat;
      beat.cycle = offset < 0 ? -long(k) - 1 : cycle + offset + 2L * k;
      for (unsigned sl = 0; sl < NUM_SLICES; ++sl) beat.pix[sl] = data.rgb[sl * width + k];
      pixels_expected.push_back(beat);
    }
    pending_line_cycle = cycle;
  }

  long pending_line_cycle = 0;

  void check_pixels() {
    uint32_t valid = dut->lb_enc_pix_valid;
    if (!pixels_expected.empty() && pixels_expected.front().cycle < 0 && valid) {
      // First pixel of the first coded line: learn the offset
      long offset = cycle - pending_line_cycle;
      if (offset < 1 || offset > long(MAX_PIXEL_OFFSET)) {
        errors.fail("cycle %ld: first pixel %ld cycles after the line command", cycle, offset);
      }
      pixel_offset = offset;
      for (auto &beat : pixels_expected) {
        if (beat.cycle < 0) beat.cycle = pending_line_cycle + offset + 2L * (-beat.cycle - 1);
      }
    }
    bool expect = !pixels_expected.empty() && pixels_expected.front().cycle == cycle;
    if (expect) {
      const PixelBeat &beat = pixels_expected.front();
      if (valid != 0xF) {
        errors.fail("cycle %ld: pixel valid 0x%x, expected all slices", cycle, valid);
      }
      for (unsigned sl = 0; sl < NUM_SLICES; ++sl) {
        uint32_t got = uint32_t(get_bits(dut->lb_enc_pix, 30 * sl, 30));
        if (got != beat.pix[sl]) {
          errors.fail("cycle %ld: slice %u pixel 0x%08x, expected 0x%08x", cycle, sl, got, beat.pix[sl]);
        }
      }
      pixels_expected.pop_front();
    } else if (valid) {
      errors.fail("cycle %ld: unexpected pixel valid 0x%x", cycle, valid);
    }
    if (!pixels_expected.empty() && pixels_expected.front().cycle >= 0 && pixels_expected.front().cycle < cycle) {
      errors.fail("cycle %ld: pixel expected at cycle %ld never came", cycle, pixels_expected.front().cycle);
      pixels_expected.pop_front();
    }
  }

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  void run() {
    dut->clk = 0;
    dut->rst_n = 1;
    dut->filter_lb_valid = 0;
    dut->timing_lb_slot_valid = 0;
    dut->timing_lb_vblank = 0;
    dut->enc_lb_room = 0xF;
    dut->pack_lb_room = 1;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    for (int i = 0; i < 3; ++i) {
      dut->clk = 1;
      dut->eval();
      dut->clk = 0;
      dut->eval();
      if (dut->lb_filter_ready || dut->lb_enc_line_valid || dut->lb_enc_pix_valid) {
        errors.fail("outputs active in reset");
      }
    }
    dut->rst_n = 1;
    build_schedule(20);
    start_source_line();
    while (cycle < end_cycle) step();

    if (!slots_pending.empty() || slots_seen != slots_expected) {
      errors.fail("%ld line commands for %ld slots", slots_seen, slots_expected);
    }
    if (cfg.reset_cycle > 0 && resets != 1) errors.fail("reset did not happen");
    if (!pixels_expected.empty()) errors.fail("%zu pixels never came", pixels_expected.size());
    if (miss_pulses != missed_lines) errors.fail("%ld miss pulses for %ld missed lines", miss_pulses, missed_lines);
    if (!src_done) errors.fail("source still on frame %u line %u at the end", src_frame, src_line);
    if (cfg.late_pair && late_pairs_dropped != 1) errors.fail("late pair of frame 0 not sent and dropped");
    dut->final();
  }
};

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  return run_case_file(argc, argv, "tb_line_buffer", [&context](const TestCase &tc) {
    if (tc.name != "frames") unknown_case(tc);
    Config cfg;
    cfg.seed = uint64_t(case_arg(tc, 0));
    cfg.h_active = unsigned(case_arg(tc, 1));
    cfg.h_total = unsigned(case_arg(tc, 2));
    cfg.v_active = unsigned(case_arg(tc, 3));
    cfg.v_blank = unsigned(case_arg(tc, 4));
    cfg.frames = unsigned(case_arg(tc, 5));
    cfg.source_percent = int(case_arg(tc, 6));
    cfg.stall_permille = int(case_arg(tc, 7));
    cfg.stall_max = int(case_arg(tc, 8));
    cfg.late_max = int(case_arg(tc, 9));
    cfg.room_miss_percent = int(case_arg(tc, 10));
    cfg.random_order = case_arg(tc, 11) != 0;
    cfg.expect_all_coded = case_arg(tc, 12) != 0;
    cfg.reset_cycle = case_arg(tc, 13);
    cfg.tag_gap = case_arg(tc, 14) != 0;
    cfg.late_pair = case_arg(tc, 15) != 0;

    LineBufferBench tb(context.get(), cfg);
    tb.run();
    std::printf("%-7s seed %-4ld h_active %-5u cycles %-7ld coded %-4ld missed %-4ld pairs %-6ld dropped %-5ld"
                " late pair waited %ld %s\n",
                tc.name.c_str(), long(cfg.seed), cfg.h_active, tb.cycle, tb.coded_lines, tb.missed_lines,
                tb.pairs_written, tb.pairs_dropped, tb.held_wait, tb.errors.count ? "FAIL" : "ok");
    return tb.errors.count;
  });
}
