// =============================================================================
// tb_packer.cpp : vgm_packer stream testbench with encoder models
// =============================================================================
#include <deque>
#include <map>
#include <memory>
#include <set>

#include "Vvgm_packer.h"
#include "tb_util.h"
#include "verilated.h"

static const unsigned NUM_SLICES = 4;
static const unsigned BEAT_BYTES = 8;
static const size_t ENC_CHUNKS = 3;  // chunks an encoder can hold, as its rate buffer does

// -----------------------------------------------------------------------------
// Line command and chunk rules
// -----------------------------------------------------------------------------
struct LineCmd {
  unsigned line = 0;
  bool first = false, last = false, copy = false, bpp10 = false;
  unsigned frame = 0, epoch = 0, slice_width = 0;
};

static uint64_t pack_cmd(const LineCmd &c) {
  const FieldMap &map = line_cmd_map();
  uint64_t v = 0;
  map.set(v, "line", c.line);
  map.set(v, "first_line", c.first);
  map.set(v, "last_line", c.last);
  map.set(v, "frame_tag", c.frame);
  map.set(v, "copy_above", c.copy);
  map.set(v, "bpp10", c.bpp10);
  map.set(v, "epoch", c.epoch);
  map.set(v, "slice_width", c.slice_width);
  return v;
}

static unsigned chunk_bytes(const LineCmd &c) { return c.bpp10 ? c.slice_width * 10 / 8 : c.slice_width; }

// TUSER: start_of_frame 0, start_of_line 1, slice 3:2, copy 4, bpp10 5, epoch 9:6, line 21:10
static uint32_t chunk_user(const LineCmd &c, unsigned slice) {
  uint32_t u = 0;
  u |= uint32_t(c.first && slice == 0) << 0;
  u |= uint32_t(slice == 0) << 1;
  u |= slice << 2;
  u |= uint32_t(c.copy) << 4;
  u |= uint32_t(c.bpp10) << 5;
  u |= (c.epoch & 0xF) << 6;
  u |= (c.line & 0xFFF) << 10;
  return u;
}

struct ExpChunk {
  std::vector<uint8_t> bytes;
  uint32_t user;
  bool frame_end;
  unsigned frame;
  unsigned line;
  unsigned slice;
};

// Encoder rate buffer as the packer sees it: finished chunks in order
struct EncChunk {
  std::vector<uint8_t> bytes;
  long ready_cycle;
  unsigned reads = 0;
};

class PackerBench {
 public:
  PackerBench(VerilatedContext *context) : dut(new Vvgm_packer(context)) {}

  std::unique_ptr<Vvgm_packer> dut;
  TbErrors errors;
  std::mt19937_64 rng;
  long cycle = 0;

  std::deque<EncChunk> enc[NUM_SLICES];
  std::deque<ExpChunk> expected;
  unsigned beat_index = 0;
  long beats_seen = 0, chunks_seen = 0, frames_expected = 0, frames_done = 0;
  long frame_end_cycle = -1;
  long line_gap_cycles = 0;
  bool in_line = false;
  long last_beat_cycle = 0;
  int ready_percent = 100;
  uint64_t read_word[NUM_SLICES] = {};
  bool read_pending[NUM_SLICES] = {};

  int chance(int percent) { return int(rng() % 100) < percent; }

  void start(uint64_t seed) {
    rng.seed(seed);
    dut->clk = 0;
    dut->rst_n = 1;
    dut->lb_pack_line_valid = 0;
    dut->lb_pack_line = rng() & ((1ull << 34) - 1);
    dut->enc_pack_chunk_avail = 0;
    dut->m_axis_tready = 0;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    for (int i = 0; i < 3; ++i) {
      if (dut->m_axis_tvalid) errors.fail("tvalid high in reset");
      dut->m_axis_tready = rng() & 1;
      dut->clk = 1;
      dut->eval();
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
  }

  // Reset in mid-stream: everything in flight is discarded
  void reset_now(int cycles) {
    dut->lb_pack_line_valid = 0;
    dut->rst_n = 0;
    dut->eval();
    for (int i = 0; i < cycles; ++i) {
      if (dut->m_axis_tvalid || dut->pack_enc_rd_en || dut->pack_enc_chunk_pop || dut->pack_regs_frame_done) {
        errors.fail("cycle %ld: stream or encoder outputs active in reset", cycle);
      }
      dut->m_axis_tready = rng() & 1;
      dut->clk = 1;
      dut->eval();
      ++cycle;
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
    for (unsigned s = 0; s < NUM_SLICES; ++s) {
      enc[s].clear();
      read_pending[s] = false;
    }
    chunks_lost += long(expected.size());
    expected.clear();
    dropped_frames.clear();
    frame_chunks_sent.clear();
    frames_begun.clear();
    last_push_frame = -1;
    beat_index = 0;
    frames_expected = frames_done;
    frame_end_cycle = -1;
    in_line = false;
    crc_run = 0xFFFFFFFFu;
    ++resets;
  }

  long chunks_lost = 0;
  long resets = 0;
  long frames_dropped = 0, frames_cut = 0, forced_copies = 0, dropped_chunks_sent = 0;
  long stall_from = -1, stall_to = -1;
  int stall_ready_percent = 0;
  long last_push_frame = -1;
  std::set<unsigned> dropped_frames;
  std::map<unsigned, long> frame_chunks_sent;
  std::set<unsigned> frames_begun;  // line 0 pushed since the last reset

  // Queue a line command and the chunks it must produce. As the line buffer
  // does, a line is coded only while the packer has an entry free and every
  // encoder has room for a chunk.
  void push_line(LineCmd c, int enc_delay_max) {
    bool room = dut->pack_lb_room;
    for (unsigned s = 0; s < NUM_SLICES; ++s) room = room && enc[s].size() < ENC_CHUNKS;
    if (!c.copy && !room) {
      c.copy = true;
      ++forced_copies;
    }
    bool dropped = dropped_frames.count(c.frame) != 0;
    unsigned bytes = chunk_bytes(c);
    for (unsigned s = 0; s < NUM_SLICES; ++s) {
      ExpChunk exp;
      exp.user = chunk_user(c, s);
      exp.frame_end = c.last && s == NUM_SLICES - 1;
      exp.frame = c.frame;
      exp.line = c.line;
      exp.slice = s;
      exp.bytes.assign(bytes, 0);
      if (c.copy) {
        exp.bytes[0] = 0x80;
      } else {
        EncChunk chunk;
        for (auto &b : exp.bytes) b = uint8_t(rng());
        chunk.bytes = exp.bytes;
        chunk.ready_cycle = cycle + (enc_delay_max ? long(rng() % enc_delay_max) : 0);
        enc[s].push_back(chunk);
      }
      if (!dropped) expected.push_back(exp);
    }
    if (c.last && !dropped) ++frames_expected;
    if (c.first) frames_begun.insert(c.frame);
    last_push_frame = long(c.frame);
    dut->lb_pack_line_valid = 1;
    dut->lb_pack_line = pack_cmd(c);
  }

  void step() {
    // Encoder outputs for this cycle
    uint32_t avail = 0;
    for (unsigned s = 0; s < NUM_SLICES; ++s) {
      if (!enc[s].empty() && enc[s].front().ready_cycle <= cycle) avail |= 1u << s;
      uint64_t word = read_pending[s] ? read_word[s] : rng();
      dut->enc_pack_rd_data[2 * s] = uint32_t(word);
      dut->enc_pack_rd_data[2 * s + 1] = uint32_t(word >> 32);
    }
    dut->enc_pack_chunk_avail = avail;
    bool stalled = cycle >= stall_from && cycle < stall_to;
    dut->m_axis_tready = chance(stalled ? stall_ready_percent : ready_percent);
    dut->eval();

    // Sample before the edge
    uint32_t rd_en = dut->pack_enc_rd_en;
    uint32_t pop = dut->pack_enc_chunk_pop;
    bool fire = dut->m_axis_tvalid && dut->m_axis_tready;
    uint64_t tdata = dut->m_axis_tdata;
    uint32_t tkeep = dut->m_axis_tkeep, tuser = dut->m_axis_tuser;
    bool tlast = dut->m_axis_tlast;
    if (in_line && !dut->m_axis_tvalid) ++line_gap_cycles;
    if (dut->pack_regs_frame_dropped) drop_frame();
    if (dut->pack_regs_frame_done) {
      ++frames_done;
      if (dut->pack_regs_frame_crc != crc_frame) {
        errors.fail("cycle %ld: frame CRC 0x%08x, expected 0x%08x", cycle, dut->pack_regs_frame_crc, crc_frame);
      }
      if (frame_end_cycle < 0 || cycle - frame_end_cycle > 3) {
        errors.fail("cycle %ld: frame_done without a frame end beat just before", cycle);
      }
      frame_end_cycle = -1;
    }

    dut->clk = 1;
    dut->eval();
    ++cycle;
    dut->lb_pack_line_valid = 0;
    dut->lb_pack_line = rng() & ((1ull << 34) - 1);

    // Encoder reads and pops
    for (unsigned s = 0; s < NUM_SLICES; ++s) {
      read_pending[s] = false;
      if ((rd_en >> s) & 1u) {
        if (!((avail >> s) & 1u)) {
          errors.fail("cycle %ld: slice %u read without a chunk", cycle, s);
        } else {
          EncChunk &chunk = enc[s].front();
          uint64_t word = 0;
          for (unsigned b = 0; b < BEAT_BYTES; ++b) {
            unsigned n = chunk.reads * BEAT_BYTES + b;
            if (n < chunk.bytes.size()) word |= uint64_t(chunk.bytes[n]) << (8 * b);
          }
          ++chunk.reads;
          read_word[s] = word;
          read_pending[s] = true;
        }
      }
      if ((pop >> s) & 1u) {
        if (enc[s].empty()) {
          errors.fail("cycle %ld: slice %u pop without a chunk", cycle, s);
        } else {
          unsigned words = unsigned((enc[s].front().bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES);
          if (enc[s].front().reads != words) {
            errors.fail("cycle %ld: slice %u popped after %u reads of %u", cycle, s, enc[s].front().reads, words);
          }
          enc[s].pop_front();
        }
      }
    }

    if (fire) check_beat(tdata, tkeep, tlast, tuser);

    dut->clk = 0;
    dut->eval();
  }

  // Frame CRC-32 of the expected stream, IEEE 802.3 reflected
  uint32_t crc_run = 0xFFFFFFFFu;
  uint32_t crc_frame = 0;

  static uint32_t crc_byte(uint32_t crc, uint8_t byte) {
    crc ^= byte;
    for (int bit = 0; bit < 8; ++bit) crc = (crc & 1u) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
    return crc;
  }

  // The pulse follows the overflowing line by one cycle and names its frame,
  // which leaves the expected stream whole.
  void drop_frame() {
    if (last_push_frame < 0) {
      errors.fail("cycle %ld: frame dropped without a line", cycle);
      return;
    }
    unsigned frame = unsigned(last_push_frame);
    if (!dropped_frames.insert(frame).second) {
      errors.fail("cycle %ld: frame %u dropped twice", cycle, frame);
      return;
    }
    ++frames_dropped;
    if (frame_chunks_sent[frame] != 0) ++frames_cut;
    std::deque<ExpChunk> kept;
    bool had_end = false;
    for (auto &exp : expected) {
      if (exp.frame == frame) {
        had_end = had_end || exp.frame_end;
        if (beat_index != 0 && &exp == &expected.front()) {
          errors.fail("cycle %ld: frame %u dropped in the middle of a chunk", cycle, frame);
        }
      } else {
        kept.push_back(exp);
      }
    }
    if (had_end) --frames_expected;
    expected = kept;
  }

  void check_beat(uint64_t tdata, uint32_t tkeep, bool tlast, uint32_t tuser) {
    ++beats_seen;
    last_beat_cycle = cycle;
    if (expected.empty()) {
      errors.fail("cycle %ld: unexpected beat", cycle);
      return;
    }
    ExpChunk &exp = expected.front();
    if (beat_index == 0) {
      // Every frame on the stream begins at its start of frame, except one that
      // a reset cut into.
      if (frame_chunks_sent[exp.frame] == 0 && frames_begun.count(exp.frame) && !(tuser & 1u)) {
        errors.fail("cycle %ld: frame %u begins without start of frame", cycle, exp.frame);
      }
      ++frame_chunks_sent[exp.frame];
    }
    unsigned beats = unsigned((exp.bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES);
    bool last = beat_index == beats - 1;
    unsigned valid = last ? unsigned(exp.bytes.size() - beat_index * BEAT_BYTES) : BEAT_BYTES;
    uint32_t keep = (1u << valid) - 1;
    uint32_t user = beat_index == 0 ? exp.user : 0;
    if (tkeep != keep || tlast != last || tuser != user) {
      errors.fail("cycle %ld: line %u slice %u beat %u keep 0x%02x last %d user 0x%06x, expected 0x%02x %d 0x%06x",
                  cycle, exp.line, exp.slice, beat_index, tkeep, tlast, tuser, keep, last, user);
    }
    if (beat_index == 0 && (exp.user & 1u)) crc_run = 0xFFFFFFFFu;
    for (unsigned b = 0; b < valid; ++b) crc_run = crc_byte(crc_run, exp.bytes[beat_index * BEAT_BYTES + b]);
    for (unsigned b = 0; b < valid; ++b) {
      uint8_t got = uint8_t(tdata >> (8 * b));
      uint8_t want = exp.bytes[beat_index * BEAT_BYTES + b];
      if (got != want) {
        errors.fail("cycle %ld: line %u slice %u byte %u = 0x%02x, expected 0x%02x", cycle, exp.line, exp.slice,
                    beat_index * BEAT_BYTES + b, got, want);
        break;
      }
    }
    in_line = true;
    if (last) {
      if (exp.frame_end) {
        frame_end_cycle = cycle;
        crc_frame = ~crc_run;
      }
      if (exp.slice == NUM_SLICES - 1) in_line = false;
      expected.pop_front();
      ++chunks_seen;
      beat_index = 0;
    } else {
      ++beat_index;
    }
  }
};

// -----------------------------------------------------------------------------
// Common end of a case
// -----------------------------------------------------------------------------
static void drain(PackerBench &tb) {
  long watchdog = 0;
  while (!tb.expected.empty() || tb.frames_done < tb.frames_expected) {
    long before = tb.beats_seen;
    tb.step();
    watchdog = tb.beats_seen == before ? watchdog + 1 : 0;
    if (watchdog > 5000) {
      tb.errors.fail("cycle %ld: watchdog, %zu chunks outstanding", tb.cycle, tb.expected.size());
      break;
    }
  }
  for (int i = 0; i < 20; ++i) tb.step();
}

static void check_end(PackerBench &tb) {
  if (tb.frames_done != tb.frames_expected) {
    tb.errors.fail("%ld frame_done pulses, expected %ld", tb.frames_done, tb.frames_expected);
  }
  for (unsigned s = 0; s < NUM_SLICES; ++s) {
    if (!tb.enc[s].empty()) tb.errors.fail("slice %u has %zu chunks left in the encoder", s, tb.enc[s].size());
  }
  if (tb.frames_cut != 0) tb.errors.fail("%ld dropped frames had begun on the stream", tb.frames_cut);
}

// -----------------------------------------------------------------------------
// Case: frames of line commands against encoder models and random TREADY
// -----------------------------------------------------------------------------
static void run_stream(PackerBench &tb, const TestCase &tc) {
  unsigned slice_width = unsigned(case_arg(tc, 1));
  bool bpp10 = case_arg(tc, 2) != 0;
  unsigned lines = unsigned(case_arg(tc, 3));
  unsigned frames = unsigned(case_arg(tc, 4));
  tb.ready_percent = int(case_arg(tc, 5));
  int copy_percent = int(case_arg(tc, 6));
  long period = case_arg(tc, 7);
  int enc_delay_max = int(case_arg(tc, 8));
  bool check_gaps = case_arg(tc, 9) != 0;
  long reset_line = case_arg(tc, 10);

  long total_chunks = 0;
  for (unsigned f = 0; f < frames; ++f) {
    for (unsigned l = 0; l < lines; ++l) {
      LineCmd c;
      c.line = l;
      c.first = l == 0;
      c.last = l == lines - 1;
      c.frame = f;
      c.copy = tb.chance(copy_percent);
      c.bpp10 = bpp10;
      c.epoch = unsigned(tb.rng() & 0xF);
      c.slice_width = slice_width;
      tb.push_line(c, enc_delay_max);
      total_chunks += NUM_SLICES;
      long jitter = period / 8 ? long(tb.rng() % (period / 8)) : 0;
      if (reset_line > 0 && long(f * lines + l) == reset_line) {
        // Reset part way through this line's chunks, then a command in the first cycle
        for (long i = long(tb.rng() % (period / 2)); i > 0; --i) tb.step();
        tb.reset_now(1 + int(tb.rng() % 3));
        continue;
      }
      for (long i = 0; i < period - jitter; ++i) tb.step();
    }
  }
  drain(tb);
  total_chunks -= tb.chunks_lost;
  if (tb.frames_dropped != 0) tb.errors.fail("%ld frames dropped", tb.frames_dropped);
  if (reset_line > 0 && tb.resets != 1) tb.errors.fail("reset did not happen");
  if (tb.chunks_seen != total_chunks) {
    tb.errors.fail("%ld chunks seen, expected %ld", tb.chunks_seen, total_chunks);
  }
  check_end(tb);
  if (check_gaps && tb.line_gap_cycles != 0) {
    tb.errors.fail("%ld idle cycles inside lines with TREADY high", tb.line_gap_cycles);
  }
}

// -----------------------------------------------------------------------------
// Case: TREADY held low across frame rollovers that change the bit rate
// -----------------------------------------------------------------------------
// Lines arrive once per period and frames are separated by blanking periods
// without lines. Within the stall bound no chunk may be lost; past it whole
// frames are dropped, counted, and the stream resumes at a start of frame.
static void run_stall(PackerBench &tb, const TestCase &tc) {
  unsigned slice_width = unsigned(case_arg(tc, 1));
  unsigned lines = unsigned(case_arg(tc, 2));
  unsigned blank = unsigned(case_arg(tc, 3));
  unsigned frames = unsigned(case_arg(tc, 4));
  long period = case_arg(tc, 5);
  tb.ready_percent = int(case_arg(tc, 6));
  long stall_start = case_arg(tc, 7);
  long stall_periods = case_arg(tc, 8);
  tb.stall_ready_percent = int(case_arg(tc, 9));
  int copy_percent = int(case_arg(tc, 10));
  bool expect_drops = case_arg(tc, 11) != 0;

  tb.stall_from = stall_start * period;
  tb.stall_to = tb.stall_from + stall_periods * period;
  long pushed = 0;
  for (unsigned f = 0; f < frames; ++f) {
    for (unsigned l = 0; l < lines; ++l) {
      LineCmd c;
      c.line = l;
      c.first = l == 0;
      c.last = l == lines - 1;
      c.frame = f;
      c.bpp10 = (f & 1) != 0;
      c.epoch = (f * 3 + 1) & 0xF;
      c.slice_width = slice_width;
      c.copy = tb.chance(copy_percent);
      tb.push_line(c, int(period / 2));
      ++pushed;
      for (long i = 0; i < period; ++i) tb.step();
    }
    for (long i = 0; i < long(blank) * period; ++i) tb.step();
  }
  drain(tb);
  check_end(tb);

  long kept_frames = long(frames) - tb.frames_dropped;
  if (tb.frames_done != kept_frames) {
    tb.errors.fail("%ld frames completed, expected %ld", tb.frames_done, kept_frames);
  }
  if (!expect_drops && tb.frames_dropped != 0) {
    tb.errors.fail("%ld frames dropped within the stall bound", tb.frames_dropped);
  }
  if (expect_drops && tb.frames_dropped == 0) tb.errors.fail("no frame dropped past the stall bound");
  if (expect_drops && tb.dropped_frames.count(frames - 1) != 0) {
    tb.errors.fail("the stream did not resume for the last frame");
  }
  if (tb.stall_to - tb.stall_from < 2L * long(lines + blank) * period && !expect_drops &&
      tb.stall_ready_percent == 0) {
    tb.errors.fail("stall shorter than two frames");
  }
  std::printf("stall    %ld lines, stall %ld cycles (%.2f frames), %ld copies forced, %ld frames dropped %s\n",
              pushed, tb.stall_to - tb.stall_from,
              double(tb.stall_to - tb.stall_from) / double(long(lines + blank) * period), tb.forced_copies,
              tb.frames_dropped, tb.dropped_frames.empty() ? "" : "(listed below)");
  for (unsigned frame : tb.dropped_frames) std::printf("         frame %u dropped\n", frame);
}

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  return run_case_file(argc, argv, "tb_packer", [&context](const TestCase &tc) {
    PackerBench tb(context.get());
    tb.start(uint64_t(case_arg(tc, 0)));
    if (tc.name == "stream") {
      run_stream(tb, tc);
    } else if (tc.name == "stall") {
      run_stall(tb, tc);
    } else {
      unknown_case(tc);
    }
    tb.dut->final();
    std::printf("%-8s seed %-4ld width %-4ld bpp%-2d cycles %-7ld beats %-7ld chunks %-5ld frames %-3ld %s\n",
                tc.name.c_str(), case_arg(tc, 0), case_arg(tc, 1), case_arg(tc, 2) ? 10 : 8, tb.cycle,
                tb.beats_seen, tb.chunks_seen, tb.frames_done, tb.errors.count ? "FAIL" : "ok");
    return tb.errors.count;
  });
}
