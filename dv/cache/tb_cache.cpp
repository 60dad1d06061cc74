// =============================================================================
// tb_cache.cpp : texel cache unit testbench
// =============================================================================
#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vvgm_texel_cache.h"
#include "Vvgm_texel_cache___024root.h"
#include "tb_common.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Bit fields of the packed structures, least significant first
// -----------------------------------------------------------------------------
namespace layout {
// coord_pair_t, 430 bits
constexpr int kCoordW = 48;  // texel_coord_t, u above v
constexpr int kPairChanValid = 288;
constexpr int kPairBorderColor = 294;
constexpr int kPairBorderMode = 324;
constexpr int kPairHeight = 325;
constexpr int kPairWidth = 337;
constexpr int kPairPitch = 349;
constexpr int kPairBase = 365;
constexpr int kPairTag = 399;
// cache_window_t, 2192 bits, channel c window at 640 c
constexpr int kWinSel = 1920;
constexpr int kSelW = 33;
constexpr int kWinBorderColor = 2118;
constexpr int kWinPoison = 2148;
constexpr int kWinChanValid = 2154;
constexpr int kWinLast = 2160;
constexpr int kWinTag = 2161;
constexpr int kTagW = 31;
constexpr int kChanWindowW = 640;
// probe_t, 86 bits: one window at 2, tile of bank b at 2 + 20 b (ty low, tx
// high), need bits above the four tiles
constexpr int kProbePin = 0;
constexpr int kProbeNext = 1;
constexpr int kProbeTiles = 2;
constexpr int kProbeTilesW = 84;
constexpr int kProbeTileW = 20;
constexpr int kProbeNeed = 80;
// fill_beat_t, 265 bits
constexpr int kBeatError = 256;
constexpr int kBeatHalf = 257;
constexpr int kBeatRid = 258;
// flip_stats_t, 12 bits
constexpr int kFlipStatProbe = 8;
constexpr int kFlipStatProbeWait = 7;
}  // namespace layout

// -----------------------------------------------------------------------------
// Sizes of the specification
// -----------------------------------------------------------------------------
constexpr int kReadIds = 128;
constexpr int kFillSlots = 320;
constexpr int kWays = 8;
constexpr int kSets = 256;
constexpr int kPinLimit = 4;
constexpr int kQueueDepth = 512;
constexpr int kProbeQueueDepth = 128;

// -----------------------------------------------------------------------------
// Test configuration
// -----------------------------------------------------------------------------
struct Config {
  std::map<std::string, std::string> values;
  mutable std::map<std::string, bool> used;

  bool load(const std::string& path) {
    std::ifstream in(path);
    if (!in) return false;
    std::string line;
    while (std::getline(in, line)) {
      const auto hash = line.find('#');
      if (hash != std::string::npos) line = line.substr(0, hash);
      const auto eq = line.find('=');
      if (eq == std::string::npos) {
        if (line.find_first_not_of(" \t\r") != std::string::npos) {
          std::fprintf(stderr, "FAIL: unparsed line in %s: %s\n", path.c_str(), line.c_str());
          return false;
        }
        continue;
      }
      auto trim = [](std::string s) {
        const auto a = s.find_first_not_of(" \t\r");
        const auto b = s.find_last_not_of(" \t\r");
        return a == std::string::npos ? std::string() : s.substr(a, b - a + 1);
      };
      values[trim(line.substr(0, eq))] = trim(line.substr(eq + 1));
    }
    return true;
  }
  std::string str(const std::string& key, const std::string& dflt) const {
    used[key] = true;
    auto it = values.find(key);
    return it == values.end() ? dflt : it->second;
  }
  double num(const std::string& key, double dflt) const {
    used[key] = true;
    auto it = values.find(key);
    return it == values.end() ? dflt : std::atof(it->second.c_str());
  }
};

// -----------------------------------------------------------------------------
// Memory image
// -----------------------------------------------------------------------------
// Every 64-byte line has defined contents, a hash of its address, so a fill
// from a wrong base or pitch reads different texels.
// A reset may be followed by new buffer contents at the same addresses, as
// nothing is cached across it, so the generation changes the image.
static uint64_t g_mem_generation = 0;

// Buffers that the renderer has written again, each a range of line addresses
// with the image it holds now
struct Rewrite {
  uint64_t first;
  uint64_t end;
  uint64_t image;
};
static std::vector<Rewrite> g_rewrites;

// The image of a line after the first rewrites of the list, all of them by
// default
static uint64_t line_generation(uint64_t line_addr, size_t rewrites = SIZE_MAX) {
  for (size_t i = std::min(rewrites, g_rewrites.size()); i-- > 0;) {
    const Rewrite& r = g_rewrites[i];
    if (line_addr >= r.first && line_addr < r.end) return g_mem_generation + (r.image << 32);
  }
  return g_mem_generation;
}

static uint32_t hash_word(uint64_t key, uint64_t generation) {
  uint64_t x = key ^ (generation * 0x9e3779b97f4a7c15ULL);
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return static_cast<uint32_t>(x);
}

static uint32_t mem_word(uint64_t line_addr, int word, size_t rewrites = SIZE_MAX) {
  return hash_word((line_addr << 4) | static_cast<uint64_t>(word), line_generation(line_addr, rewrites));
}

static uint32_t mem_word_of(uint64_t line_addr, int word, uint64_t generation) {
  return hash_word((line_addr << 4) | static_cast<uint64_t>(word), generation);
}

struct Source {
  uint64_t base = 0;  // 64-byte units
  uint32_t pitch = 0;  // tiles
  uint32_t width = 0;
  uint32_t height = 0;
  bool border = false;
  uint32_t border_color = 0;
};

static uint32_t texel_at(const Source& s, int x, int y, size_t rewrites = SIZE_MAX) {
  const uint64_t line = s.base + static_cast<uint64_t>(y >> 2) * s.pitch + static_cast<uint64_t>(x >> 2);
  return mem_word(line, 4 * (y & 3) + (x & 3), rewrites) & 0x3fffffffu;
}

// -----------------------------------------------------------------------------
// Pixel pairs
// -----------------------------------------------------------------------------
struct Pair {
  uint32_t line = 0;
  uint32_t x = 0;
  uint32_t epoch = 0;
  uint32_t frame_tag = 0;
  bool last_in_line = false;
  Source src;
  uint32_t chan_valid = 0;
  uint64_t offer_cycle = 0;  // first cycle the pair may be offered
  bool lead_in = false;      // previous frame's line, outside the figures
  uint64_t id = 0;           // given by the testbench when offered
  size_t image = SIZE_MAX;   // rewrites in effect at the band's issue, all when SIZE_MAX
  int32_t cu[6] = {};
  int32_t cv[6] = {};

  uint32_t tag() const {
    return ((line & 0xfff) << 19) | ((x & 0xfff) << 7) | ((epoch & 0xf) << 3) | ((frame_tag & 3) << 1) |
           static_cast<uint32_t>(last_in_line);
  }
};

static int32_t to_code(double value) {
  double code = std::floor(value * 256.0 + 0.5);
  if (code > 8388607.0) code = 8388607.0;
  if (code < -8388608.0) code = -8388608.0;
  return static_cast<int32_t>(code);
}

// -----------------------------------------------------------------------------
// Reference footprint, computed from the sampling rules alone
// -----------------------------------------------------------------------------
struct Footprint {
  int x[2];
  int y[2];
  int outside;  // bit t: t00, t01, t10, t11
  int fx;
  int fy;
};

static Footprint reference_footprint(const Pair& p, int f) {
  Footprint r{};
  const int x0 = p.cu[f] >> 8;
  const int y0 = p.cv[f] >> 8;
  r.fx = p.cu[f] & 255;
  r.fy = p.cv[f] & 255;
  const int w = static_cast<int>(p.src.width);
  const int h = static_cast<int>(p.src.height);
  auto clampi = [](int v, int hi) { return v < 0 ? 0 : (v > hi ? hi : v); };
  bool out_x[2];
  bool out_y[2];
  for (int k = 0; k < 2; k++) {
    const int xs = x0 + k;
    const int ys = y0 + k;
    out_x[k] = xs < 0 || xs >= w;
    out_y[k] = ys < 0 || ys >= h;
    r.x[k] = clampi(xs, w - 1);
    r.y[k] = clampi(ys, h - 1);
  }
  r.outside = 0;
  if (p.src.border) {
    for (int t = 0; t < 4; t++) {
      if (out_x[t & 1] || out_y[t >> 1]) r.outside |= 1 << t;
    }
  }
  return r;
}

// -----------------------------------------------------------------------------
// Reference window plan: requests per pair, the request that serves each
// footprint and each channel window's origin, from the window rule alone
// -----------------------------------------------------------------------------
struct Plan {
  int requests = 1;
  int serve_in[6];  // request index, or -1 for a footprint that is never served
  bool lookup[6];
  int origin_x[2][3];  // [request][channel], tiles
  int origin_y[2][3];
};

static Plan window_plan(const Pair& p) {
  Plan plan;
  Footprint fp[6];
  for (int f = 0; f < 6; f++) {
    fp[f] = reference_footprint(p, f);
    const bool valid = (p.chan_valid >> f) & 1;
    plan.lookup[f] = valid && fp[f].outside != 15;
  }
  bool split[3];
  bool any_split = false;
  for (int c = 0; c < 3; c++) {
    const Footprint& a = fp[c];
    const Footprint& b = fp[c + 3];
    split[c] = false;
    for (int r = 0; r < 2; r++) {
      plan.origin_x[r][c] = -1;
      plan.origin_y[r][c] = -1;
    }
    if (plan.lookup[c] && plan.lookup[c + 3]) {
      const int mx = std::min(a.x[0], b.x[0]) >> 2;
      const int my = std::min(a.y[0], b.y[0]) >> 2;
      const bool fit = (std::max(a.x[1], b.x[1]) >> 2) <= mx + 1 && (std::max(a.y[1], b.y[1]) >> 2) <= my + 1;
      if (fit) {
        plan.origin_x[0][c] = mx;
        plan.origin_y[0][c] = my;
      } else {
        split[c] = true;
        plan.origin_x[0][c] = a.x[0] >> 2;
        plan.origin_y[0][c] = a.y[0] >> 2;
        plan.origin_x[1][c] = b.x[0] >> 2;
        plan.origin_y[1][c] = b.y[0] >> 2;
      }
    } else if (plan.lookup[c]) {
      plan.origin_x[0][c] = a.x[0] >> 2;
      plan.origin_y[0][c] = a.y[0] >> 2;
    } else if (plan.lookup[c + 3]) {
      plan.origin_x[0][c] = b.x[0] >> 2;
      plan.origin_y[0][c] = b.y[0] >> 2;
    }
    any_split = any_split || split[c];
  }
  plan.requests = any_split ? 2 : 1;
  for (int f = 0; f < 6; f++) {
    const int c = f % 3;
    const bool valid = (p.chan_valid >> f) & 1;
    if (plan.lookup[f]) {
      plan.serve_in[f] = (f >= 3 && split[c]) ? 1 : 0;
    } else if (valid) {
      plan.serve_in[f] = plan.requests - 1;  // entirely outside in border mode
    } else {
      plan.serve_in[f] = -1;
    }
  }
  return plan;
}

// Lines whose fills always answer with an error response, chosen by address
static bool error_line(uint64_t line_addr, double rate) {
  if (rate <= 0.0) return false;
  const uint64_t key = ((line_addr ^ 0x5a5a5a5aULL) << 4) | 17;
  const double u = static_cast<double>(hash_word(key, line_generation(line_addr)) & 0xffffff) / 16777216.0;
  return u < rate;
}

// -----------------------------------------------------------------------------
// Tile placement
// -----------------------------------------------------------------------------
static uint64_t tile_address(const Source& s, int tx, int ty) {
  return s.base + static_cast<uint64_t>(ty) * s.pitch + static_cast<uint64_t>(tx);
}

static int tile_bank(int tx, int ty) { return ((ty & 1) << 1) | (tx & 1); }

// Folded set index of the specification
static int tile_set(int tx, int ty) {
  const int high = ((ty >> 1) ^ (tx >> 5) ^ (((tx >> 9) & 1) << 3)) & 15;
  const int low = ((tx >> 1) ^ (ty >> 5) ^ (((ty >> 9) & 1) << 3)) & 15;
  return (high << 4) | low;
}

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
// Probe of one window of up to four tiles, at most one per bank
struct Probe {
  std::vector<std::pair<int, int>> tiles;
  bool next_buffer = false;
  bool pin = false;
  int frame = -1;  // frame tag, the newest pair's when negative
};

static Probe tile_probe(int tx, int ty, bool next_buffer, bool pin) {
  Probe p;
  p.tiles.push_back({tx, ty});
  p.next_buffer = next_buffer;
  p.pin = pin;
  return p;
}

// Channel windows of one request sent as probes, one per window in channel
// order, leaving out a window equal to an earlier one
static std::vector<Probe> window_probes(const std::vector<std::pair<int, int>> (&windows)[3]) {
  std::vector<Probe> probes;
  std::vector<std::set<std::pair<int, int>>> sent;
  for (int c = 0; c < 3; c++) {
    if (windows[c].empty()) continue;
    const std::set<std::pair<int, int>> window(windows[c].begin(), windows[c].end());
    if (std::find(sent.begin(), sent.end(), window) != sent.end()) continue;
    sent.push_back(window);
    Probe p;
    p.tiles = windows[c];
    probes.push_back(p);
  }
  return probes;
}

struct TraceSeg {
  int line;
  int segment;
  bool last;
  bool restart;
  uint32_t chan_valid;
  int lo_x[3];
  int lo_y[3];
  int hi_x[3];
  int hi_y[3];
};

struct Fill {
  int rid;
  uint64_t line_addr;
  uint64_t issued;
  uint64_t due;
  int next_beat;
  int error_beats;  // bit k: beat k answers with an error
  uint64_t set_allocs;  // allocations in the tile's set, this one included
  uint64_t generation;  // image of the line when the request was taken
};

struct FillDone {
  uint64_t line_addr;
  uint64_t issued;
  uint64_t done;
};

class Bench {
 public:
  Bench(const Config& cfg, VerilatedContext* ctx) : cfg_(cfg), ctx_(ctx), top_(new Vvgm_texel_cache{ctx}) {
    rng_.seed(static_cast<uint32_t>(cfg.num("seed", 1)));
    lat_min_ = static_cast<int>(cfg.num("lat_min", 20));
    lat_max_ = static_cast<int>(cfg.num("lat_max", 80));
    fill_ready_prob_ = cfg.num("fill_ready_prob", 1.0);
    beat_prob_ = cfg.num("beat_prob", 1.0);
    error_lines_ = cfg.num("error_lines", 0.0);
    filter_ready_prob_ = cfg.num("filter_ready_prob", 1.0);
    watchdog_ = static_cast<uint64_t>(cfg.num("watchdog", 20000));
    data_at_request_ = cfg.num("data_at_request", 0) != 0;
  }

  ~Bench() { top_->final(); }

  std::mt19937& rng() { return rng_; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int irange(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  // Reset with the clock running
  void reset() {
    // An edge on rst_n applies the asynchronous reset before any clock
    top_->rst_n = 1;
    top_->clk = 0;
    drive_idle();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 5; i++) {
      top_->clk = 0;
      top_->eval();
      check_quiet_in_reset();
      top_->clk = 1;
      top_->eval();
    }
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    top_->eval();
    scrub_until_ = cycle_ + kSets;
  }

  void check_quiet_in_reset() {
    if (top_->cache_coord_ready || top_->cache_filter_valid || top_->cache_axi_fill_valid ||
        top_->cache_regs_fill_error || top_->cache_coord_trace_ready || top_->cache_regs_poisoned_pixels ||
        top_->cache_stats_probe_issued) {
      fail("ready or valid high in reset");
    }
  }

  // Reset in mid-traffic: everything in flight is dropped on both sides,
  // including fills the memory has not answered, as the read master is
  // reset with the cache
  void reset_in_traffic(int cycles) {
    top_->clk = 0;
    top_->rst_n = 0;
    drive_idle();
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      top_->clk = 0;
      top_->eval();
      check_quiet_in_reset();
      top_->clk = 1;
      top_->eval();
      cycle_++;
    }
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    for (const auto& f : fills_) rids_at_reset_.insert(f.rid);
    fills_discarded_ += fills_.size();
    if (rewrite_at_reset_) g_mem_generation++;
    pending_.clear();
    expected_.clear();
    fills_.clear();
    probes_.clear();
    trace_.clear();
    needed_tiles_.clear();
    hold_.clear();
    flip_valid_ = false;
    taken_pending_ = false;
    have_current_ = false;
    for (bool& known : frame_src_known_) known = false;
    auto_unpin_line_ = -1;
    front_waiting_ = false;
    served_ = 0;
    window_index_ = 0;
    pair_poisoned_ = 0;
    // A pulse due in the first reset cycle is lost with the reset
    poisoned_pixels_expected_ -= static_cast<uint64_t>(__builtin_popcount(poison_due_));
    poison_due_ = 0;
#ifndef CACHE_PREFETCH_ENGINE
    probe_stats_due_ = {};
#endif
    last_progress_ = cycle_;
    scrub_until_ = cycle_ + kSets;
    resets_++;
  }

  uint64_t offer(const Pair& p) {
    pending_.push_back(p);
    pending_.back().id = ++next_pair_id_;
    note_tile_place(p);
    if (line_report_) note_tile_use(p);
    return next_pair_id_;
  }
  // Cycle in which a pair was accepted and in which its last window left
  uint64_t accepted_at(uint64_t id) const {
    auto it = accepted_at_.find(id);
    return it == accepted_at_.end() ? UINT64_MAX : it->second;
  }
  uint64_t left_at(uint64_t id) const {
    auto it = left_at_.find(id);
    return it == left_at_.end() ? UINT64_MAX : it->second;
  }
  // Fill requests in the order the read master took them
  struct FillRequest {
    uint64_t line_addr;
    uint64_t cycle;
  };
  const std::vector<FillRequest>& request_log() const { return request_log_; }
  uint32_t rid_busy() const { return top_->cache_stats_rid_busy; }
  uint32_t slot_busy() const { return top_->cache_stats_slot_busy; }
  void offer_lead_in(const Pair& p) {
    pending_.push_back(p);
    note_tile_place(p);
    lead_in_pending_++;
  }
  void probe(const Probe& p) { probes_.push_back(p); }
  // Probes released once a pair of the given line has been accepted
  void probe_at_line(int line, const Probe& p) { probe_batches_[line].push_back(p); }
  // Probes not yet presented are withdrawn, the one presented stays until taken
  void clear_probes() {
    if (probes_.size() > 1) probes_.erase(probes_.begin() + 1, probes_.end());
  }
  void trace(const TraceSeg& t, const Source& src) {
    trace_.push_back(t);
    for (int c = 0; c < 3; c++) {
      if (!((t.chan_valid >> c) & 1)) continue;
      for (int ty = t.lo_y[c]; ty <= t.hi_y[c]; ty++) {
        for (int tx = t.lo_x[c]; tx <= t.hi_x[c]; tx++) tile_place_[tile_address(src, tx, ty)] = {tx, ty};
      }
    }
  }
  void set_trace_lookahead(int lines) { trace_lookahead_ = lines; }
  void set_line_period(uint64_t cycles) { line_period_ = cycles; }
  void set_measure_line(int line) { measure_line_ = line; }
  void set_line_report(bool on) { line_report_ = on; }
  void set_rewrite_at_reset(bool on) { rewrite_at_reset_ = on; }
  void set_refetch_check(bool on) { refetch_check_ = on; }
  // The renderer writes a new image into the buffer, which no pair or fill
  // may still read
  void rewrite_buffer(const Source& s) {
    const uint64_t end = s.base + static_cast<uint64_t>(s.pitch) * ((s.height + 3) / 4);
    for (const auto& f : fills_) {
      if (f.line_addr >= s.base && f.line_addr < end) fail("test error: buffer written with a fill outstanding");
    }
    for (const Pair& p : pending_) {
      if (p.src.base == s.base) fail("test error: buffer written with a pair of it waiting");
    }
    for (const Pair& p : expected_) {
      if (p.src.base == s.base) fail("test error: buffer written with a pair of it in the cache");
    }
    g_rewrites.push_back(Rewrite{s.base, end, g_rewrites.size() + 1});
  }
  size_t trace_pending() const { return trace_.size(); }
  void unpin() { unpin_ = true; }
  // The engine releases the pins once the last pair of this line has passed
  // the data stage, the flip band's first line
  void unpin_after_line(int line) { auto_unpin_line_ = line; }
  void arm_flip(const Source& s, int band) {
    note_naming(s);
    flip_valid_ = true;
    flip_src_ = s;
    flip_band_ = band;
  }
  // The flip band's job issues in the next cycle, with the flip signals still
  // up, and they fall after it. A flip armed before the next cycle is armed in
  // the issue cycle and shows from the cycle after it.
  void disarm_flip() {
    if (!flip_valid_) return;
    taken_pending_ = true;
    taken_src_ = flip_src_;
    taken_band_ = flip_band_;
    flip_valid_ = false;
  }
  // The flip signals fall without a job issue, so no buffer is withdrawn. The
  // timing unit never does this, and only cases that read the old buffer
  // after the flip band's first pair use it.
  void drop_flip() { flip_valid_ = false; }
  // A raster start in the next cycle, whose first band reads buffer s. It is
  // also the rollover to the first frame, as in the timing unit.
  void raster_start(const Source& s, int tag = 0) {
    start_pending_ = true;
    rollover(s, tag);
  }
  // A rollover in the next cycle to the frame with the given tag, whose band 0
  // reads buffer s
  void rollover(const Source& s, int tag) {
    // A rollover to the buffer in use keeps its number
    if (start_pending_ || !have_current_ || s.base != current_src_.base || s.pitch != current_src_.pitch) {
      note_naming(s);
    }
    rollover_pending_ = true;
    rollover_tag_ = tag & 3;
    start_src_ = s;
  }
  // The next fill of this line returns after the given latency
  void hold_fill(uint64_t line_addr, int latency) { hold_[line_addr] = latency; }
  // The line buffer frees line L at t0 + L period, and its deadline is one
  // period later
  void set_line_buffer(uint64_t t0, uint64_t period) {
    lb_t0_ = t0;
    lb_period_ = period;
  }
  // A line that misses its deadline loses its pairs not yet accepted, as the
  // coordinate generator drops the rest of the line
  void set_drop_late(bool on) { drop_late_ = on; }
  size_t probes_pending() const { return probes_.size(); }
  uint64_t fills_of(uint64_t line_addr) const {
    auto it = fill_count_.find(line_addr);
    return it == fill_count_.end() ? 0 : it->second;
  }
  const std::vector<FillDone>& done_log() const { return done_log_; }
  bool fill_outstanding(uint64_t line_addr) const {
    for (const auto& f : fills_) {
      if (f.line_addr == line_addr) return true;
    }
    return false;
  }

  // Request queue occupancy, read for coverage of the occupancy sweep and to
  // see the cycles of pushes
  int queue_occupancy() const { return top_->rootp->vgm_texel_cache__DOT__u_queue__DOT__count_q; }
  size_t pending() const { return pending_.size(); }
  size_t outstanding_pairs() const { return expected_.size(); }
  bool idle() const { return pending_.empty() && expected_.empty(); }
  bool probes_idle() const { return probes_.empty() && probe_batches_.empty(); }
  bool input_blocked() const { return input_blocked_; }

  // filter_mode: 0 random, 1 always ready, 2 never ready, 3 even cycles
  void set_filter_mode(int mode) { filter_mode_ = mode; }
  void set_input_enable(bool enable) { input_enable_ = enable; }

  // One clock cycle
  void step() {
    // Drive inputs for this cycle
    top_->clk = 0;
    if (drop_late_) drop_late_pairs();
    const bool in_valid = input_enable_ && !pending_.empty() && pending_.front().offer_cycle <= cycle_;
    const bool in_counted = in_valid && !pending_.front().lead_in;
    top_->coord_cache_valid = in_valid;
    if (in_valid) pack_pair(pending_.front());
    bool filter_ready;
    if (filter_mode_ == 1) {
      filter_ready = true;
    } else if (filter_mode_ == 2) {
      filter_ready = false;
    } else if (filter_mode_ == 3) {
      filter_ready = (cycle_ & 1) == 0;
    } else {
      filter_ready = uniform() < filter_ready_prob_;
    }
    bool lb_allow = true;
    if (lb_period_ > 0 && !expected_.empty() && !expected_.front().lead_in) {
      lb_allow = cycle_ >= lb_t0_ + static_cast<uint64_t>(expected_.front().line) * lb_period_;
    }
    filter_ready = filter_ready && lb_allow;
    top_->filter_cache_ready = filter_ready;
    top_->axi_cache_fill_ready = uniform() < fill_ready_prob_;
    drive_beat();
    drive_probe();
    drive_flip();
    drive_start();
    top_->eval();

    // Count of poisoned pixels of the pair whose last window left in the cycle before
    const uint32_t poisoned = top_->cache_regs_poisoned_pixels;
    const uint32_t due = static_cast<uint32_t>(__builtin_popcount(poison_due_));
    if (poisoned != due) {
      mismatch("poisoned pixels " + std::to_string(poisoned) + " expected " + std::to_string(due));
    }
    poisoned_pixels_ += poisoned;
    poison_due_ = 0;

    // Sample handshakes before the edge
    const bool in_fire = in_valid && top_->cache_coord_ready;
    const bool out_fire = top_->cache_filter_valid && filter_ready;
    const bool req_fire = top_->cache_axi_fill_valid && top_->axi_cache_fill_ready;
    const bool blocked = top_->cache_filter_valid && !filter_ready;
    input_blocked_ = in_valid && !in_fire;
    if (in_counted && !blocked) offered_cycles_++;
    if (in_counted && !blocked && static_cast<int>(pending_.front().line) >= measure_line_) offered_late_++;
    if (in_fire && in_counted && static_cast<int>(pending_.front().line) >= measure_line_) accepted_late_++;
    if (top_->cache_stats_pair_offered != static_cast<uint8_t>(in_valid && !blocked)) fail("pair-offered statistic");
    if (top_->cache_stats_pair_accepted != static_cast<uint8_t>(in_valid && top_->cache_coord_ready)) {
      fail("pair-accepted statistic");
    }
    if (top_->cache_stats_fill_issued) stat_fills_++;
    if (top_->cache_stats_data_cycle) data_cycles_++;
    if (top_->cache_stats_probe_fill) {
      probe_fills_ += top_->cache_stats_probe_fill;
      if (top_->cache_filter_valid && !lb_allow) probe_fills_in_hold_ += top_->cache_stats_probe_fill;
    }
    if (top_->cache_filter_valid && !lb_allow) lb_hold_cycles_++;
    if (beat_sent_ && top_->cache_filter_valid && !lb_allow) beats_in_hold_++;
    if (beat_sent_ && blocked) beats_while_held_++;
    check_resources();

    // No lookup can happen before the scrub of every set has run
    if (cycle_ < scrub_until_ && top_->cache_axi_fill_valid) fail("fill requested before the scrub after reset could end");

    if (in_valid) {
      if (!front_waiting_) {
        front_waiting_ = true;
        front_since_ = cycle_;
      }
      if (in_fire) {
        const uint64_t wait = cycle_ - front_since_;
        if (filter_mode_ == 1 && lb_period_ == 0 && wait > max_accept_wait_) max_accept_wait_ = wait;
        front_waiting_ = false;
      }
    }
#ifdef CACHE_PREFETCH_ENGINE
    if (top_->cache_stats_probe_issued) probes_accepted_++;
    if (top_->coord_cache_trace_valid && top_->cache_coord_trace_ready) {
      trace_line_ = trace_.front().line;
      trace_.pop_front();
    }
    if (in_fire && in_counted) accepted_line_ = std::max(accepted_line_, static_cast<int>(pending_.front().line));
    if (in_fire && !in_counted) lead_in_pending_--;
#else
    const bool probe_fire = top_->rootp->vgm_texel_cache__DOT__u_prefetch__DOT__tb_probe_valid &&
                            top_->rootp->vgm_texel_cache__DOT__u_prefetch__DOT__tb_probe_ready;
    const bool probe_offered = top_->rootp->vgm_texel_cache__DOT__u_prefetch__DOT__prefetch_tag_probe_valid;
    const bool probe_pin = probe_offered && probes_.front().pin;
    check_probe_stats();
    probe_stats_due_.issued = probe_fire;
    probe_stats_due_.flip_probe = probe_fire && probe_pin;
    probe_stats_due_.flip_wait = probe_offered && !probe_fire && probe_pin;
    if (probe_fire) {
      const Probe& p = probes_.front();
      const int frame = probe_frame(p);
      const Source& s = p.next_buffer ? flip_src_ : (frame_src_known_[frame] ? frame_src_[frame] : current_src_);
      for (const auto& t : p.tiles) tile_place_[tile_address(s, t.first, t.second)] = {t.first, t.second};
      probes_.pop_front();
      probes_accepted_++;
    }
#endif
    if (line_report_) sample_line_stats(in_valid && !blocked && !in_fire, filter_ready);
    if (beat_sent_ && top_->cache_filter_valid) beats_while_output_++;
    if (out_fire) check_window();
    if (req_fire) take_request();
    if (top_->cache_regs_fill_error) error_pulses_++;
    if (in_fire) {
      const Pair& p = pending_.front();
      while (!probe_batches_.empty() && probe_batches_.begin()->first <= static_cast<int>(p.line)) {
        for (const Probe& b : probe_batches_.begin()->second) probes_.push_back(b);
        probe_batches_.erase(probe_batches_.begin());
      }
      for_each_tile(p, [&](uint64_t addr) { needed_tiles_[addr]++; });
      current_src_ = p.src;
      have_current_ = true;
      current_frame_ = static_cast<int>(p.frame_tag & 3);
      frame_src_[current_frame_] = p.src;
      frame_src_known_[current_frame_] = true;
      accepted_at_[p.id] = cycle_;
      expected_.push_back(p);
      pending_.pop_front();
      if (in_counted) accepted_++;
    }
    if (in_fire || out_fire) last_progress_ = cycle_;

    top_->clk = 1;
    top_->eval();
    cycle_++;
    ctx_->timeInc(1);

    if (!idle() && cycle_ - last_progress_ > watchdog_) fail("watchdog: no progress");
  }

  // Probe fills have no pair waiting for them, so their return is awaited
  // too, and then every read ID and fill slot must be free
  void run_until_idle() {
    while (!idle() || !probes_idle() || !trace_.empty()) step();
    uint64_t limit = cycle_ + 2000;
    for (const auto& f : fills_) limit = std::max(limit, f.due + 2000);
    while (!fills_.empty() && cycle_ < limit) step();
    for (int i = 0; i < 200; i++) step();
    if (!fills_.empty()) fail("fills left outstanding with no pair waiting");
    if (top_->cache_stats_rid_busy != 0 || top_->cache_stats_slot_busy != 0) {
      fail("idle with " + std::to_string(top_->cache_stats_rid_busy) + " read IDs and " +
           std::to_string(top_->cache_stats_slot_busy) + " fill slots held");
    }
  }

  void fail(const std::string& why) {
    std::printf("FAIL: %s at cycle %llu\n", why.c_str(), static_cast<unsigned long long>(cycle_));
    top_->final();
    std::exit(1);
  }

  void finish_checks() {
    if (error_pulses_ != expected_errors_) {
      fail("fill error pulses " + std::to_string(error_pulses_) + " expected " + std::to_string(expected_errors_));
    }
    if (poisoned_pixels_ != poisoned_pixels_expected_) fail("poisoned pixel count");
    if (stat_fills_ != fills_requested_) fail("fill statistic does not match the fills seen");
    // Every window was served in a data-stage cycle, and every other data-stage
    // cycle read a fill line. Up to three entries may be served and not yet out.
    if (data_cycles_ < windows_ || data_cycles_ > windows_ + 3 + fills_requested_) {
      fail("data-stage cycles " + std::to_string(data_cycles_) + " outside the windows and fills seen");
    }
    if (mismatches_ != 0) fail(std::to_string(mismatches_) + " mismatches");
  }

  // Statistics
  uint64_t cycle_ = 0;
  uint64_t accepted_ = 0;
  uint64_t offered_cycles_ = 0;
  uint64_t windows_ = 0;
  uint64_t data_cycles_ = 0;
  uint64_t fills_requested_ = 0;
  uint64_t demand_fills_ = 0;
  uint64_t probe_kind_fills_ = 0;
  uint64_t beats_sent_ = 0;
  uint64_t beats_while_output_ = 0;
  uint64_t beats_while_held_ = 0;
  uint64_t beats_in_hold_ = 0;
  uint64_t lb_hold_cycles_ = 0;
  uint64_t probe_fills_in_hold_ = 0;
  uint64_t missed_lines_ = 0;
  uint64_t error_pulses_ = 0;
  uint64_t expected_errors_ = 0;
  uint64_t texels_checked_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t resets_ = 0;
  uint64_t offered_late_ = 0;
  uint64_t accepted_late_ = 0;
  uint64_t poisoned_pixels_ = 0;
  uint64_t poisoned_pixels_expected_ = 0;
  uint64_t poisoned_footprints_ = 0;
  uint64_t stat_fills_ = 0;
  uint64_t probe_fills_ = 0;
  uint64_t probes_accepted_ = 0;
  uint64_t split_pairs_ = 0;
  uint64_t expected_windows_ = 0;
  uint32_t peak_rid_busy_ = 0;
  uint32_t peak_slot_busy_ = 0;
  uint64_t slot_wait_cycles_ = 0;
  uint32_t slot_wait_min_busy_ = UINT32_MAX;  // fewest slots held in a cycle of slot wait
  uint32_t previous_slots_ = 0;
  uint64_t refetch_in_flight_ = 0;
  uint64_t fills_discarded_ = 0;
  uint64_t rid_reuse_after_reset_ = 0;
  uint64_t max_accept_wait_ = 0;
  uint64_t outside_footprints_ = 0;
  uint64_t pairs_without_lookup_ = 0;
  uint64_t dropped_pairs_ = 0;
  uint64_t windows_skipped_ = 0;
  uint64_t hits_on_dropped_allocs_ = 0;
  std::set<uint32_t> dropped_lines_;
  std::set<uint64_t> mismatched_pairs_;  // pairs with a wrong texel
  size_t peak_fills_ = 0;
  std::set<uint64_t> refetched_lines_;

  // ---------------------------------------------------------------------------
  // Per-line statistics, grouped by the line of the last pair that left the
  // data stage
  // ---------------------------------------------------------------------------
  struct LineStats {
    uint64_t cycles = 0;
    uint64_t refused = 0;
    uint64_t busy = 0;
    uint64_t demand_fills = 0;
    uint64_t demand_cold = 0;
    uint64_t demand_probe_lost = 0;
    uint64_t demand_refetch = 0;
    uint64_t probe_fills = 0;
    uint64_t probe_passed = 0;
    uint64_t probe_unused = 0;
    uint64_t probe_ahead_sum = 0;
    uint64_t probes = 0;
    uint64_t probe_allocs = 0;
    uint64_t trace_blocked = 0;
    uint64_t slot_wait = 0;
    uint64_t rid_sum = 0;
    uint64_t slot_sum = 0;
    uint32_t slot_peak = 0;
    int trace_lead_min = INT_MAX;
    int trace_lead_max = INT_MIN;
    int input_lead_max = INT_MIN;
  };

  struct TileUse {
    int first_line = INT_MAX;
    int last_line = -1;
    int fetches = 0;
    bool probe_unread = false;
  };

  bool line_report_ = false;
  int data_line_ = 0;
  std::vector<LineStats> line_stats_;
  std::unordered_map<uint64_t, TileUse> tile_use_;

  LineStats& line_stats() {
    const size_t index = static_cast<size_t>(std::max(data_line_, 0));
    if (line_stats_.size() <= index) line_stats_.resize(index + 1);
    return line_stats_[index];
  }

  template <typename F>
  static void for_each_tile(const Pair& p, F visit) {
    for (int f = 0; f < 6; f++) {
      if (!((p.chan_valid >> f) & 1)) continue;
      const Footprint r = reference_footprint(p, f);
      if (r.outside == 15) continue;
      for (int t = 0; t < 4; t++) {
        if ((r.outside >> t) & 1) continue;
        visit(p.src.base + static_cast<uint64_t>(r.y[t >> 1] >> 2) * p.src.pitch +
              static_cast<uint64_t>(r.x[t & 1] >> 2));
      }
    }
  }

  void note_tile_use(const Pair& p) {
    const int line = static_cast<int>(p.line);
    for_each_tile(p, [&](uint64_t addr) {
      TileUse& u = tile_use_[addr];
      u.first_line = std::min(u.first_line, line);
      u.last_line = std::max(u.last_line, line);
    });
  }

  void pair_passed(const Pair& p) {
    data_line_ = static_cast<int>(p.line);
    for_each_tile(p, [&](uint64_t addr) { tile_use_[addr].probe_unread = false; });
  }

  // A fill is a demand fill when a pair inside the cache reads its tile, and
  // a probe fill otherwise. A probe fill is passed when the data stage is
  // already beyond the tile's last use. A demand fill is cold, lost (probed,
  // evicted before any read) or a refetch of a line that was read and evicted.
  void classify_fill(bool probe_kind, uint64_t line_addr) {
    LineStats& s = line_stats();
    TileUse& u = tile_use_[line_addr];
    if (probe_kind) {
      s.probe_fills++;
      if (u.last_line < 0) {
        s.probe_unused++;
      } else if (u.last_line < data_line_) {
        s.probe_passed++;
      } else {
        s.probe_ahead_sum += static_cast<uint64_t>(std::max(u.first_line - data_line_, 0));
      }
      u.probe_unread = true;
    } else {
      s.demand_fills++;
      if (u.fetches == 0) {
        s.demand_cold++;
      } else if (u.probe_unread) {
        s.demand_probe_lost++;
      } else {
        s.demand_refetch++;
      }
      u.probe_unread = false;
    }
    u.fetches++;
  }

  void sample_line_stats(bool refused, bool filter_ready) {
    LineStats& s = line_stats();
    s.cycles++;
    if (refused) s.refused++;
    if (!expected_.empty() && filter_ready) s.busy++;
    if (top_->cache_stats_probe_issued) s.probes++;
    s.probe_allocs += top_->cache_stats_probe_fill;
    if (top_->cache_stats_slot_wait) s.slot_wait++;
    s.rid_sum += top_->cache_stats_rid_busy;
    s.slot_sum += top_->cache_stats_slot_busy;
    s.slot_peak = std::max<uint32_t>(s.slot_peak, top_->cache_stats_slot_busy);
    if (top_->coord_cache_trace_valid && !top_->cache_coord_trace_ready) s.trace_blocked++;
    s.trace_lead_min = std::min(s.trace_lead_min, trace_line_ - data_line_);
    s.trace_lead_max = std::max(s.trace_lead_max, trace_line_ - data_line_);
    s.input_lead_max = std::max(s.input_lead_max, accepted_line_ - data_line_);
  }

  void print_line_stats(const std::string& name) const {
    auto u = [](uint64_t v) { return static_cast<unsigned long long>(v); };
    std::printf("%s: per line, by the line the data stage is on\n", name.c_str());
    std::printf(
        "  line  cycles refused    busy | dfill  cold  lost refetch | pfill passed unused ahead | probes allocs | "
        "trace_blk | rid_avg slot_avg slot_max slot_wait | lead_trace lead_in\n");
    LineStats sum;
    for (size_t l = 0; l < line_stats_.size(); l++) {
      const LineStats& s = line_stats_[l];
      if (s.cycles == 0) continue;
      const double cyc = static_cast<double>(s.cycles);
      const double ahead = s.probe_fills > s.probe_passed + s.probe_unused
                               ? static_cast<double>(s.probe_ahead_sum) /
                                     static_cast<double>(s.probe_fills - s.probe_passed - s.probe_unused)
                               : 0.0;
      std::printf(
          "  %4zu %7llu %7llu %7llu | %5llu %5llu %5llu %7llu | %5llu %6llu %6llu %5.2f | %6llu %6llu | %9llu | "
          "%7.1f %8.1f %8u %9llu | %4d..%-4d %7d\n",
          l, u(s.cycles), u(s.refused), u(s.busy), u(s.demand_fills), u(s.demand_cold), u(s.demand_probe_lost),
          u(s.demand_refetch), u(s.probe_fills), u(s.probe_passed), u(s.probe_unused), ahead, u(s.probes),
          u(s.probe_allocs), u(s.trace_blocked), static_cast<double>(s.rid_sum) / cyc,
          static_cast<double>(s.slot_sum) / cyc, s.slot_peak, u(s.slot_wait), s.trace_lead_min, s.trace_lead_max,
          s.input_lead_max);
      sum.cycles += s.cycles;
      sum.refused += s.refused;
      sum.busy += s.busy;
      sum.demand_fills += s.demand_fills;
      sum.demand_cold += s.demand_cold;
      sum.demand_probe_lost += s.demand_probe_lost;
      sum.demand_refetch += s.demand_refetch;
      sum.probe_fills += s.probe_fills;
      sum.probe_passed += s.probe_passed;
      sum.probe_unused += s.probe_unused;
      sum.probes += s.probes;
      sum.probe_allocs += s.probe_allocs;
      sum.slot_wait += s.slot_wait;
      sum.rid_sum += s.rid_sum;
      sum.slot_sum += s.slot_sum;
    }
    std::printf(
        "%s: totals demand_fills %llu (cold %llu lost %llu refetch %llu) probe_fills %llu (passed %llu unused %llu) "
        "probes %llu probe_allocs %llu rid_avg %.1f slot_avg %.1f slot_wait %llu\n",
        name.c_str(), u(sum.demand_fills), u(sum.demand_cold), u(sum.demand_probe_lost), u(sum.demand_refetch),
        u(sum.probe_fills), u(sum.probe_passed), u(sum.probe_unused), u(sum.probes), u(sum.probe_allocs),
        static_cast<double>(sum.rid_sum) / static_cast<double>(sum.cycles),
        static_cast<double>(sum.slot_sum) / static_cast<double>(sum.cycles), u(sum.slot_wait));
  }

 private:
  void drop_late_pairs() {
    if (lb_period_ == 0 || pending_.empty() || pending_.front().lead_in) return;
    const uint32_t line = pending_.front().line;
    if (cycle_ < lb_t0_ + static_cast<uint64_t>(line + 1) * lb_period_) return;
    if (dropped_lines_.count(line) != 0) return;
    // A pair already offered stays until it is taken
    auto first = pending_.begin() + (front_waiting_ ? 1 : 0);
    auto last = first;
    while (last != pending_.end() && last->line == line) last++;
    dropped_pairs_ += static_cast<uint64_t>(last - first);
    pending_.erase(first, last);
    dropped_lines_.insert(line);
  }

  // A demand fill belongs to the oldest pair in the cache that reads its tile
  int allocating_line(uint64_t line_addr) const {
    for (const Pair& p : expected_) {
      bool reads = false;
      for_each_tile(p, [&](uint64_t addr) { reads = reads || addr == line_addr; });
      if (reads) return static_cast<int>(p.line);
    }
    return -1;
  }

  void drive_idle() {
    top_->coord_cache_valid = 0;
    top_->filter_cache_ready = 0;
    top_->axi_cache_fill_ready = 0;
    top_->axi_cache_beat_valid = 0;
    top_->coord_cache_trace_valid = 0;
    top_->timing_flip_valid = 0;
    top_->timing_flip_taken = 0;
    top_->timing_frame_start = 0;
    top_->timing_rollover = 0;
    top_->timing_frame_tag = 0;
#ifndef CACHE_PREFETCH_ENGINE
    top_->rootp->vgm_texel_cache__DOT__u_prefetch__DOT__tb_probe_valid = 0;
    top_->rootp->vgm_texel_cache__DOT__u_prefetch__DOT__tb_unpin = 0;
#endif
  }

#ifndef CACHE_PREFETCH_ENGINE
  // Probe statistics, registered, against the probe handshake of the cycle
  // before
  struct ProbeStats {
    bool issued = false;
    bool flip_probe = false;
    bool flip_wait = false;
  };

  void check_probe_stats() {
    const uint32_t flip = top_->cache_stats_flip;
    const bool flip_probe = (flip >> layout::kFlipStatProbe) & 1;
    const bool flip_wait = (flip >> layout::kFlipStatProbeWait) & 1;
    if (top_->cache_stats_probe_issued != static_cast<uint8_t>(probe_stats_due_.issued)) {
      fail("probe-issued statistic");
    }
    if (flip_probe != probe_stats_due_.flip_probe) fail("flip-probe statistic");
    if (flip_wait != probe_stats_due_.flip_wait) fail("flip-probe-wait statistic");
  }
#endif

  // Read IDs and fill slots: each within its count, a slot held for every
  // read ID, a read ID held for every fill the memory has not finished
  // (allowing the statistic one cycle of delay), and a reserve that probes
  // leave to demand
  void check_resources() {
    const uint32_t rids = top_->cache_stats_rid_busy;
    const uint32_t slots = top_->cache_stats_slot_busy;
    if (rids > static_cast<uint32_t>(kReadIds)) fail("more than " + std::to_string(kReadIds) + " read IDs busy");
    if (slots > static_cast<uint32_t>(kFillSlots)) fail("more than " + std::to_string(kFillSlots) + " fill slots held");
    if (slots < rids) fail("fewer fill slots held than read IDs busy");
    size_t older = 0;
    for (const auto& f : fills_) {
      if (f.issued + 1 < cycle_) older++;
    }
    if (rids < older) fail("read IDs busy below the fills outstanding in memory");
    if (expected_.empty() && rids == static_cast<uint32_t>(kReadIds)) {
      fail("probes took every read ID with no pair in the cache");
    }
    if (top_->cache_stats_slot_wait) {
      slot_wait_cycles_++;
      // The statistics may lag each other by a cycle
      slot_wait_min_busy_ = std::min(slot_wait_min_busy_, std::max(slots, previous_slots_));
    }
    previous_slots_ = slots;
    peak_rid_busy_ = std::max(peak_rid_busy_, rids);
    peak_slot_busy_ = std::max(peak_slot_busy_, slots);
  }

#ifdef CACHE_PREFETCH_ENGINE
  // Trace segments are released lookahead lines ahead of the newest
  // accepted pair's line, so the trace follows the pixel path
  void drive_probe() {
    top_->coord_cache_trace_valid = 0;
    if (lead_in_pending_ > 0 || trace_.empty() || trace_.front().line > accepted_line_ + trace_lookahead_) return;
    const TraceSeg& t = trace_.front();
    auto& w = top_->coord_cache_trace;
    for (int c = 0; c < 3; c++) {
      put_bits(w, 40 * c + 0, 10, static_cast<uint64_t>(t.hi_y[c]));
      put_bits(w, 40 * c + 10, 10, static_cast<uint64_t>(t.hi_x[c]));
      put_bits(w, 40 * c + 20, 10, static_cast<uint64_t>(t.lo_y[c]));
      put_bits(w, 40 * c + 30, 10, static_cast<uint64_t>(t.lo_x[c]));
    }
    put_bits(w, 120, 3, t.chan_valid);
    put_bits(w, 123, 1, t.last);
    put_bits(w, 124, 9, static_cast<uint64_t>(t.segment));
    put_bits(w, 133, 12, static_cast<uint64_t>(t.line));
    put_bits(w, 145, 1, t.restart);
    put_bits(w, 146, 1, 0);
    put_bits(w, 147, 2, static_cast<uint64_t>(t.line / 64) & 3);
    top_->coord_cache_trace_valid = 1;
  }
#else
  void drive_probe() {
    auto* root = top_->rootp;
    root->vgm_texel_cache__DOT__u_prefetch__DOT__tb_unpin = unpin_;
    unpin_ = false;
    root->vgm_texel_cache__DOT__u_prefetch__DOT__tb_probe_valid = !probes_.empty();
    auto& w = root->vgm_texel_cache__DOT__u_prefetch__DOT__tb_probe;
    put_bits(w, 0, 2, 0);
    put_bits(w, layout::kProbeTiles, layout::kProbeTilesW, 0);
    if (probes_.empty()) return;
    const Probe& p = probes_.front();
    root->vgm_texel_cache__DOT__u_prefetch__DOT__tb_probe_frame = static_cast<uint8_t>(probe_frame(p));
    put_bits(w, layout::kProbePin, 1, p.pin);
    put_bits(w, layout::kProbeNext, 1, p.next_buffer);
    const int base = layout::kProbeTiles;
    uint32_t need = 0;
    for (const auto& t : p.tiles) {
      const int bank = ((t.second & 1) << 1) | (t.first & 1);
      if ((need >> bank) & 1) fail("test error: probe names two tiles of one bank");
      need |= 1u << bank;
      put_bits(w, base + layout::kProbeTileW * bank, 10, static_cast<uint64_t>(t.second & 1023));
      put_bits(w, base + layout::kProbeTileW * bank + 10, 10, static_cast<uint64_t>(t.first & 1023));
    }
    put_bits(w, base + layout::kProbeNeed, 4, need);
  }
#endif

  template <typename Word>
  static void put_source(Word& w, const Source& src) {
    put_bits(w, 0, 30, src.border_color);
    put_bits(w, 30, 1, src.border);
    put_bits(w, 31, 12, src.height);
    put_bits(w, 43, 12, src.width);
    put_bits(w, 55, 16, src.pitch);
    put_bits(w, 71, 34, src.base);
  }

  // The band and frame tag of the issue are those of the flip band's job, the
  // frame of the last rollover
  void drive_flip() {
    top_->timing_flip_valid = flip_valid_ || taken_pending_;
    top_->timing_flip_band = static_cast<uint8_t>(taken_pending_ ? taken_band_ : flip_band_);
    put_source(top_->timing_flip_src, taken_pending_ ? taken_src_ : flip_src_);
    top_->timing_flip_taken = taken_pending_;
    top_->timing_flip_taken_tag = static_cast<uint8_t>(job_tag_);
    top_->timing_flip_taken_band = static_cast<uint8_t>(taken_band_);
    taken_pending_ = false;
  }

  int probe_frame(const Probe& p) const { return p.frame < 0 ? current_frame_ : (p.frame & 3); }

  // A flip still pending at a raster start is dropped by it, as in the timing
  // unit
  void drive_start() {
    top_->timing_frame_start = start_pending_;
    top_->timing_rollover = rollover_pending_;
    top_->timing_frame_tag = static_cast<uint8_t>(rollover_tag_);
    put_source(top_->timing_frame_src, start_src_);
    if (start_pending_) {
      current_src_ = start_src_;
      have_current_ = true;
      current_frame_ = rollover_tag_;
      flip_valid_ = false;
    }
    if (rollover_pending_) {
      frame_src_[rollover_tag_] = start_src_;
      frame_src_known_[rollover_tag_] = true;
      job_tag_ = rollover_tag_;
    }
    start_pending_ = false;
    rollover_pending_ = false;
  }

  void pack_pair(const Pair& p) {
    auto& w = top_->coord_cache_pair;
    for (int f = 0; f < 6; f++) {
      put_bits(w, layout::kCoordW * f, 24, static_cast<uint32_t>(p.cv[f]) & 0xffffff);
      put_bits(w, layout::kCoordW * f + 24, 24, static_cast<uint32_t>(p.cu[f]) & 0xffffff);
    }
    put_bits(w, layout::kPairChanValid, 6, p.chan_valid);
    put_bits(w, layout::kPairBorderColor, 30, p.src.border_color);
    put_bits(w, layout::kPairBorderMode, 1, p.src.border);
    put_bits(w, layout::kPairHeight, 12, p.src.height);
    put_bits(w, layout::kPairWidth, 12, p.src.width);
    put_bits(w, layout::kPairPitch, 16, p.src.pitch);
    put_bits(w, layout::kPairBase, 34, p.src.base);
    put_bits(w, layout::kPairTag, layout::kTagW, p.tag());
  }

  // Buffers armed or taken by a rollover, with the cycle
  void note_naming(const Source& s) {
    namings_.push_back(Naming{s.base, s.base + static_cast<uint64_t>(s.pitch) * ((s.height + 3) / 4), cycle_});
  }
  bool named_since(uint64_t line_addr, uint64_t cycle) const {
    for (const Naming& n : namings_) {
      if (n.cycle >= cycle && line_addr >= n.base && line_addr < n.end) return true;
    }
    return false;
  }

  // Memory side: requests queue up with a random latency, and each cycle one
  // beat of a random due fill is returned, so fills reorder and interleave.
  // A tile may be fetched again while an earlier fill of it is outstanding,
  // after its way was reallocated, so only the read ID must be free.
  void take_request() {
    const uint64_t req = top_->cache_axi_fill;
    const int rid = static_cast<int>(req & 127);
    const uint64_t line_addr = (req >> 7) & ((uint64_t(1) << 34) - 1);
    // A second fill of a tile in flight needs an allocation in its set since
    // the first, which reallocated the first one's way, unless its buffer has
    // been armed or taken by a rollover since, which can give it a new number
    auto place = tile_place_.find(line_addr);
    const int set_key = place == tile_place_.end()
                            ? -1
                            : tile_bank(place->second.first, place->second.second) * kSets +
                                  tile_set(place->second.first, place->second.second);
    const uint64_t set_allocs = set_key < 0 ? 0 : set_allocs_[set_key];
    for (const auto& f : fills_) {
      if (f.rid == rid) fail("fill request on a read ID with a fill outstanding");
      if (f.line_addr == line_addr) {
        refetch_in_flight_++;
        refetched_lines_.insert(line_addr);
        if (refetch_check_ && set_key >= 0 && set_allocs == f.set_allocs && !named_since(line_addr, f.issued)) {
          fail("tile fetched twice with no allocation in its set in between");
        }
      }
    }
    if (set_key >= 0) set_allocs_[set_key]++;
    if (rids_at_reset_.erase(rid) != 0) rid_reuse_after_reset_++;
    int error_beats = 0;
    if (error_line(line_addr, error_lines_)) error_beats = irange(1, 3);
    int latency = irange(lat_min_, lat_max_);
    auto held = hold_.find(line_addr);
    if (held != hold_.end()) {
      latency = held->second;
      hold_.erase(held);
    }
    fills_.push_back(Fill{rid, line_addr, cycle_, cycle_ + static_cast<uint64_t>(latency), 0, error_beats,
                          set_key < 0 ? 0 : set_allocs_[set_key], line_generation(line_addr)});
    if (drop_late_) alloc_line_[line_addr] = allocating_line(line_addr);
    auto need = needed_tiles_.find(line_addr);
    const bool probe_kind = need == needed_tiles_.end() || need->second == 0;
    if (probe_kind) {
      probe_kind_fills_++;
    } else {
      demand_fills_++;
    }
    if (line_report_) classify_fill(probe_kind, line_addr);
    fills_requested_++;
    fill_count_[line_addr]++;
    request_log_.push_back(FillRequest{line_addr, cycle_});
    if (fills_.size() > peak_fills_) peak_fills_ = fills_.size();
  }

  void drive_beat() {
    beat_sent_ = false;
    top_->axi_cache_beat_valid = 0;
    std::vector<size_t> due;
    for (size_t i = 0; i < fills_.size(); i++) {
      if (fills_[i].due <= cycle_) due.push_back(i);
    }
    if (due.empty() || uniform() >= beat_prob_) return;
    const size_t pick = due[static_cast<size_t>(irange(0, static_cast<int>(due.size()) - 1))];
    Fill& f = fills_[pick];
    const bool error = (f.error_beats >> f.next_beat) & 1;
    auto& w = top_->axi_cache_beat;
    // With data_at_request the memory returns the line as it was when the
    // request was taken, so a write behind an outstanding fill is not seen
    for (int k = 0; k < 8; k++) {
      const int word = 8 * f.next_beat + k;
      put_bits(w, 32 * k, 32,
               data_at_request_ ? mem_word_of(f.line_addr, word, f.generation) : mem_word(f.line_addr, word));
    }
    put_bits(w, layout::kBeatError, 1, error);
    put_bits(w, layout::kBeatHalf, 1, static_cast<uint64_t>(f.next_beat));
    put_bits(w, layout::kBeatRid, 7, static_cast<uint64_t>(f.rid));
    top_->axi_cache_beat_valid = 1;
    beat_sent_ = true;
    beats_sent_++;
    f.next_beat++;
    if (f.next_beat == 2) {
      if (f.error_beats != 0) expected_errors_++;
      done_log_.push_back(FillDone{f.line_addr, f.issued, cycle_});
      fills_.erase(fills_.begin() + static_cast<long>(pick));
    }
  }

  // Tile coordinates of every line address a pair or probe may fetch
  void note_tile_place(const Pair& p) {
    for (int f = 0; f < 6; f++) {
      if (!((p.chan_valid >> f) & 1)) continue;
      const Footprint r = reference_footprint(p, f);
      for (int t = 0; t < 4; t++) {
        if ((r.outside >> t) & 1) continue;
        const int tx = r.x[t & 1] >> 2;
        const int ty = r.y[t >> 1] >> 2;
        tile_place_[tile_address(p.src, tx, ty)] = {tx, ty};
      }
    }
  }

  void retire_tiles(const Pair& p) {
    for_each_tile(p, [&](uint64_t addr) {
      auto it = needed_tiles_.find(addr);
      if (it != needed_tiles_.end() && --it->second == 0) needed_tiles_.erase(it);
    });
  }

  uint32_t window_texel(int channel, int ox, int oy) const {
    const int tile = (oy / 4) * 2 + (ox / 4);
    const int word = 4 * (oy % 4) + (ox % 4);
    return static_cast<uint32_t>(
        get_bits(top_->cache_filter_window, layout::kChanWindowW * channel + (tile * 16 + word) * 10, 10));
  }

  void mismatch(const std::string& what) {
    mismatches_++;
    if (mismatches_ <= 10) {
      std::printf("MISMATCH cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    }
  }

  // A footprint is poisoned when one of its texels that is read from memory
  // lies in a line whose fills answer with an error
  bool footprint_poisoned(const Pair& p, const Footprint& r) const {
    if (error_lines_ <= 0.0) return false;
    for (int t = 0; t < 4; t++) {
      if ((r.outside >> t) & 1) continue;
      const uint64_t line = p.src.base + static_cast<uint64_t>(r.y[t >> 1] >> 2) * p.src.pitch +
                            static_cast<uint64_t>(r.x[t & 1] >> 2);
      if (error_line(line, error_lines_)) return true;
    }
    return false;
  }

  void check_window() {
    windows_++;
    if (expected_.empty()) fail("window with no pair outstanding");
    // Entries of a line cut short may be served without a window
    while (window_index_ == 0 && expected_.size() > 1 && dropped_lines_.count(expected_.front().line) != 0 &&
           get_bits(top_->cache_filter_window, layout::kWinTag, layout::kTagW) != expected_.front().tag()) {
      windows_skipped_++;
      retire_tiles(expected_.front());
      expected_.pop_front();
    }
    const Pair& p = expected_.front();
    const Plan plan = window_plan(p);
    const auto& w = top_->cache_filter_window;
    if (get_bits(w, layout::kWinTag, layout::kTagW) != p.tag()) fail("window out of pair order (tag)");
    if (get_bits(w, layout::kWinChanValid, 6) != p.chan_valid) mismatch("chan_valid");
    if (get_bits(w, layout::kWinBorderColor, 30) != p.src.border_color) mismatch("border_color");
    const bool last = get_bits(w, layout::kWinLast, 1);
    if (last != (window_index_ == plan.requests - 1)) {
      mismatch("pair line " + std::to_string(p.line) + " x " + std::to_string(p.x) + " window " +
               std::to_string(window_index_) + " of " + std::to_string(plan.requests) + " has last " +
               std::to_string(last));
    }
    const uint32_t poison = static_cast<uint32_t>(get_bits(w, layout::kWinPoison, 6));
    for (int f = 0; f < 6; f++) {
      const uint64_t sel = get_bits(w, layout::kWinSel + layout::kSelW * f, layout::kSelW);
      const bool serve = (sel >> 32) & 1;
      if (serve != (plan.serve_in[f] == window_index_)) {
        mismatch("footprint f" + std::to_string(f) + " serve bit in window " + std::to_string(window_index_));
      }
      if (!serve) {
        if ((poison >> f) & 1) mismatch("poison on a footprint not served");
        continue;
      }
      const int c = f % 3;
      const int fy = static_cast<int>(sel & 255);
      const int fx = static_cast<int>((sel >> 8) & 255);
      const int outside = static_cast<int>((sel >> 16) & 15);
      const int sy1 = static_cast<int>((sel >> 20) & 7);
      const int sy0 = static_cast<int>((sel >> 23) & 7);
      const int sx1 = static_cast<int>((sel >> 26) & 7);
      const int sx0 = static_cast<int>((sel >> 29) & 7);
      if (!((p.chan_valid >> f) & 1)) {
        mismatch("invalid footprint served");
        continue;
      }
      if ((served_ >> f) & 1) mismatch("footprint served twice");
      served_ |= 1 << f;
      const Footprint r = reference_footprint(p, f);
      if (fx != r.fx || fy != r.fy) mismatch("fraction f" + std::to_string(f));
      if (outside != r.outside) mismatch("outside flags f" + std::to_string(f));
      if (r.outside == 15) {
        outside_footprints_++;
        if ((poison >> f) & 1) mismatch("poison on a footprint entirely outside");
        continue;
      }
      pair_lookups_++;
      // Selections follow from the specified channel window origin
      const int ox = plan.origin_x[window_index_][c];
      const int oy = plan.origin_y[window_index_][c];
      if (sx0 != r.x[0] - 4 * ox || sx1 != r.x[1] - 4 * ox || sy0 != r.y[0] - 4 * oy || sy1 != r.y[1] - 4 * oy) {
        mismatch("selection of f" + std::to_string(f) + " does not follow the window origin");
      }
      const bool want_poison = footprint_poisoned(p, r);
      if (((poison >> f) & 1) != static_cast<uint32_t>(want_poison)) {
        mismatch("poison of f" + std::to_string(f) + " is " + std::to_string((poison >> f) & 1));
      }
      if (want_poison) {
        poisoned_footprints_++;
        pair_poisoned_ |= 1u << (f / 3);
      }
      for (int t = 0; t < 4; t++) {
        if ((r.outside >> t) & 1) continue;
        const int sx = (t & 1) ? sx1 : sx0;
        const int sy = (t & 2) ? sy1 : sy0;
        const uint32_t got = window_texel(c, sx, sy);
        const uint32_t want = (texel_at(p.src, r.x[t & 1], r.y[t >> 1], p.image) >> (10 * c)) & 1023;
        texels_checked_++;
        if (got != want) {
          mismatched_pairs_.insert(p.id);
          char buf[200];
          std::snprintf(buf, sizeof buf, "pair line %u x %u f%d t%d texel (%d,%d) got %03x want %03x", p.line, p.x, f,
                        t, r.x[t & 1], r.y[t >> 1], got, want);
          mismatch(buf);
        }
      }
    }
    window_index_++;
    if (last) {
      if (served_ != p.chan_valid) mismatch("pair finished with footprints unserved");
      if (pair_lookups_ == 0) pairs_without_lookup_++;
      if (plan.requests > 1) split_pairs_++;
      expected_windows_ += static_cast<uint64_t>(plan.requests);
      if (line_report_) pair_passed(p);
      if (lb_period_ > 0 && p.last_in_line && !p.lead_in &&
          cycle_ >= lb_t0_ + static_cast<uint64_t>(p.line + 1) * lb_period_) {
        missed_lines_++;
        if (missed_lines_ <= 10) std::printf("line %u missed its deadline\n", p.line);
      }
      if (auto_unpin_line_ >= 0 && static_cast<int>(p.line) == auto_unpin_line_ && p.last_in_line) {
        unpin_ = true;
        auto_unpin_line_ = -1;
      }
      if (drop_late_) {
        bool reads_dropped = false;
        for_each_tile(p, [&](uint64_t addr) {
          auto it = alloc_line_.find(addr);
          reads_dropped = reads_dropped || (it != alloc_line_.end() && it->second != static_cast<int>(p.line) &&
                                            it->second >= 0 &&
                                            dropped_lines_.count(static_cast<uint32_t>(it->second)) != 0);
        });
        if (reads_dropped) hits_on_dropped_allocs_++;
      }
      retire_tiles(p);
      left_at_[p.id] = cycle_;
      poison_due_ = pair_poisoned_;
      poisoned_pixels_expected_ += static_cast<uint64_t>(__builtin_popcount(pair_poisoned_));
      pair_poisoned_ = 0;
      pair_lookups_ = 0;
      served_ = 0;
      window_index_ = 0;
      expected_.pop_front();
    }
  }

  const Config& cfg_;
  VerilatedContext* ctx_;
  std::unique_ptr<Vvgm_texel_cache> top_;
  std::mt19937 rng_;
  std::deque<Pair> pending_;
  std::deque<Pair> expected_;
  std::vector<Fill> fills_;
  std::vector<FillDone> done_log_;
  std::deque<Probe> probes_;
  std::map<int, std::vector<Probe>> probe_batches_;
  std::deque<TraceSeg> trace_;
  std::unordered_map<uint64_t, int> needed_tiles_;
  std::map<uint64_t, int> hold_;
  std::unordered_map<uint64_t, int> alloc_line_;
  std::unordered_map<uint64_t, std::pair<int, int>> tile_place_;
  std::map<int, uint64_t> set_allocs_;
  bool drop_late_ = false;
  std::set<int> rids_at_reset_;
  int accepted_line_ = 0;
  int lead_in_pending_ = 0;
  int trace_lookahead_ = 3;
  uint64_t line_period_ = 0;
  int measure_line_ = 0;
  int trace_line_ = 0;
  std::map<uint64_t, uint64_t> fill_count_;
  uint64_t next_pair_id_ = 0;
  std::unordered_map<uint64_t, uint64_t> accepted_at_;
  std::unordered_map<uint64_t, uint64_t> left_at_;
  std::vector<FillRequest> request_log_;
  bool unpin_ = false;
  int auto_unpin_line_ = -1;
  struct Naming {
    uint64_t base;
    uint64_t end;
    uint64_t cycle;
  };
  std::vector<Naming> namings_;
  bool flip_valid_ = false;
  int flip_band_ = 0;
  bool taken_pending_ = false;
  int taken_band_ = 0;
  Source taken_src_;
  int job_tag_ = 0;
  bool start_pending_ = false;
  bool rollover_pending_ = false;
  int rollover_tag_ = 0;
  Source start_src_;
  Source flip_src_;
  Source current_src_;
  bool have_current_ = false;
  int current_frame_ = 0;
  Source frame_src_[4];
  bool frame_src_known_[4] = {};
  int window_index_ = 0;
  uint32_t pair_poisoned_ = 0;
  uint32_t poison_due_ = 0;
#ifndef CACHE_PREFETCH_ENGINE
  ProbeStats probe_stats_due_;
#endif
  uint32_t served_ = 0;
  int pair_lookups_ = 0;
  int lat_min_;
  int lat_max_;
  double fill_ready_prob_;
  double beat_prob_;
  double error_lines_;
  double filter_ready_prob_;
  bool data_at_request_ = false;
  int filter_mode_ = 0;
  bool input_enable_ = true;
  bool input_blocked_ = false;
  bool beat_sent_ = false;
  bool rewrite_at_reset_ = false;
  bool refetch_check_ = true;
  bool front_waiting_ = false;
  uint64_t front_since_ = 0;
  uint64_t scrub_until_ = 0;
  uint64_t lb_t0_ = 0;
  uint64_t lb_period_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t watchdog_;
};
// -----------------------------------------------------------------------------
// Pair streams
// -----------------------------------------------------------------------------
struct Walk {
  double angle = 0.0;  // degrees
  double scale = 1.25;  // source texels per output pixel
  double cx = 0.0;
  double cy = 0.0;
  double chroma = 0.3;  // red and blue offset from green, texels
  double chroma_y = 0.5;  // vertical offset per unit of horizontal offset
  int out_width = 128;
  double invalid_prob = 0.02;
};

static Pair walk_pair(Bench& bench, const Walk& walk, const Source& src, int line, int x) {
  Pair p;
  p.line = static_cast<uint32_t>(line);
  p.x = static_cast<uint32_t>(x);
  p.epoch = static_cast<uint32_t>(line / 16);
  p.frame_tag = static_cast<uint32_t>(line / 64) & 3;
  p.last_in_line = (x + 2 >= walk.out_width);
  p.src = src;
  const double a = walk.angle * M_PI / 180.0;
  for (int pixel = 0; pixel < 2; pixel++) {
    const double dx = (x + pixel) - walk.out_width / 2.0;
    const double dy = line;
    const double u = walk.cx + walk.scale * (std::cos(a) * dx - std::sin(a) * dy);
    const double v = walk.cy + walk.scale * (std::sin(a) * dx + std::cos(a) * dy);
    for (int c = 0; c < 3; c++) {
      const int f = 3 * pixel + c;
      p.cu[f] = to_code(u + (c - 1) * walk.chroma);
      p.cv[f] = to_code(v + (c - 1) * walk.chroma * walk.chroma_y);
      if (bench.uniform() >= walk.invalid_prob) p.chan_valid |= 1u << f;
    }
  }
  return p;
}

// Prefetch trace of one walk line: per 8-pixel segment and channel, the tile
// range of the segment's footprints widened by one texel
static void walk_trace(Bench& bench, const Walk& walk, const Source& src, int line, bool restart) {
  const double a = walk.angle * M_PI / 180.0;
  const int segments = walk.out_width / 8;
  for (int seg = 0; seg < segments; seg++) {
    TraceSeg t{};
    t.line = line;
    t.segment = seg;
    t.last = seg == segments - 1;
    t.restart = restart && seg == 0;
    t.chan_valid = 7;
    for (int c = 0; c < 3; c++) {
      double lo_u = 1e9, hi_u = -1e9, lo_v = 1e9, hi_v = -1e9;
      for (int x = 8 * seg; x < 8 * seg + 8; x++) {
        const double dx = x - walk.out_width / 2.0;
        const double u = walk.cx + walk.scale * (std::cos(a) * dx - std::sin(a) * line) + (c - 1) * walk.chroma;
        const double v = walk.cy + walk.scale * (std::sin(a) * dx + std::cos(a) * line) +
                         (c - 1) * walk.chroma * walk.chroma_y;
        lo_u = std::min(lo_u, u);
        hi_u = std::max(hi_u, u);
        lo_v = std::min(lo_v, v);
        hi_v = std::max(hi_v, v);
      }
      auto clampi = [](int v, int hi) { return v < 0 ? 0 : (v > hi ? hi : v); };
      const int w = static_cast<int>(src.width) - 1;
      const int h = static_cast<int>(src.height) - 1;
      t.lo_x[c] = clampi(static_cast<int>(std::floor(lo_u)) - 1, w) >> 2;
      t.hi_x[c] = clampi(static_cast<int>(std::floor(hi_u)) + 2, w) >> 2;
      t.lo_y[c] = clampi(static_cast<int>(std::floor(lo_v)) - 1, h) >> 2;
      t.hi_y[c] = clampi(static_cast<int>(std::floor(hi_v)) + 2, h) >> 2;
    }
    bench.trace(t, src);
  }
}

// Pair number index placed in lines of 64 pairs
static Pair numbered_pair(const Source& src, int index) {
  Pair p;
  p.line = static_cast<uint32_t>(index / 64);
  p.x = static_cast<uint32_t>((index % 64) * 2);
  p.epoch = static_cast<uint32_t>(index & 15);
  p.last_in_line = (index % 64) == 63;
  p.src = src;
  return p;
}

// Scattered pairs: channels and pixels can land far apart, so pairs split
static Pair random_pair(Bench& bench, const Source& src, int index, double margin, double spread) {
  Pair p = numbered_pair(src, index);
  std::uniform_real_distribution<double> ux(-margin, src.width + margin);
  std::uniform_real_distribution<double> uy(-margin, src.height + margin);
  std::uniform_real_distribution<double> off(-spread, spread);
  const double u0 = ux(bench.rng());
  const double v0 = uy(bench.rng());
  for (int f = 0; f < 6; f++) {
    p.cu[f] = to_code(u0 + off(bench.rng()));
    p.cv[f] = to_code(v0 + off(bench.rng()));
    if (bench.uniform() < 0.95) p.chan_valid |= 1u << f;
  }
  return p;
}

// Pairs inside one of a few tiles that share a set and a bank. With more
// tiles than ways, ways are reallocated while queued entries still name them
// and their fills are outstanding.
static Pair set_conflict_pair(Bench& bench, const Source& src, int index, int tiles) {
  Pair p;
  p.line = static_cast<uint32_t>(index / 64);
  p.x = static_cast<uint32_t>((index % 64) * 2);
  p.last_in_line = (index % 64) == 63;
  p.src = src;
  const int k = bench.irange(0, tiles - 1);
  const int tx = 2 ^ (k << 5);
  const int ty = 2 ^ (k << 1);
  for (int f = 0; f < 6; f++) {
    p.cu[f] = (4 * tx + bench.irange(0, 2)) * 256 + bench.irange(0, 255);
    p.cv[f] = (4 * ty + bench.irange(0, 2)) * 256 + bench.irange(0, 255);
    p.chan_valid |= 1u << f;
  }
  return p;
}

// Pair whose channels each read inside one given tile, pixel 1 next to pixel 0
static Pair tile_pair(Bench& bench, const Source& src, const int tx[3], const int ty[3], int index) {
  Pair p = numbered_pair(src, index);
  for (int c = 0; c < 3; c++) {
    const int x = 4 * tx[c] + bench.irange(0, 1);
    const int y = 4 * ty[c] + bench.irange(0, 2);
    for (int pixel = 0; pixel < 2; pixel++) {
      const int f = 3 * pixel + c;
      p.cu[f] = (x + pixel) * 256 + bench.irange(0, 255);
      p.cv[f] = y * 256 + bench.irange(0, 255);
      p.chan_valid |= 1u << f;
    }
  }
  return p;
}

static Pair one_tile_pair(Bench& bench, const Source& src, int tx, int ty, int index) {
  const int txs[3] = {tx, tx, tx};
  const int tys[3] = {ty, ty, ty};
  return tile_pair(bench, src, txs, tys, index);
}

// Tile k (0 to 255) of the tiles that share the set and bank of tile (tx, ty)
// under the folded index of the cache package, each with its
// own line tag. Tile columns reach tx | 480, so the buffer must be 2,048
// texels wide, and from k = 16 on tile rows reach ty | 480.
static void same_set_tile(int tx, int ty, int k, int* out_x, int* out_y) {
  const int d = k & 15;
  const int e = k >> 4;
  *out_x = tx ^ (d << 5) ^ (e << 1);
  *out_y = ty ^ (d << 1) ^ (e << 5);
}

static uint64_t tile_line(const Source& src, int tx, int ty) {
  return src.base + static_cast<uint64_t>(ty) * src.pitch + static_cast<uint64_t>(tx);
}

static Source make_source(const Config& cfg, uint64_t base) {
  Source s;
  s.base = base;
  s.width = static_cast<uint32_t>(cfg.num("width", 1024));
  s.height = static_cast<uint32_t>(cfg.num("height", 1024));
  s.pitch = static_cast<uint32_t>(cfg.num("pitch", (s.width + 3) / 4 + 3));
  s.border = cfg.num("border", 0) != 0;
  s.border_color = static_cast<uint32_t>(cfg.num("border_color", 0x2aaaaaaa)) & 0x3fffffffu;
  return s;
}

static void report(const Bench& b, const std::string& name, double clocks_per_pair) {
  auto u = [](uint64_t v) { return static_cast<unsigned long long>(v); };
  std::printf(
      "%s: pairs %llu windows %llu split_pairs %llu texels %llu fills %llu peak_fills %zu peak_rid_busy %u "
      "peak_slot_busy %u slot_wait_cycles %llu refetch_in_flight %llu error_pulses %llu poisoned_pixels %llu "
      "probes %llu probe_fills %llu beats_during_output %llu data_cycles %llu cycles %llu clocks_per_pair %.3f\n",
      name.c_str(), u(b.accepted_), u(b.windows_), u(b.split_pairs_), u(b.texels_checked_), u(b.fills_requested_),
      b.peak_fills_, b.peak_rid_busy_, b.peak_slot_busy_, u(b.slot_wait_cycles_), u(b.refetch_in_flight_),
      u(b.error_pulses_), u(b.poisoned_pixels_), u(b.probes_accepted_), u(b.probe_fills_), u(b.beats_while_output_),
      u(b.data_cycles_), u(b.cycle_), clocks_per_pair);
}

// -----------------------------------------------------------------------------
// Scenarios
// -----------------------------------------------------------------------------
// Generic stream: walks or scattered pairs, with optional buffer changes
static int run_stream(const Config& cfg, Bench& bench, const std::string& name) {
  const std::string kind = cfg.str("stream", "walk");
  const int pairs = static_cast<int>(cfg.num("pairs", 2000));
  const int base_every = static_cast<int>(cfg.num("base_every", 0));
  const int base_count = static_cast<int>(cfg.num("base_count", 1));
  const double back_to_back = cfg.num("back_to_back_prob", 0.0);
  const double border_prob = cfg.num("border_prob", -1.0);
  Walk walk;
  walk.angle = cfg.num("angle", 0.0);
  walk.scale = cfg.num("scale", 1.25);
  walk.cx = cfg.num("cx", 200.0);
  walk.cy = cfg.num("cy", 100.0);
  walk.chroma = cfg.num("chroma", 0.3);
  walk.out_width = static_cast<int>(cfg.num("out_width", 128));
  const double margin = cfg.num("margin", 8.0);
  const double spread = cfg.num("spread", 1.0);
  const int set_tx = static_cast<int>(cfg.num("set_tx", 6));
  const int set_ty = static_cast<int>(cfg.num("set_ty", 5));
  const int set_tiles = static_cast<int>(cfg.num("set_tiles", 8));
  const double probe_prob = cfg.num("probe_prob", 0.0);
  // Probes of every tile of line l + probe_lookahead, released with line l
  const int probe_lookahead = static_cast<int>(cfg.num("probe_lookahead", 0));
  std::map<int, std::set<std::pair<int, int>>> line_tiles;
  const int trace_lines = static_cast<int>(cfg.num("trace_lookahead", -1));
  // Lines paced at the line time, as the line buffer releases them
  const uint64_t line_period = static_cast<uint64_t>(cfg.num("line_period", 0));
  bench.set_line_period(line_period);
  // Or offered at once, as a warp ahead of its deadline offers them, and held
  // at the output by a line buffer whose halves free at the line time
  const bool line_buffer = cfg.num("line_buffer", 0) != 0;
  // Cycles of vertical blanking before line 0, in which the trace of the
  // first lookahead + 1 lines is already released
  const uint64_t blanking = static_cast<uint64_t>(cfg.num("blanking", 0));
  // Clocks per pair are also measured from this line on, past the cold start
  const int measure_line = static_cast<int>(cfg.num("measure_from_line", 0));
  bench.set_measure_line(measure_line);
  bench.set_line_report(cfg.num("line_report", 0) != 0);

  std::vector<Source> sources;
  for (int i = 0; i < base_count; i++) {
    sources.push_back(make_source(cfg, 0x100000ULL * static_cast<uint64_t>(i + 1) + 0x40ULL * static_cast<uint64_t>(i)));
  }
  if (trace_lines >= 0) {
    bench.set_trace_lookahead(trace_lines);
    const int lines = (pairs + walk.out_width / 2 - 1) / (walk.out_width / 2);
    for (int l = 0; l < lines + trace_lines; l++) {
      walk_trace(bench, walk, sources[0], l, l == 0);
    }
  }

  // A raster start names the buffer of the first band before any pair
  if (cfg.num("raster_start", 0) != 0) bench.raster_start(sources[0]);
  if (line_buffer) {
    if (line_period == 0) bench.fail("test error: line_buffer needs line_period");
    bench.set_line_buffer(bench.cycle_ + blanking, line_period);
  }

  // Lead-in: the last line of the previous frame, read from lower rows of the
  // same buffer, so that the cache knows the buffer when the blanking starts
  const int lead_in_line = static_cast<int>(cfg.num("lead_in_walk_line", -1));
  if (lead_in_line >= 0) {
    for (int x = 0; x < walk.out_width; x += 2) {
      Pair p = walk_pair(bench, walk, sources[0], lead_in_line, x);
      p.line = static_cast<uint32_t>(cfg.num("lead_in_line", 2159));
      p.frame_tag = 3;
      p.lead_in = true;
      bench.offer_lead_in(p);
    }
  }

  size_t current = 0;
  int since_change = 0;
  const int per_line = walk.out_width / 2;
  for (int i = 0; i < pairs; i++) {
    if (base_count > 1) {
      since_change++;
      if ((base_every > 0 && since_change >= base_every) || bench.uniform() < back_to_back) {
        current = (current + 1 + static_cast<size_t>(bench.irange(0, base_count - 2))) % sources.size();
        since_change = 0;
      }
    }
    Source src = sources[current];
    if (border_prob >= 0.0) src.border = bench.uniform() < border_prob;
    Pair p;
    if (kind == "random") {
      p = random_pair(bench, src, i, margin, spread);
    } else if (kind == "set_conflict") {
      p = set_conflict_pair(bench, src, i, set_tiles);
    } else if (kind == "channel_set") {
      // Each channel reads one of a few tiles of one set and bank
      int tx[3];
      int ty[3];
      for (int c = 0; c < 3; c++) same_set_tile(set_tx, set_ty, bench.irange(0, set_tiles - 1), &tx[c], &ty[c]);
      p = tile_pair(bench, src, tx, ty, i);
    } else {
      p = walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line));
    }
    p.offer_cycle = bench.cycle_ + blanking;
    if (!line_buffer) p.offer_cycle += line_period * static_cast<uint64_t>(i / per_line);
    bench.offer(p);
    if (probe_lookahead > 0) {
      for (int f = 0; f < 6; f++) {
        if (!((p.chan_valid >> f) & 1)) continue;
        const Footprint r = reference_footprint(p, f);
        for (int t = 0; t < 4; t++) {
          if (!((r.outside >> t) & 1)) line_tiles[static_cast<int>(p.line)].insert({r.x[t & 1] >> 2, r.y[t >> 1] >> 2});
        }
      }
    }
    // Probes of the current buffer to tiles of the same set, and of the set's
    // neighbours
    if (bench.uniform() < probe_prob) {
      int tx;
      int ty;
      same_set_tile(set_tx, set_ty, bench.irange(0, set_tiles - 1), &tx, &ty);
      tx ^= bench.irange(0, 1);
      bench.probe(tile_probe(tx, ty, false, false));
    }
  }
  // Tiles are gathered three windows at a time, one tile per channel and
  // bank, and each window goes out as a probe
  for (const auto& lt : line_tiles) {
    if (lt.first < probe_lookahead) continue;
    std::vector<std::pair<int, int>> windows[3];
    int used = 0;
    auto send = [&]() {
      for (const Probe& p : window_probes(windows)) bench.probe_at_line(lt.first - probe_lookahead, p);
      for (auto& w : windows) w.clear();
    };
    for (const auto& t : lt.second) {
      const int bank = tile_bank(t.first, t.second);
      bool placed = false;
      for (int c = 0; c < 3 && !placed; c++) {
        if ((used >> (4 * c + bank)) & 1) continue;
        windows[c].push_back(t);
        used |= 1 << (4 * c + bank);
        placed = true;
      }
      if (!placed) {
        send();
        windows[0].push_back(t);
        used = 1 << bank;
      }
    }
    if (used != 0) send();
  }
  bench.run_until_idle();
  bench.finish_checks();
  const double cpp = static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_);
  report(bench, name, cpp);
  if (bench.line_report_) bench.print_line_stats(name);
  if (measure_line > 0) {
    std::printf("%s: clocks per pair from line %d on %.3f over %llu pairs\n", name.c_str(), measure_line,
                static_cast<double>(bench.offered_late_) / static_cast<double>(bench.accepted_late_),
                static_cast<unsigned long long>(bench.accepted_late_));
  }
  if (line_buffer) {
    std::printf("%s: line buffer held the output %llu cycles, with %llu probe fills and %llu beats meanwhile; "
                "%llu lines missed their deadline\n",
                name.c_str(), static_cast<unsigned long long>(bench.lb_hold_cycles_),
                static_cast<unsigned long long>(bench.probe_fills_in_hold_),
                static_cast<unsigned long long>(bench.beats_in_hold_),
                static_cast<unsigned long long>(bench.missed_lines_));
  }
  std::printf("%s: footprints entirely outside %llu, pairs without a lookup %llu\n", name.c_str(),
              static_cast<unsigned long long>(bench.outside_footprints_),
              static_cast<unsigned long long>(bench.pairs_without_lookup_));
  const double limit = cfg.num("max_clocks_per_pair", 0.0);
  if (limit > 0.0 && cpp > limit) bench.fail("clocks per pair above " + std::to_string(limit));
  const double min_peak = cfg.num("min_peak_fills", 0.0);
  if (static_cast<double>(bench.peak_fills_) < min_peak) bench.fail("fills in memory never reached the read IDs");
  if (cfg.num("min_peak_rid_busy", 0) > static_cast<double>(bench.peak_rid_busy_)) {
    bench.fail("read IDs busy never reached " + cfg.str("min_peak_rid_busy", ""));
  }
  if (cfg.num("min_peak_slot_busy", 0) > static_cast<double>(bench.peak_slot_busy_)) {
    bench.fail("fill slots held never reached " + cfg.str("min_peak_slot_busy", ""));
  }
  if (cfg.num("min_slot_wait_cycles", 0) > static_cast<double>(bench.slot_wait_cycles_)) {
    bench.fail("allocation never waited for a fill slot");
  }
  if (cfg.num("min_refetch_in_flight", 0) > static_cast<double>(bench.refetch_in_flight_)) {
    bench.fail("no tile was fetched again while its first fill was outstanding");
  }
  if (line_buffer) {
    if (bench.missed_lines_ > static_cast<uint64_t>(cfg.num("max_missed_lines", 0))) bench.fail("lines missed");
    if (cfg.num("min_probe_fills_in_hold", 0) > static_cast<double>(bench.probe_fills_in_hold_)) {
      bench.fail("too few probe fills while the line buffer held the output");
    }
  }
  if (cfg.num("min_error_pulses", 0) > static_cast<double>(bench.error_pulses_)) bench.fail("too few error pulses");
  if (cfg.num("min_probe_fills", 0) > static_cast<double>(bench.probe_fills_)) bench.fail("too few probe fills");
  if (cfg.num("min_poisoned_pixels", 0) > static_cast<double>(bench.poisoned_pixels_)) {
    bench.fail("too few poisoned pixels");
  }
  if (cfg.num("min_split_pairs", 0) > static_cast<double>(bench.split_pairs_)) bench.fail("too few split pairs");
  if (cfg.num("min_outside_footprints", 0) > static_cast<double>(bench.outside_footprints_)) {
    bench.fail("too few footprints entirely outside");
  }
  if (cfg.num("min_pairs_without_lookup", 0) > static_cast<double>(bench.pairs_without_lookup_)) {
    bench.fail("too few pairs without a lookup");
  }
  return 0;
}

// Hit streaming at one pair per cycle with the queue held at each occupancy
static int run_dr9(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x200000ULL);
  Walk walk;
  walk.scale = 1.0;
  walk.chroma = 0.25;
  walk.out_width = 64;
  walk.cx = 100.0;
  walk.cy = 60.0;
  walk.invalid_prob = 0.0;
  const int region_lines = 16;
  const int per_line = walk.out_width / 2;
  const int stream_pairs = static_cast<int>(cfg.num("stream_pairs", 64));
  const int max_occupancy = static_cast<int>(cfg.num("max_occupancy", 500));
  const int occupancy_step = static_cast<int>(cfg.num("occupancy_step", 1));
  const double limit = cfg.num("max_clocks_per_pair", 1.05);
  int index = 0;
  auto next_pair = [&]() {
    const int i = index++ % (region_lines * per_line);
    return walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line));
  };

  // Warm the region
  bench.set_filter_mode(1);
  for (int i = 0; i < region_lines * per_line; i++) bench.offer(next_pair());
  bench.run_until_idle();

  double worst = 0.0;
  int worst_occupancy = -1;
  std::vector<bool> occupancy_seen(1024, false);
  for (int occupancy = 0; occupancy <= max_occupancy; occupancy += occupancy_step) {
    // Fill the queue behind a blocked filter
    bench.set_filter_mode(2);
    for (int i = 0; i < occupancy; i++) bench.offer(next_pair());
    while (bench.pending() != 0) bench.step();
    for (int i = 0; i < 8; i++) bench.step();

    // Stream with both sides at full rate
    bench.set_filter_mode(1);
    for (int i = 0; i < stream_pairs; i++) bench.offer(next_pair());
    const uint64_t offered0 = bench.offered_cycles_;
    const uint64_t accepted0 = bench.accepted_;
    while (bench.pending() != 0) {
      occupancy_seen[static_cast<size_t>(bench.queue_occupancy())] = true;
      bench.step();
    }
    const double cpp = static_cast<double>(bench.offered_cycles_ - offered0) /
                       static_cast<double>(bench.accepted_ - accepted0);
    if (cpp > worst) {
      worst = cpp;
      worst_occupancy = occupancy;
    }
    bench.run_until_idle();
  }
  bench.finish_checks();
  report(bench, name, worst);
  std::printf("%s: worst clocks per pair %.3f at occupancy %d (limit %.2f)\n", name.c_str(), worst, worst_occupancy,
              limit);
  if (bench.fills_requested_ > static_cast<uint64_t>(region_lines * per_line * 4)) bench.fail("hit stream missed");
  const int cover_to = static_cast<int>(cfg.num("cover_occupancy", 500));
  int highest = 0;
  for (int k = 0; k < 1024; k++) {
    if (occupancy_seen[static_cast<size_t>(k)]) highest = k;
  }
  for (int k = 0; k <= cover_to; k++) {
    if (!occupancy_seen[static_cast<size_t>(k)]) bench.fail("queue occupancy " + std::to_string(k) + " never streamed");
  }
  std::printf("%s: streamed at every queue occupancy 0 to %d, highest %d\n", name.c_str(), cover_to, highest);
  if (worst > limit) bench.fail("DR-9 clocks per pair above limit");
  return 0;
}

// Long hit run in the data stage while fills of later misses return
static int run_dr4(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x300000ULL);
  Walk hit_walk;
  hit_walk.scale = 1.0;
  hit_walk.out_width = 64;
  hit_walk.cx = 60.0;
  hit_walk.cy = 40.0;
  Walk miss_walk = hit_walk;
  miss_walk.cx = 600.0;
  miss_walk.cy = 500.0;
  miss_walk.scale = 4.0;
  const int per_line = hit_walk.out_width / 2;
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const int hit_run = static_cast<int>(cfg.num("hit_run", 400));
  const int miss_run = static_cast<int>(cfg.num("miss_run", 60));

  bench.set_filter_mode(1);
  for (int i = 0; i < 8 * per_line; i++) bench.offer(walk_pair(bench, hit_walk, src, i / per_line, 2 * (i % per_line)));
  bench.run_until_idle();

  int miss_index = 0;
  for (int r = 0; r < rounds; r++) {
    // Queue a long run of hits behind a blocked filter, then the misses
    bench.set_filter_mode(2);
    for (int i = 0; i < hit_run; i++) {
      const int k = i % (8 * per_line);
      bench.offer(walk_pair(bench, hit_walk, src, k / per_line, 2 * (k % per_line)));
    }
    while (bench.pending() != 0) bench.step();
    for (int i = 0; i < miss_run; i++, miss_index++) {
      bench.offer(walk_pair(bench, miss_walk, src, 20 + 4 * (miss_index / per_line), 2 * (miss_index % per_line)));
    }
    // Release the filter: the data stage reads a hit every cycle while beats arrive
    for (int i = 0; i < 4; i++) bench.step();
    bench.set_filter_mode(1);
    bench.run_until_idle();
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  const double min_beats = cfg.num("min_beats_during_output", 100);
  if (static_cast<double>(bench.beats_while_output_) < min_beats) bench.fail("too few beats during output streaming");
  return 0;
}

// Queue full: the filter blocks while pairs keep coming
static int run_queue_full(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x400000ULL);
  Walk walk;
  walk.scale = 1.0;
  walk.out_width = 64;
  walk.cx = 80.0;
  walk.cy = 50.0;
  walk.invalid_prob = 0.0;
  const int per_line = walk.out_width / 2;
  const int rounds = static_cast<int>(cfg.num("rounds", 3));
  bench.set_filter_mode(1);
  for (int i = 0; i < 8 * per_line; i++) bench.offer(walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line)));
  bench.run_until_idle();

  for (int r = 0; r < rounds; r++) {
    bench.set_filter_mode(2);
    const uint64_t accepted0 = bench.accepted_;
    for (int i = 0; i < 700; i++) {
      const int k = i % (8 * per_line);
      bench.offer(walk_pair(bench, walk, src, k / per_line, 2 * (k % per_line)));
    }
    for (int i = 0; i < 1500; i++) bench.step();
    const uint64_t taken = bench.accepted_ - accepted0;
    std::printf("%s: round %d accepted %llu pairs behind a blocked filter\n", name.c_str(), r,
                static_cast<unsigned long long>(taken));
    // Pairs held with the filter blocked, one window each: the 512 entries of
    // the request queue and a few pipeline registers around it
    if (taken < static_cast<uint64_t>(kQueueDepth) || taken > static_cast<uint64_t>(kQueueDepth) + 16) {
      bench.fail("capacity behind a blocked filter is " + std::to_string(taken) + " pairs, not 512 to 528");
    }
    bench.set_filter_mode(0);
    bench.run_until_idle();
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return 0;
}

// Resets at random points of a stream, each followed at once by new pairs
// With same_base the buffer stays at one address and its contents change at
// every reset, so a line kept across a reset reads stale texels. The first
// fills after each reset reuse read IDs whose bursts the memory discarded.
static int run_reset(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int pairs = static_cast<int>(cfg.num("pairs", 800));
  const int probes = static_cast<int>(cfg.num("probes", 0));
  const bool same_base = cfg.num("same_base", 0) != 0;
  const int run_min = static_cast<int>(cfg.num("run_min", 50));
  const int run_max = static_cast<int>(cfg.num("run_max", 3000));
  bench.set_rewrite_at_reset(cfg.num("rewrite_at_reset", 0) != 0);
  Walk walk;
  walk.angle = 10.0;
  walk.out_width = 128;
  const int per_line = walk.out_width / 2;
  for (int r = 0; r < rounds; r++) {
    Source src = make_source(cfg, 0x500000ULL + (same_base ? 0 : 0x10000ULL * static_cast<uint64_t>(r)));
    src.border = (r & 1) != 0;
    for (int i = 0; i < pairs; i++) {
      if (i % 3 == 0) {
        bench.offer(random_pair(bench, src, i, 4.0, 6.0));
      } else {
        bench.offer(walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line)));
      }
    }
    // Probes of the current buffer, and in odd rounds of an armed flip
    const int tiles_x = static_cast<int>(src.width / 4);
    const int tiles_y = static_cast<int>(src.height / 4);
    if (r & 1) bench.arm_flip(make_source(cfg, 0x540000ULL + 0x10000ULL * static_cast<uint64_t>(r)), 1);
    for (int i = 0; i < probes; i++) {
      const bool flip = (r & 1) != 0 && (i & 1) != 0;
      bench.probe(tile_probe(bench.irange(0, tiles_x - 1), bench.irange(0, tiles_y - 1), flip, flip));
    }
    const int run = bench.irange(run_min, run_max);
    for (int i = 0; i < run; i++) bench.step();
    const uint64_t before = bench.outstanding_pairs() + bench.pending();
    const uint64_t probes_before = bench.probes_pending();
    const uint64_t fills_before = bench.fills_discarded_;
    bench.reset_in_traffic(bench.irange(1, 4));
    std::printf("%s: round %d reset after %d cycles with %llu pairs, %llu probes and %llu fills waiting\n",
                name.c_str(), r, run, static_cast<unsigned long long>(before),
                static_cast<unsigned long long>(probes_before),
                static_cast<unsigned long long>(bench.fills_discarded_ - fills_before));
    // A probe and a pair are offered in the first cycle after reset
    bench.probe(tile_probe(1, 1, false, false));
  }
  Source src = make_source(cfg, same_base ? 0x500000ULL : 0x580000ULL);
  for (int i = 0; i < pairs; i++) bench.offer(walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line)));
  for (int i = 0; i < probes; i++) bench.probe(tile_probe(bench.irange(0, 100), bench.irange(0, 100), false, false));
  bench.run_until_idle();
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  std::printf("%s: %llu fills discarded by resets, %llu of their read IDs reused after the reset\n", name.c_str(),
              static_cast<unsigned long long>(bench.fills_discarded_),
              static_cast<unsigned long long>(bench.rid_reuse_after_reset_));
  if (cfg.num("min_rid_reuse", 0) > static_cast<double>(bench.rid_reuse_after_reset_)) {
    bench.fail("too few read IDs of discarded fills reused after a reset");
  }
  return 0;
}

// Hit streams at several red-to-blue separations: a region is warmed, then
// streamed again, and the clocks per pair must match one request per pair as
// the window rule gives it
static int run_separation(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x600000ULL);
  std::vector<double> separations;
  {
    std::istringstream list(cfg.str("separations", "0 4 16 32"));
    double v;
    while (list >> v) separations.push_back(v);
  }
  const int lines = static_cast<int>(cfg.num("lines", 6));
  const double tolerance = cfg.num("tolerance", 0.02);
  Walk walk;
  walk.angle = cfg.num("angle", 0.0);
  walk.scale = cfg.num("scale", 1.25);
  walk.out_width = static_cast<int>(cfg.num("out_width", 512));
  walk.cx = cfg.num("cx", 500.0);
  walk.cy = cfg.num("cy", 300.0);
  walk.chroma_y = 0.0;
  walk.invalid_prob = 0.0;
  const int per_line = walk.out_width / 2;
  bench.set_filter_mode(1);
  bool failed = false;
  for (size_t n = 0; n < separations.size(); n++) {
    walk.chroma = separations[n] / 2.0;
    walk.cy += 40.0;
    auto offer_region = [&]() {
      for (int i = 0; i < lines * per_line; i++) bench.offer(walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line)));
    };
    offer_region();
    bench.run_until_idle();

    const uint64_t offered0 = bench.offered_cycles_;
    const uint64_t accepted0 = bench.accepted_;
    const uint64_t fills0 = bench.fills_requested_;
    const uint64_t windows0 = bench.expected_windows_;
    offer_region();
    bench.run_until_idle();
    const double pairs = static_cast<double>(bench.accepted_ - accepted0);
    const double cpp = static_cast<double>(bench.offered_cycles_ - offered0) / pairs;
    const double expect = static_cast<double>(bench.expected_windows_ - windows0) / pairs;
    const uint64_t fills = bench.fills_requested_ - fills0;
    std::printf("%s: separation %.0f texels angle %.0f: clocks per pair %.3f, one request per pair gives %.3f, "
                "fills %llu\n",
                name.c_str(), separations[n], walk.angle, cpp, expect, static_cast<unsigned long long>(fills));
    if (fills != 0) {
      std::printf("FAIL: hit stream at separation %.0f missed\n", separations[n]);
      failed = true;
    }
    if (cpp > expect + tolerance) {
      std::printf("FAIL: clocks per pair %.3f above %.3f at separation %.0f\n", cpp, expect + tolerance,
                  separations[n]);
      failed = true;
    }
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// -----------------------------------------------------------------------------
// Line numbering of directed pairs
// -----------------------------------------------------------------------------
static Pair at_line(Pair p, int line, int x, bool last) {
  p.line = static_cast<uint32_t>(line);
  p.x = static_cast<uint32_t>(x);
  p.epoch = 0;
  p.frame_tag = 0;
  p.last_in_line = last;
  return p;
}

// Offers the pairs as one output line, the last one closing it
static void offer_line(Bench& bench, std::vector<Pair> pairs, int line) {
  for (size_t i = 0; i < pairs.size(); i++) {
    bench.offer(at_line(pairs[i], line, static_cast<int>(2 * i), i + 1 == pairs.size()));
  }
}

// Arms a flip to the band, lets its band issue and sends pinning flip probes
// for the first count tiles of a set, then waits for their fills
static void probe_flip_set(Bench& bench, const Source& flip, int band, const int* tx, const int* ty, int count) {
  bench.arm_flip(flip, band);
  for (int i = 0; i < 4; i++) bench.step();
  for (int k = 0; k < count; k++) bench.probe(tile_probe(tx[k], ty[k], true, true));
  bench.run_until_idle();
}

// Offers the warm pairs and tiles 8 to 15 of the set from the old buffer on
// the line before the flip band, then pins tiles 0 to 3 of the set from the
// flip buffer until the band's first line has passed. The cases that use it
// read the old buffer after the flip band's first pair, so the flip signals
// fall without a band issue, which would withdraw the old buffer's number.
static void pin_flip_set(Bench& bench, std::vector<Pair> warm, const Source& old_src, const Source& flip, int band,
                         const int* sx, const int* sy, int& index) {
  for (int k = 8; k < 16; k++) warm.push_back(one_tile_pair(bench, old_src, sx[k], sy[k], index++));
  offer_line(bench, warm, 16 * band - 1);
  bench.run_until_idle();
  probe_flip_set(bench, flip, band, sx, sy, kPinLimit);
  bench.drop_flip();
  bench.unpin_after_line(16 * band);
}

// A request that hits a set's replacement choice with one channel and misses
// in the same set with another: the miss must take another way
static int run_hit_miss_set(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x700000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 16));
  bench.set_filter_mode(1);
  int index = 0;
  bool failed = false;
  for (int r = 0; r < rounds; r++) {
    const int base_x = 2 + 2 * (r % 8);
    const int base_y = 3 + 2 * (r / 8);
    int tx[kWays + 1];
    int ty[kWays + 1];
    for (int k = 0; k <= kWays; k++) same_set_tile(base_x, base_y, k, &tx[k], &ty[k]);
    // Tiles 0 to 7 fill the set in order, so the round-robin pointer names
    // tile 0's way again
    for (int k = 0; k < kWays; k++) {
      bench.offer(one_tile_pair(bench, src, tx[k], ty[k], index++));
      bench.run_until_idle();
    }
    const uint64_t fills0 = bench.fills_requested_;
    const uint64_t tile0 = bench.fills_of(tile_line(src, tx[0], ty[0]));
    // Even rounds: red and green hit tile 0 and blue misses on tile 8. Odd
    // rounds: red misses and green and blue hit.
    const bool red_misses = (r & 1) != 0;
    const int rx[3] = {red_misses ? tx[kWays] : tx[0], tx[0], red_misses ? tx[0] : tx[kWays]};
    const int ry[3] = {red_misses ? ty[kWays] : ty[0], ty[0], red_misses ? ty[0] : ty[kWays]};
    bench.offer(tile_pair(bench, src, rx, ry, index++));
    bench.run_until_idle();
    bench.offer(one_tile_pair(bench, src, tx[0], ty[0], index++));
    bench.run_until_idle();
    const uint64_t fills = bench.fills_requested_ - fills0;
    if (fills != 1 || bench.fills_of(tile_line(src, tx[kWays], ty[kWays])) != 1 ||
        bench.fills_of(tile_line(src, tx[0], ty[0])) != tile0) {
      std::printf("FAIL: round %d made %llu fills, expected one for tile 8 and none for tile 0\n", r,
                  static_cast<unsigned long long>(fills));
      failed = true;
    }
    // Six more tiles bring the pointer back to tile 0's way. Then one channel
    // hits tile 0 and the other two miss two new tiles of the set.
    int ux[kWays + 9];
    int uy[kWays + 9];
    for (int k = 0; k < kWays + 9; k++) same_set_tile(base_x, base_y, k, &ux[k], &uy[k]);
    for (int k = 9; k < 15; k++) {
      bench.offer(one_tile_pair(bench, src, ux[k], uy[k], index++));
      bench.run_until_idle();
    }
    const uint64_t fills1 = bench.fills_requested_;
    const int hit_channel = r % 3;
    int mx[3];
    int my[3];
    for (int c = 0, k = 15; c < 3; c++) {
      const bool hit = c == hit_channel;
      mx[c] = hit ? ux[0] : ux[k];
      my[c] = hit ? uy[0] : uy[k];
      if (!hit) k++;
    }
    bench.offer(tile_pair(bench, src, mx, my, index++));
    bench.run_until_idle();
    bench.offer(one_tile_pair(bench, src, ux[0], uy[0], index++));
    bench.run_until_idle();
    const uint64_t two = bench.fills_requested_ - fills1;
    if (two != 2 || bench.fills_of(tile_line(src, ux[0], uy[0])) != tile0) {
      std::printf("FAIL: round %d with two misses made %llu fills, expected two and none for tile 0\n", r,
                  static_cast<unsigned long long>(two));
      failed = true;
    }
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// Pins at the limit of four armed-buffer lines per set: a fifth flip probe is
// dropped, pinned lines survive demand thrashing of the current buffer, the
// flip band's first line hits them, and once that line has passed they are
// ordinary lines again
static int run_pins(const Config& cfg, Bench& bench, const std::string& name) {
  Source current = make_source(cfg, 0x800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  bench.set_filter_mode(0);
  int index = 0;
  bool failed = false;
  auto expect = [&](bool ok, const std::string& what) {
    if (!ok) {
      std::printf("FAIL: round %s\n", what.c_str());
      failed = true;
    }
  };
  // Demand pairs give the current buffer a number
  bench.offer(at_line(one_tile_pair(bench, current, 0, 0, index++), 0, 0, true));
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const Source flip = make_source(cfg, 0xc00000ULL + 0x40000ULL * static_cast<uint64_t>(r));
    const int band = 2 * r + 1;
    const int base_x = 4 + 2 * r;
    const int base_y = 7;
    int tx[16];
    int ty[16];
    for (int k = 0; k < 16; k++) same_set_tile(base_x, base_y, k, &tx[k], &ty[k]);
    auto flip_fills = [&](int k) { return bench.fills_of(tile_line(flip, tx[k], ty[k])); };
    const std::string round = std::to_string(r) + ": ";

    // Four flip probes reach the limit, and a fifth for the set is dropped
    probe_flip_set(bench, flip, band, tx, ty, kPinLimit);
    bench.probe(tile_probe(tx[kPinLimit], ty[kPinLimit], true, true));
    bench.run_until_idle();
    for (int k = 0; k < kPinLimit; k++) expect(flip_fills(k) == 1, round + "a flip probe below the limit made no fill");
    expect(flip_fills(kPinLimit) == 0, round + "a flip probe for a set at the limit made a fill");

    // Current-buffer demand thrashes the unpinned ways with eight tiles, twice
    for (int pass = 0; pass < 2; pass++) {
      std::vector<Pair> line;
      for (int k = 8; k < 16; k++) line.push_back(one_tile_pair(bench, current, tx[k], ty[k], index++));
      offer_line(bench, line, 16 * band - 2 + pass);
      bench.run_until_idle();
    }

    // The flip band's first line hits the pinned lines
    bench.disarm_flip();
    bench.unpin_after_line(16 * band);
    std::vector<Pair> first;
    for (int k = 0; k <= kPinLimit; k++) first.push_back(one_tile_pair(bench, flip, tx[k], ty[k], index++));
    offer_line(bench, first, 16 * band);
    bench.run_until_idle();
    for (int k = 0; k < kPinLimit; k++) expect(flip_fills(k) == 1, round + "a pinned line was evicted by demand");
    expect(flip_fills(kPinLimit) == 1, round + "the dropped probe's tile was not fetched on demand");

    // Released: eight new tiles replace every way, the pinned ones too
    std::vector<Pair> second;
    for (int k = 8; k < 16; k++) second.push_back(one_tile_pair(bench, flip, tx[k], ty[k], index++));
    offer_line(bench, second, 16 * band + 1);
    bench.run_until_idle();
    std::vector<Pair> third;
    for (int k = 0; k < 2; k++) third.push_back(one_tile_pair(bench, flip, tx[k], ty[k], index++));
    offer_line(bench, third, 16 * band + 2);
    bench.run_until_idle();
    expect(flip_fills(0) == 2 && flip_fills(1) == 2, round + "the pins were not released after the flip band's first line");
    current = flip;
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// A commit that widens the pitch at each rollover. The next frame's first
// tiles are probed under its frame tag before the old frame's last line has
// arrived, interleaved with probes of that line under the old frame's tag.
// Each probe must fetch its own frame's tile, and the pairs of both lines
// must then hit what was probed.
static int run_rollover_pitch(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 3));
  const int tiles = static_cast<int>(cfg.num("tiles", 32));
  const uint32_t pitch_step = static_cast<uint32_t>(cfg.num("pitch_step", 141));
  bench.set_filter_mode(0);
  int index = 0;
  bool failed = false;
  auto expect = [&](bool ok, const std::string& what) {
    if (!ok) {
      std::printf("FAIL: %s\n", what.c_str());
      failed = true;
    }
  };
  auto offer_frame_line = [&](const std::vector<Pair>& pairs, int line, int frame) {
    for (size_t i = 0; i < pairs.size(); i++) {
      Pair p = at_line(pairs[i], line, static_cast<int>(2 * i), i + 1 == pairs.size());
      p.frame_tag = static_cast<uint32_t>(frame & 3);
      bench.offer(p);
    }
  };

  Source current = make_source(cfg, 0xb00000ULL);
  bench.raster_start(current, 0);
  std::vector<Pair> first;
  for (int i = 0; i < tiles; i++) first.push_back(one_tile_pair(bench, current, i % 16, 40 + i / 16, index++));
  offer_frame_line(first, 0, 0);
  bench.run_until_idle();

  for (int r = 0; r < rounds; r++) {
    const int frame = r + 1;
    const std::string round = "round " + std::to_string(r) + ": ";
    Source next = current;
    next.pitch = current.pitch + pitch_step;

    // Tiles of the old frame's last line and of the new frame's first line
    std::vector<std::pair<int, int>> last_tiles;
    std::vector<std::pair<int, int>> next_tiles;
    for (int i = 0; i < tiles; i++) {
      last_tiles.push_back({i % 16, 60 + 4 * r + i / 16});
      next_tiles.push_back({16 + i % 16, 2 + 4 * r + i / 16});
    }

    // The rollover takes the new pitch before the old frame's last line
    // arrives, and probes of both frames interleave
    bench.rollover(next, frame);
    for (int i = 0; i < 4; i++) bench.step();
    for (int i = 0; i < tiles; i++) {
      Probe old_probe = tile_probe(last_tiles[i].first, last_tiles[i].second, false, false);
      old_probe.frame = frame - 1;
      Probe new_probe = tile_probe(next_tiles[i].first, next_tiles[i].second, false, false);
      new_probe.frame = frame;
      bench.probe(old_probe);
      bench.probe(new_probe);
    }
    bench.run_until_idle();
    for (int i = 0; i < tiles; i++) {
      const auto& u = last_tiles[i];
      const auto& t = next_tiles[i];
      expect(bench.fills_of(tile_line(current, u.first, u.second)) == 1,
             round + "a probe of the old frame did not fetch its tile at the old pitch");
      expect(bench.fills_of(tile_line(next, t.first, t.second)) == 1,
             round + "a probe of the new frame did not fetch its tile at the new pitch");
      expect(bench.fills_of(tile_line(current, t.first, t.second)) == 0,
             round + "a probe of the new frame fetched its tile at the old pitch");
    }

    // The old frame's last line, then the new frame's first line, all hits
    const uint64_t fills_before = bench.fills_requested_;
    std::vector<Pair> last;
    for (const auto& u : last_tiles) last.push_back(one_tile_pair(bench, current, u.first, u.second, index++));
    offer_frame_line(last, 255, frame - 1);
    std::vector<Pair> next_line;
    for (const auto& t : next_tiles) next_line.push_back(one_tile_pair(bench, next, t.first, t.second, index++));
    offer_frame_line(next_line, 0, frame);
    bench.run_until_idle();
    expect(bench.fills_requested_ == fills_before, round + "pairs of the probed lines made " +
                                                       std::to_string(bench.fills_requested_ - fills_before) +
                                                       " demand fills");
    current = next;
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// Probes into the armed flip buffer warm the flip band's tiles, and the flip
// band's pairs hit them. A probe is dropped only for a set that already holds
// four lines of the flip. A flip replaced before it is taken may have its
// number recycled while its probe fills are still outstanding, and the new
// buffer's pairs must read the new buffer.
static int run_flip_probe(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int tiles = static_cast<int>(cfg.num("tiles", 24));
  bench.set_filter_mode(0);
  int index = 0;
  bool failed = false;
  Source current = make_source(cfg, 0x900000ULL);
  auto offer_current = [&](int line) {
    std::vector<Pair> pairs;
    for (int i = 0; i < 64; i++) pairs.push_back(one_tile_pair(bench, current, i % 16, i / 16, index++));
    offer_line(bench, pairs, line);
  };
  offer_current(0);
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const int band = r + 1;
    Source next = make_source(cfg, 0xa00000ULL + 0x40000ULL * static_cast<uint64_t>(r));
    Source replaced = make_source(cfg, 0xf00000ULL + 0x40000ULL * static_cast<uint64_t>(r));
    const bool replace = (r & 1) != 0;
    std::vector<std::pair<int, int>> set;
    std::set<std::pair<int, int>> seen;
    while (static_cast<int>(set.size()) < tiles) {
      const std::pair<int, int> t{bench.irange(0, 60), bench.irange(0, 60)};
      if (seen.insert(t).second) set.push_back(t);
    }
    if (replace) {
      bench.arm_flip(replaced, band);
      for (int i = 0; i < 4; i++) bench.step();
      for (auto& t : set) bench.probe(tile_probe(t.first, t.second, true, true));
      for (int i = 0; i < 20; i++) bench.step();
    }
    bench.arm_flip(next, band);
    for (int i = 0; i < 4; i++) bench.step();
    const uint64_t probe_fills0 = bench.probe_fills_;
    for (auto& t : set) bench.probe(tile_probe(t.first, t.second, true, true));
    // The old buffer keeps streaming meanwhile
    offer_current(16 * band - 1);
    bench.run_until_idle();

    // A tile is warmed unless four earlier tiles of its set took the limit
    std::map<std::pair<int, int>, int> per_set;
    std::vector<uint64_t> after_probes;
    int warmed = 0;
    int expected_warm = 0;
    bool wrong = false;
    for (auto& t : set) {
      const int count = per_set[{tile_bank(t.first, t.second), tile_set(t.first, t.second)}]++;
      const bool expect_warm = count < kPinLimit;
      const uint64_t f = bench.fills_of(tile_line(next, t.first, t.second));
      after_probes.push_back(f);
      if (f > 0) warmed++;
      if (expect_warm) expected_warm++;
      if ((f == 1) != expect_warm || f > 1) wrong = true;
    }

    // The flip band's first line
    bench.disarm_flip();
    bench.unpin_after_line(16 * band);
    std::vector<Pair> pairs;
    for (auto& t : set) pairs.push_back(one_tile_pair(bench, next, t.first, t.second, index++));
    offer_line(bench, pairs, 16 * band);
    bench.run_until_idle();
    int missed = 0;
    for (size_t k = 0; k < set.size(); k++) {
      const uint64_t f = bench.fills_of(tile_line(next, set[k].first, set[k].second)) - after_probes[k];
      if (after_probes[k] > 0 && f != 0) missed++;
      if (after_probes[k] == 0 && f != 1) wrong = true;
    }
    std::printf("%s: round %d%s: %llu probe fills, %d of %d tiles warmed (%d expected), %d warmed tiles missed\n",
                name.c_str(), r, replace ? " (replaced flip)" : "",
                static_cast<unsigned long long>(bench.probe_fills_ - probe_fills0), warmed, tiles, expected_warm,
                missed);
    if (missed != 0 || wrong) {
      std::printf("FAIL: flip prefetch of round %d did not warm the expected tiles or they missed\n", r);
      failed = true;
    }
    current = next;
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// Probes of the current buffer and flip probes collide with demand
// allocations in one set. Every chunk of pairs reads the buffer whose flip
// was armed during the chunk before, so pins come and go.
static int run_probe_collide(const Config& cfg, Bench& bench, const std::string& name) {
  const int pairs = static_cast<int>(cfg.num("pairs", 4000));
  const int chunk = static_cast<int>(cfg.num("flip_every", 500));
  const int set_tiles = static_cast<int>(cfg.num("set_tiles", 16));
  const int set_tx = static_cast<int>(cfg.num("set_tx", 6));
  const int set_ty = static_cast<int>(cfg.num("set_ty", 5));
  const double probe_prob = cfg.num("probe_prob", 0.7);
  const double flip_probe_prob = cfg.num("flip_probe_prob", 0.5);
  std::vector<Source> sources;
  for (int i = 0; i < 3; i++) sources.push_back(make_source(cfg, 0x1100000ULL + 0x100000ULL * static_cast<uint64_t>(i)));
  const int per_line = 32;
  int index = 0;
  for (int c = 0; c * chunk < pairs; c++) {
    const Source& src = sources[static_cast<size_t>(c % 3)];
    const Source& next = sources[static_cast<size_t>((c + 1) % 3)];
    const int band = c;
    if (c > 0) {
      bench.disarm_flip();
      bench.unpin_after_line(16 * band);
    }
    bool armed = false;
    const int arm_at = bench.irange(0, chunk / 2);
    const int count = std::min(chunk, pairs - c * chunk);
    for (int i = 0; i < count; i++) {
      if (i == arm_at) {
        bench.arm_flip(next, band + 1);
        armed = true;
      }
      int tx[3];
      int ty[3];
      for (int k = 0; k < 3; k++) same_set_tile(set_tx, set_ty, bench.irange(0, set_tiles - 1), &tx[k], &ty[k]);
      Pair p = tile_pair(bench, src, tx, ty, index++);
      const int in_band = std::min(i / per_line, 15);
      const bool last = (i % per_line) == per_line - 1 || i == count - 1;
      bench.offer(at_line(p, 16 * band + in_band, 2 * (i % per_line), last));
      if (bench.uniform() < probe_prob) {
        int px;
        int py;
        same_set_tile(set_tx, set_ty, bench.irange(0, set_tiles - 1), &px, &py);
        px ^= bench.irange(0, 1);
        const bool flip = armed && bench.uniform() < flip_probe_prob;
        bench.probe(tile_probe(px, py, flip, flip));
      }
    }
    // Probes enter while the pairs stream, and the stream paces itself
    while (!bench.idle() || bench.probes_pending() != 0) bench.step();
  }
  bench.run_until_idle();
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  if (cfg.num("min_probe_fills", 0) > static_cast<double>(bench.probe_fills_)) bench.fail("too few probe fills");
  return 0;
}

// A way reallocated while its first fill is outstanding. Tile 0 misses and its
// fill is held back; pairs hit it; tiles 1 to 8 of the same set are then
// allocated, by demand in even rounds and by probes in odd ones, and tile 8
// takes tile 0's way. Pairs after that read tile 8, and tile 0 again, which is
// fetched a second time while its first fill is still outstanding. The first
// fill returns last.
static int run_realloc(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x1000000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  const int hold = static_cast<int>(cfg.num("hold_latency", 1500));
  const int hits_before = static_cast<int>(cfg.num("hits_before", 6));
  const int hits_after = static_cast<int>(cfg.num("hits_after", 6));
  const int random_pairs = static_cast<int>(cfg.num("random_pairs", 3000));
  const double hold_prob = cfg.num("random_hold_prob", 0.1);
  bench.set_filter_mode(1);
  int index = 0;
  bool failed = false;
  for (int r = 0; r < rounds; r++) {
    const bool by_probe = (r & 1) != 0;
    int tx[kWays + 1];
    int ty[kWays + 1];
    for (int k = 0; k <= kWays; k++) same_set_tile(3 + 2 * (r % 8), 2 + 2 * (r / 8), k, &tx[k], &ty[k]);
    const uint64_t first = tile_line(src, tx[0], ty[0]);
    const uint64_t last = tile_line(src, tx[kWays], ty[kWays]);
    bench.hold_fill(first, hold);
    for (int i = 0; i <= hits_before; i++) bench.offer(one_tile_pair(bench, src, tx[0], ty[0], index++));
    if (by_probe) {
      while (bench.pending() != 0) bench.step();
      for (int k = 1; k <= kWays; k++) bench.probe(tile_probe(tx[k], ty[k], false, false));
      while (bench.probes_pending() != 0) bench.step();
      for (int i = 0; i < 20; i++) bench.step();
    } else {
      for (int k = 1; k <= kWays; k++) bench.offer(one_tile_pair(bench, src, tx[k], ty[k], index++));
    }
    for (int i = 0; i < hits_after; i++) bench.offer(one_tile_pair(bench, src, tx[kWays], ty[kWays], index++));
    for (int i = 0; i < 2; i++) bench.offer(one_tile_pair(bench, src, tx[0], ty[0], index++));
    bench.run_until_idle();

    // The case arose: tile 0 fetched twice, the second time while the first
    // was outstanding, and tile 8's fill back before tile 0's first
    uint64_t first_done = 0;
    uint64_t first_issued = UINT64_MAX;
    uint64_t last_done = UINT64_MAX;
    for (const FillDone& d : bench.done_log()) {
      if (d.line_addr == first && d.issued < first_issued) {
        first_issued = d.issued;
        first_done = d.done;
      }
      if (d.line_addr == last) last_done = std::min(last_done, d.done);
    }
    const bool arose = bench.fills_of(first) == 2 && bench.refetched_lines_.count(first) != 0 &&
                       bench.fills_of(last) == 1 && last_done < first_done;
    std::printf("%s: round %d (%s): tile 0 fetched %llu times, its first fill back at %llu, tile 8's at %llu\n",
                name.c_str(), r, by_probe ? "probes" : "demand",
                static_cast<unsigned long long>(bench.fills_of(first)), static_cast<unsigned long long>(first_done),
                static_cast<unsigned long long>(last_done));
    if (!arose) {
      std::printf("FAIL: round %d did not reallocate tile 0's way while its fill was outstanding\n", r);
      failed = true;
    }
  }

  // Random pairs over sixteen tiles of one set, some fills held back long
  const uint64_t refetch0 = bench.refetch_in_flight_;
  int tx[16];
  int ty[16];
  for (int k = 0; k < 16; k++) same_set_tile(6, 9, k, &tx[k], &ty[k]);
  for (int i = 0; i < random_pairs; i++) {
    int px[3];
    int py[3];
    for (int c = 0; c < 3; c++) {
      const int k = bench.irange(0, 15);
      px[c] = tx[k];
      py[c] = ty[k];
      if (bench.uniform() < hold_prob) bench.hold_fill(tile_line(src, px[c], py[c]), bench.irange(300, hold));
    }
    bench.offer(tile_pair(bench, src, px, py, index++));
  }
  bench.set_filter_mode(0);
  bench.run_until_idle();
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  std::printf("%s: random phase fetched a tile again while its first fill was outstanding %llu times\n", name.c_str(),
              static_cast<unsigned long long>(bench.refetch_in_flight_ - refetch0));
  if (bench.refetch_in_flight_ == refetch0) {
    std::printf("FAIL: the random phase never reallocated a way with its fill outstanding\n");
    failed = true;
  }
  return failed ? 1 : 0;
}

// A hit right behind the allocation of its own line while that line's write
// into an array waits behind a read. Pair E1 misses line L in bank 0 with one
// channel while its other channels read lines M and N of bank 0, so the
// arrays they read cannot take L's write in that cycle. Pair E2 reads L with
// every channel in the next cycle, and a run of pairs keeps reading bank 0 so
// the writes keep waiting, with reads of L among them.
static int run_write_behind(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x1200000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 10));
  const int lines = static_cast<int>(cfg.num("lines_per_round", 4));
  const int run = static_cast<int>(cfg.num("bank_run", 40));
  bench.set_filter_mode(1);
  int index = 0;
  bool failed = false;
  for (int r = 0; r < rounds; r++) {
    // Bank 0 tiles: even column and row
    const int m_x = 2 * (r % 16);
    const int m_y = 40 + 2 * (r / 16);
    const int n_x = m_x + 34;
    const int n_y = m_y + 2;
    for (const auto& t : {std::pair<int, int>{m_x, m_y}, std::pair<int, int>{n_x, n_y}}) {
      bench.offer(one_tile_pair(bench, src, t.first, t.second, index++));
    }
    bench.run_until_idle();
    std::vector<std::pair<int, int>> cold;
    for (int i = 0; i < lines; i++) cold.push_back({2 * (r % 16) + 4 * i + 64, 100 + 4 * r + 2 * (i & 1)});
    const int miss_channel = r % 3;
    for (int i = 0; i < lines; i++) {
      int px[3];
      int py[3];
      for (int c = 0; c < 3; c++) {
        const bool miss = c == miss_channel;
        const bool other = c == (miss_channel + 1) % 3;
        px[c] = miss ? cold[i].first : (other ? m_x : n_x);
        py[c] = miss ? cold[i].second : (other ? m_y : n_y);
      }
      bench.offer(tile_pair(bench, src, px, py, index++));
      bench.offer(one_tile_pair(bench, src, cold[i].first, cold[i].second, index++));
    }
    for (int i = 0; i < run; i++) {
      int px[3];
      int py[3];
      for (int c = 0; c < 3; c++) {
        const bool to_cold = i % 5 == 4 && c == bench.irange(0, 2);
        const auto& t = cold[static_cast<size_t>(bench.irange(0, lines - 1))];
        const bool to_m = bench.uniform() < 0.5;
        px[c] = to_cold ? t.first : (to_m ? m_x : n_x);
        py[c] = to_cold ? t.second : (to_m ? m_y : n_y);
      }
      bench.offer(tile_pair(bench, src, px, py, index++));
    }
    // Other banks only, so the waiting writes drain, then every line again
    for (int i = 0; i < 4; i++) bench.offer(one_tile_pair(bench, src, m_x + 1, m_y + 1, index++));
    for (const auto& t : cold) bench.offer(one_tile_pair(bench, src, t.first, t.second, index++));
    bench.run_until_idle();
    for (const auto& t : cold) {
      if (bench.fills_of(tile_line(src, t.first, t.second)) != 1) {
        std::printf("FAIL: round %d fetched line (%d,%d) %llu times\n", r, t.first, t.second,
                    static_cast<unsigned long long>(bench.fills_of(tile_line(src, t.first, t.second))));
        failed = true;
      }
    }
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// The data stage held by the line buffer while lookahead probes the next tile
// row. The queue fills with pairs of row R behind a blocked filter; the probes
// of row R + 1 then take every tag cycle for hold_cycles more, allocate
// without queue entries, and their fills arrive during the hold. After the
// release the data stage serves the queued pairs, writes the probe lines at
// their common mark at one cycle each beyond the first, and row R + 1 hits.
static int run_hold_probe(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x1300000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 3));
  const int row_tiles = static_cast<int>(cfg.num("row_tiles", 100));
  const int queued = static_cast<int>(cfg.num("queued_pairs", 600));
  const int hold_cycles = static_cast<int>(cfg.num("hold_cycles", 600));
  const int slack = static_cast<int>(cfg.num("drain_slack", 12));
  const int x0 = 20;
  int index = 0;
  bool failed = false;
  if (row_tiles % 4 != 0 || row_tiles > kProbeQueueDepth) bench.fail("test error: row_tiles");
  auto row_pairs = [&](int row, int count) {
    std::vector<Pair> pairs;
    for (int i = 0; i < count; i++) pairs.push_back(one_tile_pair(bench, src, x0 + i % row_tiles, row, index++));
    return pairs;
  };
  for (int r = 0; r < rounds; r++) {
    const int row = 4 + 3 * r;
    const int line0 = 16 * r;
    std::vector<uint64_t> next_row;
    for (int i = 0; i < row_tiles; i++) next_row.push_back(tile_line(src, x0 + i, row + 1));

    // Row R warm
    bench.set_filter_mode(1);
    offer_line(bench, row_pairs(row, row_tiles), line0);
    bench.run_until_idle();

    // Hold: the queue fills behind the blocked filter
    bench.set_filter_mode(2);
    const std::vector<Pair> queue_pairs = row_pairs(row, queued);
    for (int i = 0; i < queued; i++) {
      bench.offer(at_line(queue_pairs[static_cast<size_t>(i)], line0 + 1 + i / 256, 2 * (i % 256), i % 256 == 255));
    }
    while (!bench.input_blocked()) bench.step();
    const uint64_t hold_start = bench.cycle_;
    const uint64_t fills0 = bench.fills_requested_;
    const uint64_t probe_fills0 = bench.probe_fills_;
    const uint64_t beats0 = bench.beats_sent_;
    for (int i = 0; i < row_tiles; i += 4) {
      std::vector<std::pair<int, int>> windows[3];
      for (int c = 0; c < 3; c++) {
        windows[c].push_back({x0 + i + c, row + 1});
        windows[c].push_back({x0 + i + c + 1, row + 1});
      }
      for (const Probe& p : window_probes(windows)) bench.probe(p);
    }
    while (bench.cycle_ < hold_start + static_cast<uint64_t>(hold_cycles)) bench.step();
    if (!bench.input_blocked()) bench.fail("test error: the input was not blocked through the hold");
    uint64_t probed = 0;
    for (uint64_t line : next_row) probed += bench.fills_of(line);
    const uint64_t hold_fills = bench.fills_requested_ - fills0;
    const uint64_t hold_probe_fills = bench.probe_fills_ - probe_fills0;
    const uint64_t hold_beats = bench.beats_sent_ - beats0;

    // Release: the pair after the mark leaves once the queued pairs and the
    // probe lines beyond the first have taken their cycles
    const uint64_t in_cache = bench.outstanding_pairs();
    const uint64_t windows0 = bench.windows_;
    const uint64_t release = bench.cycle_;
    bench.set_filter_mode(1);
    while (bench.windows_ < windows0 + in_cache + 1) bench.step();
    const uint64_t drain = bench.cycle_ - release;
    const uint64_t bound = in_cache + static_cast<uint64_t>(row_tiles - 1 + slack);

    // Row R + 1 after the hold
    const uint64_t after0 = bench.fills_requested_;
    bench.run_until_idle();
    offer_line(bench, row_pairs(row + 1, row_tiles), line0 + 4);
    bench.run_until_idle();
    const uint64_t after = bench.fills_requested_ - after0;
    std::printf("%s: round %d: hold of %d cycles, %llu fills (%llu by probe statistic) and %llu beats in it, %llu of "
                "%d next-row tiles fetched; %llu pairs queued, drained with the probe lines in %llu cycles (bound "
                "%llu); %llu fills for the next row after the hold\n",
                name.c_str(), r, hold_cycles, static_cast<unsigned long long>(hold_fills),
                static_cast<unsigned long long>(hold_probe_fills), static_cast<unsigned long long>(hold_beats),
                static_cast<unsigned long long>(probed), row_tiles, static_cast<unsigned long long>(in_cache),
                static_cast<unsigned long long>(drain), static_cast<unsigned long long>(bound),
                static_cast<unsigned long long>(after));
    if (probed != static_cast<uint64_t>(row_tiles) || hold_probe_fills != static_cast<uint64_t>(row_tiles)) {
      std::printf("FAIL: round %d: probes did not allocate every next-row tile during the hold\n", r);
      failed = true;
    }
    if (hold_beats == 0) {
      std::printf("FAIL: round %d: no fill beat arrived during the hold\n", r);
      failed = true;
    }
    if (drain > bound) {
      std::printf("FAIL: round %d: data stage took %llu cycles for %llu queued pairs and %d probe lines\n", r,
                  static_cast<unsigned long long>(drain), static_cast<unsigned long long>(in_cache), row_tiles);
      failed = true;
    }
    if (after != 0) {
      std::printf("FAIL: round %d: the next tile row missed after the hold\n", r);
      failed = true;
    }
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// The flip band's first line misses twice in one set that holds the limit of
// four armed-buffer lines, then more than the set has unpinned ways, so every
// way is pinned and a miss must take a pinned way. Nothing may stall.
static int run_flip_limit_miss(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const uint64_t max_wait = static_cast<uint64_t>(cfg.num("max_accept_wait", 100));
  Source current = make_source(cfg, 0x1400000ULL);
  bench.set_filter_mode(1);
  int index = 0;
  bool failed = false;
  bench.offer(at_line(one_tile_pair(bench, current, 0, 0, index++), 0, 0, true));
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const Source flip = make_source(cfg, 0x1800000ULL + 0x100000ULL * static_cast<uint64_t>(r));
    const int band = 2 * r + 1;
    int tx[16];
    int ty[16];
    for (int k = 0; k < 16; k++) same_set_tile(5 + 2 * r, 6 + 2 * (r & 1), k, &tx[k], &ty[k]);
    auto flip_fills = [&](int k) { return bench.fills_of(tile_line(flip, tx[k], ty[k])); };

    // The set holds eight lines of the current buffer
    std::vector<Pair> warm;
    for (int k = 8; k < 16; k++) warm.push_back(one_tile_pair(bench, current, tx[k], ty[k], index++));
    offer_line(bench, warm, 16 * band - 1);
    bench.run_until_idle();

    // Four flip probes reach the limit, a fifth is dropped
    probe_flip_set(bench, flip, band, tx, ty, kPinLimit + 1);
    bool limit_ok = flip_fills(kPinLimit) == 0;
    for (int k = 0; k < kPinLimit; k++) limit_ok = limit_ok && flip_fills(k) == 1;

    // The flip band's first line: hits on the four, a request with two misses
    // in the set, then misses until every way holds a flip line, then a
    // request with three misses in the set
    bench.disarm_flip();
    bench.unpin_after_line(16 * band);
    const uint64_t wait0 = bench.max_accept_wait_;
    bench.max_accept_wait_ = 0;
    std::vector<Pair> first;
    for (int k = 0; k < kPinLimit; k++) first.push_back(one_tile_pair(bench, flip, tx[k], ty[k], index++));
    offer_line(bench, first, 16 * band);
    while (bench.pending() != 0) bench.step();
    bench.run_until_idle();
    bool hits_ok = true;
    for (int k = 0; k < kPinLimit; k++) hits_ok = hits_ok && flip_fills(k) == 1;
    std::vector<Pair> rest;
    {
      const int px[3] = {tx[4], tx[5], tx[0]};
      const int py[3] = {ty[4], ty[5], ty[0]};
      rest.push_back(tile_pair(bench, flip, px, py, index++));
    }
    rest.push_back(one_tile_pair(bench, flip, tx[6], ty[6], index++));
    rest.push_back(one_tile_pair(bench, flip, tx[7], ty[7], index++));
    {
      const int px[3] = {tx[8], tx[9], tx[10]};
      const int py[3] = {ty[8], ty[9], ty[10]};
      rest.push_back(tile_pair(bench, flip, px, py, index++));
    }
    rest.push_back(one_tile_pair(bench, flip, tx[11], ty[11], index++));
    for (int i = 0; i < 12; i++) {
      int px[3];
      int py[3];
      for (int c = 0; c < 3; c++) {
        const int k = bench.irange(0, 11);
        px[c] = tx[k];
        py[c] = ty[k];
      }
      rest.push_back(tile_pair(bench, flip, px, py, index++));
    }
    // The line is closed by the last of these pairs
    for (size_t i = 0; i < rest.size(); i++) {
      bench.offer(at_line(rest[i], 16 * band, static_cast<int>(2 * (i + first.size())), i + 1 == rest.size()));
    }
    bench.run_until_idle();

    // The next line after the release
    std::vector<Pair> second;
    for (int k = 0; k < 16; k++) second.push_back(one_tile_pair(bench, flip, tx[k], ty[k], index++));
    offer_line(bench, second, 16 * band + 1);
    bench.run_until_idle();
    const uint64_t wait = bench.max_accept_wait_;
    bench.max_accept_wait_ = std::max(wait0, wait);
    std::printf("%s: round %d: longest wait of a pair at the input %llu cycles\n", name.c_str(), r,
                static_cast<unsigned long long>(wait));
    if (!limit_ok) {
      std::printf("FAIL: round %d: flip probes did not stop at four lines of the set\n", r);
      failed = true;
    }
    if (!hits_ok) {
      std::printf("FAIL: round %d: the flip band missed a flip-prefetched line\n", r);
      failed = true;
    }
    if (wait > max_wait) {
      std::printf("FAIL: round %d: a pair of the flip band waited %llu cycles\n", r,
                  static_cast<unsigned long long>(wait));
      failed = true;
    }
    current = flip;
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// Back-to-back flips through more buffers than there are buffer numbers, so
// numbers are recycled. Every buffer reads the same tile region, so every
// set holds lines of the withdrawn buffer under the same line tags when its
// number is given to a new one. The flip band follows its arming after a
// random gap that is often shorter than the scrub, and flip probes start at
// once. Some flips are replaced before they are taken.
static int run_flip_recycle(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 16));
  const int buffers = static_cast<int>(cfg.num("buffers", 6));
  const int region_x = static_cast<int>(cfg.num("region_x", 24));
  const int region_y = static_cast<int>(cfg.num("region_y", 12));
  const int max_gap = static_cast<int>(cfg.num("max_gap", 300));
  const double zero_gap_prob = cfg.num("min_gap_prob", 0.3);
  const double replace_prob = cfg.num("replace_prob", 0.25);
  const int flip_probes = static_cast<int>(cfg.num("flip_probes", 40));
  const int x0 = 40;
  const int y0 = 30;
  std::vector<Source> sources;
  for (int i = 0; i < buffers; i++) sources.push_back(make_source(cfg, 0x2000000ULL + 0x100000ULL * static_cast<uint64_t>(i)));
  bench.set_filter_mode(0);
  int index = 0;
  int early = 0;
  const int tiles = region_x * region_y;
  auto offer_region = [&](const Source& src, int band) {
    for (int i = 0; i < tiles; i++) {
      const int line = 16 * band + i / 18;
      Pair p = one_tile_pair(bench, src, x0 + i % region_x, y0 + i / region_x, index++);
      bench.offer(at_line(p, line, 2 * (i % 18), i % 18 == 17 || i == tiles - 1));
    }
  };
  offer_region(sources[0], 0);
  for (int r = 1; r < rounds; r++) {
    const Source& next = sources[static_cast<size_t>(r % buffers)];
    const int band = r;
    // The previous band streams for a while behind a slow filter
    const int lead = bench.irange(0, 400);
    for (int i = 0; i < lead; i++) bench.step();
    if (bench.uniform() < replace_prob) {
      const Source decoy = make_source(cfg, 0x3000000ULL + 0x100000ULL * static_cast<uint64_t>(r));
      bench.arm_flip(decoy, band);
      for (int i = 0; i < flip_probes / 2; i++) {
        bench.probe(tile_probe(x0 + bench.irange(0, region_x - 1), y0 + bench.irange(0, region_y - 1), true, true));
      }
      const int wait = bench.irange(0, 100);
      for (int i = 0; i < wait; i++) bench.step();
    }
    bench.arm_flip(next, band);
    const uint64_t armed = bench.cycle_;
    for (int i = 0; i < flip_probes; i++) {
      bench.probe(tile_probe(x0 + bench.irange(0, region_x - 1), y0 + bench.irange(0, region_y - 1), true, true));
    }
    // A flip lead of zero still issues the band a cycle after the arming
    const int gap = bench.uniform() < zero_gap_prob ? 1 : bench.irange(2, max_gap);
    for (int i = 0; i < gap; i++) bench.step();
    // The flip trace stops when its band issues
    bench.disarm_flip();
    bench.clear_probes();
    bench.unpin_after_line(16 * band);
    if (bench.cycle_ < armed + static_cast<uint64_t>(kSets)) early++;
    offer_region(next, band);
  }
  bench.run_until_idle();
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  std::printf("%s: %d of %d flip bands offered within %d cycles of their arming\n", name.c_str(), early, rounds - 1,
              kSets);
  if (early < static_cast<int>(cfg.num("min_early_bands", 1))) bench.fail("too few flip bands during a scrub");
  return 0;
}

// Probe lines at many marks, one line each: pairs that hit and probes that
// allocate alternate in the tag stage behind a blocked filter, so each probe
// line is marked at the next pair. After the release each probe line rides
// on the fill-buffer port of the pair before its mark, and the data stage
// serves one pair per cycle. The probed tiles hit afterwards.
static int run_probe_marks(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x1500000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const int count = static_cast<int>(cfg.num("marks", 120));
  const int slack = static_cast<int>(cfg.num("drain_slack", 12));
  const int x0 = 10;
  int index = 0;
  bool failed = false;
  if (count > kProbeQueueDepth) bench.fail("test error: more marks than probe write queue entries");
  bench.set_filter_mode(1);
  std::vector<Pair> warm;
  for (int i = 0; i < 64; i++) warm.push_back(one_tile_pair(bench, src, x0 + i % 16, 2 + i / 16, index++));
  offer_line(bench, warm, 0);
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const int row = 20 + 2 * r;
    bench.set_filter_mode(2);
    for (int i = 0; i < count; i++) {
      bench.offer(at_line(one_tile_pair(bench, src, x0 + i % 16, 2 + (i / 16) % 4, index++), 16 * r + 1 + i / 64,
                          2 * (i % 64), i % 64 == 63));
      while (bench.pending() != 0) bench.step();
      bench.probe(tile_probe(x0 + i, row, false, false));
      while (bench.probes_pending() != 0) bench.step();
      for (int k = 0; k < 3; k++) bench.step();
    }
    for (int k = 0; k < 400; k++) bench.step();
    const uint64_t in_cache = bench.outstanding_pairs();
    const uint64_t windows0 = bench.windows_;
    const uint64_t release = bench.cycle_;
    bench.set_filter_mode(1);
    while (bench.windows_ < windows0 + in_cache) bench.step();
    const uint64_t drain = bench.cycle_ - release;
    bench.run_until_idle();
    uint64_t probed = 0;
    for (int i = 0; i < count; i++) probed += bench.fills_of(tile_line(src, x0 + i, row));
    const uint64_t fills0 = bench.fills_requested_;
    std::vector<Pair> after;
    for (int i = 0; i < count; i++) after.push_back(one_tile_pair(bench, src, x0 + i, row, index++));
    offer_line(bench, after, 16 * r + 15);
    bench.run_until_idle();
    const uint64_t misses = bench.fills_requested_ - fills0;
    std::printf("%s: round %d: %llu pairs with %d probe lines at separate marks drained in %llu cycles (bound %llu), "
                "%llu probed tiles fetched, %llu fills when read\n",
                name.c_str(), r, static_cast<unsigned long long>(in_cache), count,
                static_cast<unsigned long long>(drain), static_cast<unsigned long long>(in_cache + slack),
                static_cast<unsigned long long>(probed), static_cast<unsigned long long>(misses));
    if (drain > in_cache + static_cast<uint64_t>(slack)) {
      std::printf("FAIL: round %d: probe lines at separate marks cost data-stage cycles\n", r);
      failed = true;
    }
    if (probed != static_cast<uint64_t>(count) || misses != 0) {
      std::printf("FAIL: round %d: probes did not warm their tiles\n", r);
      failed = true;
    }
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// Entries of a dropped line still make their writes. Each tile row is read by
// two output lines of three new tiles per pair: the first misses every tile,
// runs out of read IDs and misses its deadline, so the coordinate generator
// drops the rest of it; the second reads the same tiles and hits lines that
// entries of the dropped line allocated, often with their fills outstanding.
static int run_dropped_line(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x1600000ULL);
  const int lines = static_cast<int>(cfg.num("lines", 40));
  const int per_line = static_cast<int>(cfg.num("pairs_per_line", 100));
  const uint64_t period = static_cast<uint64_t>(cfg.num("line_period", 600));
  bench.set_filter_mode(0);
  bench.set_line_buffer(bench.cycle_ + 300, period);
  bench.set_drop_late(true);
  int index = 0;
  for (int l = 0; l < lines; l++) {
    const int row = 10 + l / 2;
    std::vector<Pair> pairs;
    for (int i = 0; i < per_line; i++) {
      const int tx[3] = {8 + 3 * i, 9 + 3 * i, 10 + 3 * i};
      const int ty[3] = {row, row, row};
      pairs.push_back(tile_pair(bench, src, tx, ty, index++));
    }
    offer_line(bench, pairs, l);
  }
  bench.run_until_idle();
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  std::printf("%s: %zu lines cut short, %llu pairs dropped, %llu windows not sent, %llu later pairs reading lines "
              "allocated by entries of a dropped line\n",
              name.c_str(), bench.dropped_lines_.size(), static_cast<unsigned long long>(bench.dropped_pairs_),
              static_cast<unsigned long long>(bench.windows_skipped_),
              static_cast<unsigned long long>(bench.hits_on_dropped_allocs_));
  if (bench.dropped_lines_.empty() ||
      bench.hits_on_dropped_allocs_ < static_cast<uint64_t>(cfg.num("min_dropped_hits", 1))) {
    bench.fail("the case did not arise: too few reads of lines allocated by a dropped line");
  }
  return 0;
}

// A line missed with the request queue full. Hits of line 0 queue behind a
// blocked filter until the cache stops taking them, the deadline then drops
// the rest of the line, and line 1 is offered as the output is released. The
// entries of the missed line still in the cache are served first, and the
// cycles they take from line 1 are held to the interface specification's
// recovery bound of one data-stage cycle per entry.
static int run_miss_recovery(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x1700000ULL);
  const int offered = static_cast<int>(cfg.num("offered_pairs", 1080));
  const int slack = static_cast<int>(cfg.num("drain_slack", 12));
  const int min_entries = static_cast<int>(cfg.num("min_entries", 512));
  const int x0 = 10;
  int index = 0;
  bench.set_filter_mode(1);
  std::vector<Pair> warm;
  for (int i = 0; i < 64; i++) warm.push_back(one_tile_pair(bench, src, x0 + i % 16, 2 + i / 16, index++));
  for (const Pair& p : warm) bench.offer(p);
  bench.run_until_idle();
  const uint64_t warm_windows = bench.windows_;

  bench.set_filter_mode(2);
  std::vector<Pair> missed;
  for (int i = 0; i < offered; i++) missed.push_back(one_tile_pair(bench, src, x0 + i % 16, 2 + (i / 16) % 4, index++));
  offer_line(bench, missed, 0);
  uint64_t seen = bench.accepted_;
  for (int quiet = 0; quiet < 200 || bench.cycle_ < 5000;) {
    bench.step();
    quiet = (bench.accepted_ == seen) ? quiet + 1 : 0;
    seen = bench.accepted_;
  }

  // Deadline of line 0 now, line 1 free and due one release time later
  const uint64_t release = bench.cycle_;
  bench.set_line_buffer(0, release);
  bench.set_drop_late(true);
  const uint64_t in_cache = bench.outstanding_pairs();
  std::vector<Pair> next;
  for (int i = 0; i < 256; i++) next.push_back(one_tile_pair(bench, src, x0 + i % 16, 2 + (i / 16) % 4, index++));
  offer_line(bench, next, 1);
  bench.set_filter_mode(1);
  bench.step();
  const uint64_t served_missed = static_cast<uint64_t>(offered) - bench.dropped_pairs_;
  while (bench.windows_ < warm_windows + served_missed) bench.step();
  const uint64_t lost = bench.cycle_ - release;
  bench.run_until_idle();
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  // The filter was blocked from the first pair of line 0, so every served pair
  // of it leaves after the release
  std::printf("%s: %llu entries of the missed line in the cache at its deadline, %llu pairs of it served and %llu "
              "dropped; line 1 lost %llu cycles (bound %llu)\n",
              name.c_str(), static_cast<unsigned long long>(in_cache), static_cast<unsigned long long>(served_missed),
              static_cast<unsigned long long>(bench.dropped_pairs_), static_cast<unsigned long long>(lost),
              static_cast<unsigned long long>(served_missed + slack));
  int rc = 0;
  if (in_cache < static_cast<uint64_t>(min_entries) || bench.dropped_pairs_ == 0) {
    std::printf("FAIL: the case did not arise: %llu entries in the cache at the deadline, %llu pairs dropped\n",
                static_cast<unsigned long long>(in_cache), static_cast<unsigned long long>(bench.dropped_pairs_));
    rc = 1;
  }
  if (lost > served_missed + static_cast<uint64_t>(slack)) {
    std::printf("FAIL: the missed line's entries took %llu cycles from the next line\n",
                static_cast<unsigned long long>(lost));
    rc = 1;
  }
  return rc;
}

// -----------------------------------------------------------------------------
// Counterexamples of the protocol models, as directed cases
// -----------------------------------------------------------------------------
// Pair whose channel c reads the 2x2 tiles from (qx, qy) when quad bit c is
// set, and inside tile (qx, qy) otherwise
static Pair quad_pair(Bench& bench, const Source& src, const int qx[3], const int qy[3], int quad, int index) {
  Pair p = tile_pair(bench, src, qx, qy, index);
  for (int c = 0; c < 3; c++) {
    if (!((quad >> c) & 1)) continue;
    for (int pixel = 0; pixel < 2; pixel++) {
      const int f = 3 * pixel + c;
      p.cu[f] = (4 * qx[c] + 3 + pixel) * 256 + bench.irange(0, 255);
      p.cv[f] = (4 * qy[c] + 3) * 256 + bench.irange(0, 255);
    }
  }
  return p;
}

static uint64_t first_done(const Bench& bench, uint64_t line_addr) {
  uint64_t done = UINT64_MAX;
  for (const FillDone& d : bench.done_log()) {
    if (d.line_addr == line_addr) done = std::min(done, d.done);
  }
  return done;
}

static uint64_t first_request_after(const Bench& bench, uint64_t line_addr, uint64_t from) {
  for (const auto& r : bench.request_log()) {
    if (r.line_addr == line_addr && r.cycle >= from) return r.cycle;
  }
  return UINT64_MAX;
}

struct Verdict {
  bool failed = false;
  void expect(bool ok, const std::string& what) {
    if (!ok) {
      std::printf("FAIL: %s\n", what.c_str());
      failed = true;
    }
  }
};

static int finish_case(Bench& bench, const std::string& name, const Verdict& v) {
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(std::max<uint64_t>(bench.accepted_, 1)));
  return v.failed ? 1 : 0;
}

// CE-1: back-to-back flips through new buffers that read the same 1,024
// tiles, one in every set of every bank, so each recycled number still names
// valid lines under the same line tags in every set. The flip band is offered
// a few cycles after the arming, during the scrub. No fill of the new buffer,
// demand or probe, may be requested before the 256 cycles that the scrub takes
// at least, and every tile must be fetched for the new buffer.
static int run_ce1_scrub(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  const int max_gap = static_cast<int>(cfg.num("max_gap", 8));
  const int flip_probes = static_cast<int>(cfg.num("flip_probes", 24));
  const int numbers = 4;
  const uint64_t span = 0x100000ULL;
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  std::vector<std::pair<int, int>> region;
  for (int ty = 0; ty < 32; ty++) {
    for (int tx = 0; tx < 32; tx++) region.push_back({tx, ty});
  }
  auto offer_region = [&](const Source& src, int band) {
    std::vector<std::pair<int, int>> order = region;
    std::shuffle(order.begin(), order.end(), bench.rng());
    for (size_t i = 0; i < order.size(); i++) {
      Pair p = one_tile_pair(bench, src, order[i].first, order[i].second, index++);
      bench.offer(at_line(p, 16 * band + static_cast<int>(i / 64), static_cast<int>(2 * (i % 64)), i % 64 == 63));
    }
  };
  offer_region(make_source(cfg, 0x2000000ULL), 0);
  bench.run_until_idle();
  int recycled_rounds = 0;
  for (int r = 1; r < rounds; r++) {
    const Source next = make_source(cfg, 0x2000000ULL + span * static_cast<uint64_t>(r));
    bench.arm_flip(next, r);
    const uint64_t armed = bench.cycle_;
    for (int i = 0; i < flip_probes; i++) {
      const auto& t = region[static_cast<size_t>(bench.irange(0, static_cast<int>(region.size()) - 1))];
      bench.probe(tile_probe(t.first, t.second, true, true));
    }
    const int gap = bench.irange(1, max_gap);
    for (int i = 0; i < gap; i++) bench.step();
    bench.disarm_flip();
    bench.clear_probes();
    bench.unpin_after_line(16 * r);
    offer_region(next, r);
    bench.run_until_idle();
    uint64_t first = UINT64_MAX;
    for (const auto& q : bench.request_log()) {
      if (q.cycle >= armed && q.line_addr >= next.base && q.line_addr < next.base + span) {
        first = std::min(first, q.cycle);
      }
    }
    int fetched = 0;
    for (const auto& t : region) fetched += bench.fills_of(tile_line(next, t.first, t.second)) == 1 ? 1 : 0;
    // Every number has been used once the fifth buffer is armed
    const bool recycled = r + 1 > numbers;
    std::printf("%s: round %d: flip band offered %d cycles after the arming, first fill of the new buffer %llu "
                "cycles after it, %d of %zu tiles fetched once%s\n",
                name.c_str(), r, gap, static_cast<unsigned long long>(first - armed), fetched, region.size(),
                recycled ? " (recycled number)" : "");
    if (recycled) {
      recycled_rounds++;
      v.expect(first >= armed + static_cast<uint64_t>(kSets),
               "round " + std::to_string(r) + ": a lookup under a recycled number was made before its scrub could end");
    }
    v.expect(fetched == static_cast<int>(region.size()),
             "round " + std::to_string(r) + ": a tile of the new buffer was not fetched exactly once");
  }
  v.expect(recycled_rounds > 0, "no round recycled a number");
  return finish_case(bench, name, v);
}

// CE-2: a probe of tile B whose fill is slow, followed at once by a pair that
// reads B, with the data stage idle. The pair must hit the probe's line, wait
// for its fill and read B.
static int run_ce2_slow_probe(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x2800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  const int hold = static_cast<int>(cfg.num("hold_latency", 1000));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  bench.offer(at_line(one_tile_pair(bench, src, 1, 1, index++), 0, 0, true));
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const int bx = 10 + 3 * r;
    const int by = 20 + (r & 3);
    const uint64_t b = tile_line(src, bx, by);
    bench.hold_fill(b, hold);
    bench.probe(tile_probe(bx, by, false, false));
    while (bench.probes_pending() != 0) bench.step();
    // Odd rounds: the pair reads B with one channel and a resident tile with
    // the others
    const int px[3] = {bx, (r & 1) ? 1 : bx, bx};
    const int py[3] = {by, (r & 1) ? 1 : by, by};
    const uint64_t id = bench.offer(at_line(tile_pair(bench, src, px, py, index++), 1 + r, 0, true));
    bench.run_until_idle();
    const uint64_t done = first_done(bench, b);
    std::printf("%s: round %d: B fetched %llu times, fill back at %llu, pair accepted at %llu, left at %llu\n",
                name.c_str(), r, static_cast<unsigned long long>(bench.fills_of(b)),
                static_cast<unsigned long long>(done), static_cast<unsigned long long>(bench.accepted_at(id)),
                static_cast<unsigned long long>(bench.left_at(id)));
    v.expect(bench.fills_of(b) == 1, "round " + std::to_string(r) + ": the pair did not hit the probe's line");
    v.expect(bench.left_at(id) > done, "round " + std::to_string(r) + ": the pair left before the probe's fill");
  }
  return finish_case(bench, name, v);
}

// CE-3: the data stage held while more than 64 misses are made, so read IDs
// are reused while their lines wait in fill slots. Allocation may wait only
// when every slot is held (less the probes' reserve in rounds with probes),
// and every line must be read intact after the release.
static int run_ce3_hold_misses(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x2c00000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const int hold_cycles = static_cast<int>(cfg.num("hold_cycles", 2500));
  std::istringstream list(cfg.str("misses", "150 250"));
  std::vector<int> miss_counts;
  for (int m; list >> m;) miss_counts.push_back(m);
  const int probes = static_cast<int>(cfg.num("probes", 40));
  const int reserve = static_cast<int>(cfg.num("probe_slot_reserve", 2));
  Verdict v;
  int index = 0;
  bench.set_filter_mode(1);
  bench.offer(at_line(one_tile_pair(bench, src, 0, 0, index++), 0, 0, true));
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const int misses = miss_counts[static_cast<size_t>(r) % miss_counts.size()];
    const bool with_probes = (r & 1) != 0;
    const int row0 = 4 + 40 * r;
    std::vector<std::pair<int, int>> tiles;
    for (int i = 0; i < misses; i++) tiles.push_back({i % 200, row0 + 2 * (i / 200)});
    std::vector<std::pair<int, int>> probed;
    if (with_probes) {
      for (int i = 0; i < probes; i++) probed.push_back({i, row0 + 30});
    }
    bench.set_filter_mode(2);
    const uint64_t fills0 = bench.fills_requested_;
    bench.slot_wait_min_busy_ = UINT32_MAX;
    const uint64_t wait0 = bench.slot_wait_cycles_;
    uint32_t peak = 0;
    for (size_t i = 0; i < tiles.size(); i++) {
      bench.offer(at_line(one_tile_pair(bench, src, tiles[i].first, tiles[i].second, index++), 1 + 2 * r,
                          static_cast<int>(2 * (i % 1000)), false));
    }
    for (const auto& t : probed) bench.probe(tile_probe(t.first, t.second, false, false));
    for (int i = 0; i < hold_cycles; i++) {
      bench.step();
      peak = std::max(peak, bench.slot_busy());
    }
    const uint64_t hold_fills = bench.fills_requested_ - fills0;
    const uint64_t hold_waits = bench.slot_wait_cycles_ - wait0;
    const uint32_t min_busy = bench.slot_wait_min_busy_;
    bench.set_filter_mode(1);
    bench.offer(at_line(one_tile_pair(bench, src, 0, 0, index++), 1 + 2 * r, 1998, true));
    bench.run_until_idle();
    // Every line again: all of them must hit and read intact
    const uint64_t fills1 = bench.fills_requested_;
    std::vector<Pair> again;
    for (const auto& t : tiles) again.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
    for (const auto& t : probed) again.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
    for (size_t i = 0; i < again.size(); i++) {
      bench.offer(at_line(again[i], 2 + 2 * r, static_cast<int>(2 * (i % 1000)), i + 1 == again.size()));
    }
    bench.run_until_idle();
    const uint64_t refills = bench.fills_requested_ - fills1;
    std::printf("%s: round %d%s: %d misses, %llu fills in the hold, peak slots %u, %llu cycles of slot wait, fewest "
                "slots held in one %u, %llu fills when read again\n",
                name.c_str(), r, with_probes ? " (with probes)" : "", misses,
                static_cast<unsigned long long>(hold_fills), peak, static_cast<unsigned long long>(hold_waits),
                min_busy == UINT32_MAX ? 0 : min_busy, static_cast<unsigned long long>(refills));
    const std::string round = "round " + std::to_string(r) + ": ";
    v.expect(hold_fills > static_cast<uint64_t>(kReadIds), round + "no more fills in the hold than read IDs");
    const int want_peak = std::min(misses + static_cast<int>(probed.size()), kFillSlots);
    // Pairs already in the output pipeline when the filter stopped free their slots
    v.expect(static_cast<int>(peak) >= want_peak - (with_probes ? reserve : 0) - 8, round + "fill slots did not fill");
    if (misses > kFillSlots) v.expect(hold_waits > 0, round + "allocation never waited for a slot");
    const uint32_t floor = static_cast<uint32_t>(kFillSlots - (with_probes ? reserve : 0));
    v.expect(hold_waits == 0 || min_busy >= floor, round + "allocation waited for a slot with slots free");
    v.expect(refills == 0, round + "a line allocated in the hold was lost");
  }
  return finish_case(bench, name, v);
}

// CE-4: after the flip band issues, lookahead probes under the flip buffer's
// number fill the ways of a set that the four flip probes left, so every way
// is pinned. The flip band's first line then misses twice in one request in
// that set: no stall. A second set holds four flip-probed lines and four of
// the old buffer; once the first line has passed, misses of the old buffer
// there must be able to replace the flip-probed lines.
static int run_ce4_pinned_set(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const uint64_t max_stay = static_cast<uint64_t>(cfg.num("max_pair_cycles", 400));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    const Source old_src = make_source(cfg, 0x3000000ULL + 0x200000ULL * static_cast<uint64_t>(r));
    const Source flip = make_source(cfg, 0x3100000ULL + 0x200000ULL * static_cast<uint64_t>(r));
    const int band = 2 * r + 1;
    int sx[24], sy[24], ux[24], uy[24];
    for (int k = 0; k < 24; k++) {
      same_set_tile(4 + 2 * r, 6, k, &sx[k], &sy[k]);
      same_set_tile(5 + 2 * r, 9, k, &ux[k], &uy[k]);
    }
    const std::string round = "round " + std::to_string(r) + ": ";
    std::vector<Pair> warm;
    for (int k = 8; k < 16; k++) {
      warm.push_back(one_tile_pair(bench, old_src, sx[k], sy[k], index++));
      warm.push_back(one_tile_pair(bench, old_src, ux[k], uy[k], index++));
    }
    offer_line(bench, warm, 16 * band - 1);
    bench.run_until_idle();

    bench.arm_flip(flip, band);
    for (int i = 0; i < 4; i++) bench.step();
    for (int k = 0; k < kPinLimit; k++) {
      bench.probe(tile_probe(sx[k], sy[k], true, true));
      bench.probe(tile_probe(ux[k], uy[k], true, true));
    }
    bench.run_until_idle();
    for (int k = 0; k < kPinLimit; k++) {
      v.expect(bench.fills_of(tile_line(flip, sx[k], sy[k])) == 1 && bench.fills_of(tile_line(flip, ux[k], uy[k])) == 1,
               round + "a flip probe made no fill");
    }
    bench.disarm_flip();
    bench.unpin_after_line(16 * band);
    const int line = 16 * band;
    int x = 0;
    // First pair of the band makes the flip buffer the current one
    bench.offer(at_line(one_tile_pair(bench, flip, sx[0], sy[0], index++), line, 2 * x++, false));
    while (bench.pending() != 0) bench.step();
    for (int i = 0; i < 20; i++) bench.step();
    for (int k = 4; k < 8; k++) bench.probe(tile_probe(sx[k], sy[k], false, false));
    while (bench.probes_pending() != 0) bench.step();
    for (int i = 0; i < 200; i++) bench.step();
    int looked_ahead = 0;
    for (int k = 4; k < 8; k++) {
      const bool one = bench.fills_of(tile_line(flip, sx[k], sy[k])) == 1;
      looked_ahead += one ? 1 : 0;
      if (!one) std::printf("%s: round %d: lookahead probe of tile %d made no fill\n", name.c_str(), r, k);
    }
    v.expect(looked_ahead == 4, round + "lookahead probes did not fill the set's other ways");

    // Two misses in the full set in one request
    const int px[3] = {sx[16], sx[17], sx[1]};
    const int py[3] = {sy[16], sy[17], sy[1]};
    const uint64_t id = bench.offer(at_line(tile_pair(bench, flip, px, py, index++), line, 2 * x++, false));
    for (int k = 0; k < kPinLimit; k++) {
      bench.offer(at_line(one_tile_pair(bench, flip, ux[k], uy[k], index++), line, 2 * x++, false));
    }
    bench.offer(at_line(one_tile_pair(bench, flip, sx[2], sy[2], index++), line, 2 * x++, true));
    bench.run_until_idle();
    const uint64_t stay = bench.left_at(id) - bench.accepted_at(id);
    v.expect(stay <= max_stay, round + "the request with two misses in the pinned set took " + std::to_string(stay) +
                                   " cycles");
    v.expect(bench.fills_of(tile_line(flip, sx[16], sy[16])) == 1 && bench.fills_of(tile_line(flip, sx[17], sy[17])) == 1,
             round + "the two misses were not fetched once each");

    // Released: six misses of the old buffer in the second set reach the
    // flip-probed ways, then the flip-probed tiles are read again
    std::vector<Pair> old_misses;
    for (int k = 16; k < 22; k++) old_misses.push_back(one_tile_pair(bench, old_src, ux[k], uy[k], index++));
    offer_line(bench, old_misses, line + 1);
    bench.run_until_idle();
    uint64_t before = 0;
    for (int k = 0; k < kPinLimit; k++) before += bench.fills_of(tile_line(flip, ux[k], uy[k]));
    std::vector<Pair> reread;
    for (int k = 0; k < kPinLimit; k++) reread.push_back(one_tile_pair(bench, flip, ux[k], uy[k], index++));
    offer_line(bench, reread, line + 2);
    bench.run_until_idle();
    uint64_t after = 0;
    for (int k = 0; k < kPinLimit; k++) after += bench.fills_of(tile_line(flip, ux[k], uy[k]));
    std::printf("%s: round %d: %d lookahead lines, two-miss request %llu cycles in the cache, %llu flip-probed lines "
                "of the second set fetched again after the release\n",
                name.c_str(), r, looked_ahead, static_cast<unsigned long long>(stay),
                static_cast<unsigned long long>(after - before));
    v.expect(after > before, round + "the pins were not released after the flip band's first line");
  }
  return finish_case(bench, name, v);
}

// CE-6: a pair that hits tile A in the way the set's pointer names and
// misses in four banks waits in the tag stage for read IDs, most of them held
// by slow fills. Probes of other tiles of A's set run during the wait. No
// probe may take A's way, the pair must read A and B, and A must not be
// fetched again for it. A round shows the case when a probe fill of the set
// is requested while the pair waits.
static int run_ce6_waiting_pair(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x3800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 10));
  const int hold = static_cast<int>(cfg.num("hold_latency", 800));
  const int settle = static_cast<int>(cfg.num("settle_cycles", 50));
  const int min_shown = static_cast<int>(cfg.num("min_rounds_shown", 1));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  int shown = 0;
  for (int r = 0; r < rounds; r++) {
    int tx[16], ty[16];
    for (int k = 0; k < 16; k++) same_set_tile(2 + 2 * (r % 8), 4 + 2 * (r / 8), k, &tx[k], &ty[k]);
    const std::string round = "round " + std::to_string(r) + ": ";
    for (int k = 0; k < kWays; k++) {
      bench.offer(one_tile_pair(bench, src, tx[k], ty[k], index++));
      bench.run_until_idle();
    }
    // Slow fills hold most read IDs. Each round takes rows of its own, so
    // that none of these tiles is still resident from an earlier round.
    const int busy = kReadIds - 2 - (r % 4);
    const int rows = (kReadIds + 31) / 32;
    for (int i = 0; i < busy; i++) {
      const int cx = 600 + 2 * (i % 32) + 1;
      const int cy = 300 + 2 * rows * r + 2 * (i / 32);
      bench.hold_fill(tile_line(src, cx, cy), hold + i);
      bench.offer(one_tile_pair(bench, src, cx, cy, index++));
    }
    const uint64_t limit = bench.cycle_ + static_cast<uint64_t>(hold);
    while (bench.pending() != 0 || bench.rid_busy() < static_cast<uint32_t>(busy)) {
      if (bench.cycle_ >= limit) bench.fail("test error: " + std::to_string(busy) + " read IDs never busy");
      bench.step();
    }
    const uint64_t a = tile_line(src, tx[0], ty[0]);
    const uint64_t a_fills = bench.fills_of(a);
    const int px[3] = {tx[0], tx[8], tx[0]};
    const int py[3] = {ty[0], ty[8], ty[0]};
    const uint64_t id = bench.offer(quad_pair(bench, src, px, py, 2, index++));
    while (bench.pending() != 0) bench.step();
    for (int i = 0; i < settle; i++) bench.step();
    const uint64_t wait_from = bench.cycle_;
    for (int k = 9; k < 13; k++) bench.probe(tile_probe(tx[k], ty[k], false, false));
    bench.run_until_idle();
    // The pair allocates what read IDs allow and stays in the tag stage
    // until its last miss has one, so it waits up to its last fill request
    const uint64_t own = first_request_after(bench, tile_line(src, tx[8], ty[8]), bench.accepted_at(id));
    uint64_t own_last = own;
    for (int q = 1; q < 4; q++) {
      own_last = std::max(own_last, first_request_after(bench, tile_line(src, tx[8] + (q & 1), ty[8] + (q >> 1)),
                                                        bench.accepted_at(id)));
    }
    uint64_t probe_first = UINT64_MAX;
    for (int k = 9; k < 13; k++) {
      probe_first = std::min(probe_first, first_request_after(bench, tile_line(src, tx[k], ty[k]), wait_from));
    }
    const bool during = probe_first != UINT64_MAX && own_last != UINT64_MAX && probe_first < own_last;
    if (during) shown++;
    std::printf("%s: round %d: %d read IDs held, pair accepted at %llu, its fill of B at %llu and its last fill at "
                "%llu, first probe fill of the set at %llu, probe fill while it waited: %s\n",
                name.c_str(), r, busy, static_cast<unsigned long long>(bench.accepted_at(id)),
                static_cast<unsigned long long>(own), static_cast<unsigned long long>(own_last),
                static_cast<unsigned long long>(probe_first), during ? "yes" : "no");
    v.expect(own_last != UINT64_MAX && own_last >= wait_from || !during, round + "test error: the pair did not wait");
    v.expect(bench.fills_of(a) == a_fills, round + "tile A was fetched again for the waiting pair");
  }
  std::printf("%s: %d of %d rounds made a probe fill of the set while the pair waited\n", name.c_str(), shown, rounds);
  v.expect(shown >= min_shown, "the case did not arise: no probe allocated in the set while the pair waited");
  return finish_case(bench, name, v);
}

// CE-7: a probe of tile C with a late fill, seven more probes of C's set
// that bring the set's pointer round to C's way, then the pair at their mark
// reallocates C's way while C's line waits. The pair must read its own tile,
// and C is fetched again when read later.
static int run_ce7_probe_realloc(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x3c00000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  const int hold = static_cast<int>(cfg.num("hold_latency", 1200));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    int tx[17], ty[17];
    for (int k = 0; k < 17; k++) same_set_tile(3 + 2 * (r % 8), 5 + 2 * (r / 8), k, &tx[k], &ty[k]);
    const std::string round = "round " + std::to_string(r) + ": ";
    for (int k = 0; k < kWays; k++) {
      bench.offer(one_tile_pair(bench, src, tx[k], ty[k], index++));
      bench.run_until_idle();
    }
    const uint64_t c = tile_line(src, tx[8], ty[8]);
    const uint64_t x = tile_line(src, tx[16], ty[16]);
    bench.hold_fill(c, hold);
    for (int k = 8; k < 16; k++) bench.probe(tile_probe(tx[k], ty[k], false, false));
    while (bench.probes_pending() != 0) bench.step();
    for (int i = 0; i < 4; i++) bench.step();
    const int qx[3] = {tx[9], tx[16], tx[9]};
    const int qy[3] = {ty[9], ty[16], ty[9]};
    const uint64_t q = bench.offer(tile_pair(bench, src, qx, qy, index++));
    for (int k = 10; k < 16; k++) bench.offer(one_tile_pair(bench, src, tx[k], ty[k], index++));
    bench.offer(one_tile_pair(bench, src, tx[16], ty[16], index++));
    bench.offer(one_tile_pair(bench, src, tx[8], ty[8], index++));
    bench.run_until_idle();
    const uint64_t x_req = first_request_after(bench, x, 0);
    const uint64_t c_done = first_done(bench, c);
    int probed_once = 0;
    for (int k = 9; k < 16; k++) probed_once += bench.fills_of(tile_line(src, tx[k], ty[k])) == 1 ? 1 : 0;
    std::printf("%s: round %d: X requested at %llu, C's first fill back at %llu, C fetched %llu times, pair at the "
                "mark left at %llu\n",
                name.c_str(), r, static_cast<unsigned long long>(x_req), static_cast<unsigned long long>(c_done),
                static_cast<unsigned long long>(bench.fills_of(c)), static_cast<unsigned long long>(bench.left_at(q)));
    v.expect(probed_once == 7, round + "a probed tile was not fetched exactly once");
    v.expect(bench.fills_of(x) == 1, round + "the reallocating tile was not fetched exactly once");
    v.expect(bench.fills_of(c) == 2 && x_req < c_done,
             round + "the case did not arise: C's way was not reallocated while its line waited");
  }
  return finish_case(bench, name, v);
}

// CE-8: a miss on one tile followed by pairs on that tile at one per clock
// with the filter always ready, so every read meets the line's writes still
// queued. Every read must return the tile.
static int run_ce8_queue_read(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x4000000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 10));
  const int run = static_cast<int>(cfg.num("stream_pairs", 60));
  const int slack = static_cast<int>(cfg.num("stream_slack", 2));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    const int bank = r % 4;
    const int tx = 20 + 2 * r + (bank & 1);
    const int ty = 30 + ((bank >> 1) & 1);
    const int mx = tx + 8;
    const int my = ty + 4;
    // Odd rounds: the missing pair reads the tile with one channel and a
    // resident tile of the same bank with the others
    bench.offer(one_tile_pair(bench, src, mx, my, index++));
    bench.run_until_idle();
    const int px[3] = {tx, (r & 1) ? mx : tx, (r & 1) ? mx : tx};
    const int py[3] = {ty, (r & 1) ? my : ty, (r & 1) ? my : ty};
    std::vector<uint64_t> ids;
    ids.push_back(bench.offer(tile_pair(bench, src, px, py, index++)));
    for (int i = 0; i < run; i++) ids.push_back(bench.offer(one_tile_pair(bench, src, tx, ty, index++)));
    for (int i = 0; i < 4; i++) bench.offer(one_tile_pair(bench, src, tx ^ 1, ty, index++));
    for (int i = 0; i < 10; i++) bench.offer(one_tile_pair(bench, src, tx, ty, index++));
    bench.run_until_idle();
    const uint64_t span = bench.left_at(ids.back()) - bench.left_at(ids.front());
    std::printf("%s: round %d: %d pairs after the miss left in %llu cycles\n", name.c_str(), r, run,
                static_cast<unsigned long long>(span));
    v.expect(bench.fills_of(tile_line(src, tx, ty)) == 1, "round " + std::to_string(r) + ": the tile was fetched again");
    v.expect(span <= static_cast<uint64_t>(run + slack),
             "round " + std::to_string(r) + ": the case did not arise: pairs after the miss were not served back to back");
  }
  return finish_case(bench, name, v);
}

// CE-9: a set with seven ways pinned by the flip buffer (four flip probes and
// three misses of the flip band's first line), so old-buffer misses in it all
// take the one unpinned way. Pair P1 misses B there while its other channels
// read other lines of the bank, so B's writes wait; pair P2, right behind,
// misses C and reallocates B's way. Both fills are complete before they are
// served, with the filter ready every cycle or every other cycle. Each pair
// must read its own tile, and a later read of C must return C.
static int run_ce9_requeue(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const uint64_t max_gap = static_cast<uint64_t>(cfg.num("max_serve_gap", 2));
  Verdict v;
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    const Source old_src = make_source(cfg, 0x4400000ULL + 0x200000ULL * static_cast<uint64_t>(r));
    const Source flip = make_source(cfg, 0x4500000ULL + 0x200000ULL * static_cast<uint64_t>(r));
    const int band = 2 * r + 1;
    const int line = 16 * band;
    int sx[18], sy[18];
    for (int k = 0; k < 18; k++) same_set_tile(6 + 2 * r, 8, k, &sx[k], &sy[k]);
    const int mx = 40 + 2 * r, my = 60, nx = 44 + 2 * r, ny = 62;
    const std::string round = "round " + std::to_string(r) + ": ";
    bench.set_filter_mode(1);
    std::vector<Pair> warm;
    warm.push_back(one_tile_pair(bench, old_src, mx, my, index++));
    warm.push_back(one_tile_pair(bench, old_src, nx, ny, index++));
    pin_flip_set(bench, warm, old_src, flip, band, sx, sy, index);
    int x = 0;
    {
      const int px[3] = {sx[4], sx[5], sx[6]};
      const int py[3] = {sy[4], sy[5], sy[6]};
      bench.offer(at_line(tile_pair(bench, flip, px, py, index++), line, 2 * x++, false));
    }
    bench.run_until_idle();
    // P1 and P2 behind a blocked filter until both fills are in
    bench.set_filter_mode(2);
    const uint64_t b = tile_line(old_src, sx[16], sy[16]);
    const uint64_t c = tile_line(old_src, sx[17], sy[17]);
    const int p1x[3] = {sx[16], mx, nx};
    const int p1y[3] = {sy[16], my, ny};
    const int p2x[3] = {sx[17], nx, mx};
    const int p2y[3] = {sy[17], ny, my};
    // Another pair first holds the output
    bench.offer(at_line(one_tile_pair(bench, old_src, mx, my, index++), line, 2 * x++, false));
    const uint64_t p1 = bench.offer(at_line(tile_pair(bench, old_src, p1x, p1y, index++), line, 2 * x++, false));
    const uint64_t p2 = bench.offer(at_line(tile_pair(bench, old_src, p2x, p2y, index++), line, 2 * x++, false));
    while (bench.pending() != 0) bench.step();
    for (int i = 0; i < 300; i++) bench.step();
    const bool filled = !bench.fill_outstanding(b) && !bench.fill_outstanding(c) && bench.fills_of(b) == 1 &&
                        bench.fills_of(c) == 1;
    bench.set_filter_mode((r & 1) ? 3 : 1);
    for (int i = 0; i < 3; i++) bench.offer(at_line(one_tile_pair(bench, old_src, sx[17], sy[17], index++), line, 2 * x++, false));
    // The flip band's lines are still resident: the old-buffer misses took the unpinned way
    for (int k = 0; k < 7; k++) bench.offer(at_line(one_tile_pair(bench, flip, sx[k], sy[k], index++), line, 2 * x++, k == 6));
    bench.run_until_idle();
    int pinned_kept = 0;
    for (int k = 0; k < 7; k++) pinned_kept += bench.fills_of(tile_line(flip, sx[k], sy[k])) == 1 ? 1 : 0;
    bench.set_filter_mode(1);
    bench.offer(at_line(one_tile_pair(bench, old_src, sx[16], sy[16], index++), line + 1, 0, true));
    bench.run_until_idle();
    const uint64_t gap = bench.left_at(p2) - bench.left_at(p1);
    std::printf("%s: round %d: P2 left %llu cycles after P1, B fetched %llu times, %d of 7 pinned lines kept\n",
                name.c_str(), r, static_cast<unsigned long long>(gap), static_cast<unsigned long long>(bench.fills_of(b)),
                pinned_kept);
    v.expect(filled, round + "test error: B and C were not both filled before the release");
    v.expect(pinned_kept == 7, round + "an old-buffer miss took a pinned way while an unpinned way was left");
    v.expect(bench.fills_of(b) == 2, round + "the case did not arise: C did not take B's way");
    v.expect(gap <= ((r & 1) ? 2 * max_gap : max_gap), round + "the case did not arise: P2 was not served right after P1");
  }
  return finish_case(bench, name, v);
}

// CE-10: six ways of a set hold flip-buffer lines before the flip band's
// first line has passed (four flip probes, two misses of that line), and an
// old-buffer request hits the other two ways with two channels and misses in
// the set with the third. The miss must take a pinned way without a stall.
static int run_ce10_six_pinned(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const uint64_t max_stay = static_cast<uint64_t>(cfg.num("max_pair_cycles", 400));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    const Source old_src = make_source(cfg, 0x4800000ULL + 0x200000ULL * static_cast<uint64_t>(r));
    const Source flip = make_source(cfg, 0x4900000ULL + 0x200000ULL * static_cast<uint64_t>(r));
    const int band = 2 * r + 1;
    const int line = 16 * band;
    int sx[17], sy[17];
    for (int k = 0; k < 17; k++) same_set_tile(7 + 2 * r, 3, k, &sx[k], &sy[k]);
    const std::string round = "round " + std::to_string(r) + ": ";
    pin_flip_set(bench, {}, old_src, flip, band, sx, sy, index);
    int x = 0;
    {
      const int px[3] = {sx[4], sx[5], sx[0]};
      const int py[3] = {sy[4], sy[5], sy[0]};
      bench.offer(at_line(tile_pair(bench, flip, px, py, index++), line, 2 * x++, false));
    }
    bench.run_until_idle();
    const uint64_t old14 = bench.fills_of(tile_line(old_src, sx[14], sy[14]));
    const uint64_t old15 = bench.fills_of(tile_line(old_src, sx[15], sy[15]));
    const int rx[3] = {sx[14], sx[15], sx[16]};
    const int ry[3] = {sy[14], sy[15], sy[16]};
    const uint64_t id = bench.offer(at_line(tile_pair(bench, old_src, rx, ry, index++), line, 2 * x++, false));
    bench.run_until_idle();
    const uint64_t stay = bench.left_at(id) - bench.accepted_at(id);
    uint64_t flip_before = 0;
    for (int k = 0; k < 6; k++) flip_before += bench.fills_of(tile_line(flip, sx[k], sy[k]));
    bench.offer(at_line(one_tile_pair(bench, old_src, sx[14], sy[14], index++), line, 2 * x++, false));
    bench.offer(at_line(one_tile_pair(bench, old_src, sx[15], sy[15], index++), line, 2 * x++, false));
    bench.run_until_idle();
    const bool hits_kept = bench.fills_of(tile_line(old_src, sx[14], sy[14])) == old14 &&
                           bench.fills_of(tile_line(old_src, sx[15], sy[15])) == old15;
    for (int k = 0; k < 6; k++) {
      bench.offer(at_line(one_tile_pair(bench, flip, sx[k], sy[k], index++), line, 2 * x++, k == 5));
    }
    bench.run_until_idle();
    uint64_t flip_after = 0;
    for (int k = 0; k < 6; k++) flip_after += bench.fills_of(tile_line(flip, sx[k], sy[k]));
    std::printf("%s: round %d: request %llu cycles in the cache, %llu flip lines fetched again\n", name.c_str(), r,
                static_cast<unsigned long long>(stay), static_cast<unsigned long long>(flip_after - flip_before));
    v.expect(stay <= max_stay, round + "the request waited " + std::to_string(stay) + " cycles");
    v.expect(hits_kept, round + "the miss replaced a way that the request hit");
    v.expect(flip_before == 6, round + "test error: the six flip lines were not fetched once each");
    v.expect(flip_after > flip_before, round + "the miss did not take a pinned way");
  }
  return finish_case(bench, name, v);
}

// Deferred probe lines: many idle-cycle probes whose fills are slow, then at
// once a stream of hits on other sets, which must not wait for those fills,
// then pairs that read the probed tiles and must hit their lines.
static int run_deferred_probes(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x4c00000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const int probes = static_cast<int>(cfg.num("probes", 48));
  const int hold_min = static_cast<int>(cfg.num("hold_min", 1000));
  const int hold_max = static_cast<int>(cfg.num("hold_max", 1500));
  const int stream = static_cast<int>(cfg.num("stream_pairs", 256));
  const double limit = cfg.num("max_clocks_per_pair", 1.15);
  const int slack = static_cast<int>(cfg.num("stream_slack", 30));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  // Hits: tiles 0 to 15 in both directions, sets {0..7, 0..7}
  std::vector<std::pair<int, int>> hits;
  for (int ty = 0; ty < 16; ty++) {
    for (int tx = 0; tx < 16; tx++) hits.push_back({tx, ty});
  }
  std::vector<Pair> warm;
  for (const auto& t : hits) warm.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
  offer_line(bench, warm, 0);
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    // Probed tiles: columns 16 to 31, rows 16 to 31 moved by 32 r, sets {8..15, 8..15}
    std::vector<std::pair<int, int>> probed;
    for (int i = 0; i < probes; i++) probed.push_back({16 + i % 16, 16 + 32 * r + i / 16});
    for (const auto& t : probed) {
      bench.hold_fill(tile_line(src, t.first, t.second), bench.irange(hold_min, hold_max));
      bench.probe(tile_probe(t.first, t.second, false, false));
    }
    while (bench.probes_pending() != 0) bench.step();
    const uint64_t start = bench.cycle_;
    std::vector<uint64_t> ids;
    for (int i = 0; i < stream; i++) {
      const auto& t = hits[static_cast<size_t>(bench.irange(0, static_cast<int>(hits.size()) - 1))];
      ids.push_back(bench.offer(at_line(one_tile_pair(bench, src, t.first, t.second, index++), 1 + 2 * r,
                                        2 * i, false)));
    }
    std::vector<uint64_t> used;
    for (const auto& t : probed) {
      used.push_back(bench.offer(at_line(one_tile_pair(bench, src, t.first, t.second, index++), 1 + 2 * r,
                                         static_cast<int>(2 * used.size() + 2 * stream),
                                         used.size() + 1 == probed.size())));
    }
    bench.run_until_idle();
    uint64_t probe_first_done = UINT64_MAX;
    int fetched_once = 0;
    for (const auto& t : probed) {
      const uint64_t line = tile_line(src, t.first, t.second);
      probe_first_done = std::min(probe_first_done, first_done(bench, line));
      fetched_once += bench.fills_of(line) == 1 ? 1 : 0;
    }
    const uint64_t stream_end = bench.left_at(ids.back());
    const double cpp = static_cast<double>(stream_end - start) / static_cast<double>(stream);
    std::printf("%s: round %d: %d probe lines, %d hits served in %llu cycles (%.3f per pair), first probe fill back "
                "%llu cycles after the stream began, %d probed tiles fetched once\n",
                name.c_str(), r, probes, stream, static_cast<unsigned long long>(stream_end - start), cpp,
                static_cast<unsigned long long>(probe_first_done - start), fetched_once);
    const std::string round = "round " + std::to_string(r) + ": ";
    v.expect(stream_end - start <= static_cast<uint64_t>(limit * stream) + static_cast<uint64_t>(slack),
             round + "pairs that read no probed tile waited for the probe fills");
    v.expect(fetched_once == probes, round + "a probed tile was not fetched exactly once");
    v.expect(stream_end < probe_first_done, round + "the hits were not all served before the first probe fill returned");
    bool held = true;
    for (const FillDone& d : bench.done_log()) {
      for (const auto& t : probed) {
        if (d.line_addr == tile_line(src, t.first, t.second) && d.done < d.issued + static_cast<uint64_t>(hold_min)) {
          held = false;
        }
      }
    }
    v.expect(held, round + "test error: probe fills were not held");
  }
  return finish_case(bench, name, v);
}

// A withdrawn buffer armed again after the renderer has written a new image
// into it. The rounds come back to buffer A in turn by a flip after B, a flip
// after B and C with C armed while pairs of A are still in the cache, a flip
// taken at band 0 of the next frame with its rollover, a raster start after B,
// and a raster start on A itself after a stop. Every tile of the new image
// must be fetched again and every texel read must be the new one.
static int run_flip_rearm(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 10));
  const int region_x = static_cast<int>(cfg.num("region_x", 16));
  const int region_y = static_cast<int>(cfg.num("region_y", 8));
  const int flip_probes = static_cast<int>(cfg.num("flip_probes", 24));
  const int per_line = 32;
  const int x0 = 8;
  const int y0 = 6;
  const Source a = make_source(cfg, 0x5000000ULL);
  const Source b = make_source(cfg, 0x5200000ULL);
  const Source c = make_source(cfg, 0x5400000ULL);
  const char* const ways[] = {"flip after B", "flip after B and C", "flip at the rollover", "raster start after B",
                              "raster start on A"};
  Verdict v;
  bench.set_filter_mode(0);
  int index = 0;
  int band = 0;
  int frame = 0;
  uint64_t last_id = 0;
  uint64_t first_id = 0;
  auto region_line = [&](const Source& src, int i) { return tile_line(src, x0 + i % region_x, y0 + i / region_x); };

  // First line of the next band over the region
  auto offer_band = [&](const Source& src) {
    const int tiles = region_x * region_y;
    for (int i = 0; i < tiles; i++) {
      Pair p = one_tile_pair(bench, src, x0 + i % region_x, y0 + i / region_x, index++);
      p = at_line(p, 16 * band + i / per_line, 2 * (i % per_line), i % per_line == per_line - 1 || i == tiles - 1);
      p.frame_tag = static_cast<uint32_t>(frame & 3);
      last_id = bench.offer(p);
      if (i == 0) first_id = last_id;
    }
    band++;
  };

  // Flip probes into the region while the flip is armed
  auto probe_region = [&](bool next_buffer, int probe_frame) {
    for (int k = 0; k < flip_probes; k++) {
      Probe p = tile_probe(x0 + bench.irange(0, region_x - 1), y0 + bench.irange(0, region_y - 1), next_buffer,
                           next_buffer);
      p.frame = probe_frame;
      bench.probe(p);
    }
    for (int i = 0; i < 3000 && bench.probes_pending() != 0; i++) bench.step();
    bench.clear_probes();
    for (int i = 0; i < 3000 && bench.probes_pending() != 0; i++) bench.step();
    if (bench.probes_pending() != 0) bench.fail("test error: a flip probe was never taken");
  };

  // A flip taken at the next band boundary
  auto flip_to = [&](const Source& src) {
    bench.arm_flip(src, band);
    for (int i = 0; i < 4; i++) bench.step();
    probe_region(true, -1);
    bench.disarm_flip();
    bench.unpin_after_line(16 * band);
  };

  offer_band(a);
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const int way = r % 5;
    const std::string round = "round " + std::to_string(r) + " (" + ways[way] + "): ";

    // A is withdrawn
    if (way == 1) {
      // C is armed while B's band waits behind A's last line in the cache
      bench.set_filter_mode(2);
      offer_band(a);
      const uint64_t a_last = last_id;
      bench.arm_flip(b, band);
      for (int i = 0; i < 4; i++) bench.step();
      bench.disarm_flip();
      offer_band(b);
      const uint64_t b_first = first_id;
      for (int i = 0; i < 3000 && bench.accepted_at(b_first) == UINT64_MAX; i++) bench.step();
      v.expect(bench.accepted_at(b_first) != UINT64_MAX && bench.left_at(a_last) == UINT64_MAX,
               round + "test error: C was not armed with A still in the cache");
      bench.arm_flip(c, band);
      for (int i = 0; i < 4; i++) bench.step();
      bench.set_filter_mode(0);
      probe_region(true, -1);
      bench.disarm_flip();
      bench.unpin_after_line(16 * band);
      offer_band(c);
    } else if (way != 4) {
      flip_to(b);
      offer_band(b);
    }
    bench.run_until_idle();

    // The renderer writes A again
    bench.rewrite_buffer(a);
    std::vector<uint64_t> before;
    for (int i = 0; i < region_x * region_y; i++) before.push_back(bench.fills_of(region_line(a, i)));
    const uint64_t mismatches0 = bench.mismatches_;

    // A is in use again
    if (way == 0 || way == 1) {
      flip_to(a);
    } else if (way == 2) {
      bench.arm_flip(a, 0);
      for (int i = 0; i < 4; i++) bench.step();
      probe_region(true, -1);
      frame++;
      band = 0;
      bench.rollover(a, frame);
      for (int i = 0; i < 4; i++) bench.step();
      probe_region(false, frame);
      bench.disarm_flip();
      bench.unpin_after_line(0);
    } else if (way == 3 || way == 4) {
      for (int i = 0; i < 200; i++) bench.step();
      frame++;
      band = 0;
      bench.raster_start(a, frame);
      for (int i = 0; i < 4; i++) bench.step();
      probe_region(false, frame);
    }
    offer_band(a);
    bench.run_until_idle();

    int refetched = 0;
    for (int i = 0; i < region_x * region_y; i++) {
      if (bench.fills_of(region_line(a, i)) > before[static_cast<size_t>(i)]) refetched++;
    }
    const uint64_t wrong = bench.mismatches_ - mismatches0;
    std::printf("%s: round %d (%s): %d of %d tiles of A fetched again, %llu mismatches\n", name.c_str(), r, ways[way],
                refetched, region_x * region_y, static_cast<unsigned long long>(wrong));
    v.expect(refetched == region_x * region_y, round + "a tile of A was read from its lines of before the rewrite");
    v.expect(wrong == 0, round + "a texel or poison flag of A was not the new one");
  }
  return finish_case(bench, name, v);
}

// The rollover that prepares the next frame comes before the first pair of
// the frame that a raster start began, as when that frame's only band issues
// in the blanking. The start's buffer A is written with a new image before
// every start. In half the rounds a flip to A is armed in the start cycle
// and withdrawn in the next, as a stopped eye's pending flip is, so the start
// finds A's number already claimed by the flip. The warm-up probes of the
// first frame must fetch A anew, and the first frame's pairs, offered after
// the rollover, must hit every warmed line. The rollover names A again or
// another buffer B, and the next frame's pairs follow.
static int run_rollover_first_pair(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  const int region_x = static_cast<int>(cfg.num("region_x", 16));
  const int region_y = static_cast<int>(cfg.num("region_y", 4));
  const int rollover_gap = static_cast<int>(cfg.num("rollover_gap", 40));
  const int per_line = 32;
  const int x0 = 4;
  const int y0 = 2;
  const Source a = make_source(cfg, 0x6000000ULL);
  const Source b = make_source(cfg, 0x6200000ULL);
  Verdict v;
  bench.set_filter_mode(0);
  int index = 0;
  int frame = 0;
  auto region_line = [&](const Source& src, int i) { return tile_line(src, x0 + i % region_x, y0 + i / region_x); };

  // Band 0 of a frame over the region
  auto offer_frame = [&](const Source& src, int tag) {
    const int tiles = region_x * region_y;
    for (int i = 0; i < tiles; i++) {
      Pair p = one_tile_pair(bench, src, x0 + i % region_x, y0 + i / region_x, index++);
      p = at_line(p, i / per_line, 2 * (i % per_line), i % per_line == per_line - 1 || i == tiles - 1);
      p.frame_tag = static_cast<uint32_t>(tag & 3);
      bench.offer(p);
    }
  };

  for (int r = 0; r < rounds; r++) {
    const bool same = (r & 1) == 0;
    const bool flip = (r & 2) != 0;
    const std::string round = "round " + std::to_string(r) + " (rollover to " + (same ? "A" : "B") +
                              (flip ? ", flip withdrawn by the start" : "") + "): ";

    // The renderer writes A while the eye is stopped
    if (r > 0) bench.rewrite_buffer(a);
    std::vector<uint64_t> before;
    for (int i = 0; i < region_x * region_y; i++) before.push_back(bench.fills_of(region_line(a, i)));
    const uint64_t mismatches0 = bench.mismatches_;

    // Raster start on A and the warm-up of its first lines
    if (flip) bench.arm_flip(a, 0);
    bench.raster_start(a, frame);
    bench.step();
    bench.disarm_flip();
    for (int i = 0; i < 4; i++) bench.step();
    for (int i = 0; i < region_x * region_y; i++) {
      Probe p = tile_probe(x0 + i % region_x, y0 + i / region_x, false, false);
      p.frame = frame;
      bench.probe(p);
    }
    bench.run_until_idle();
    int warmed = 0;
    for (int i = 0; i < region_x * region_y; i++) {
      if (bench.fills_of(region_line(a, i)) == before[static_cast<size_t>(i)] + 1) warmed++;
    }
    v.expect(warmed == region_x * region_y, round + std::to_string(warmed) + " of " +
                                                std::to_string(region_x * region_y) +
                                                " tiles of A fetched once by the warm-up");

    // The rollover to the next frame, then the first frame's pairs
    bench.rollover(same ? a : b, frame + 1);
    for (int i = 0; i < rollover_gap; i++) bench.step();
    const uint64_t fills0 = bench.fills_requested_;
    offer_frame(a, frame);
    bench.run_until_idle();
    v.expect(bench.fills_requested_ == fills0, round + "the first frame's pairs made " +
                                                   std::to_string(bench.fills_requested_ - fills0) +
                                                   " demand fills after the warm-up");
    offer_frame(same ? a : b, frame + 1);
    bench.run_until_idle();
    const uint64_t wrong = bench.mismatches_ - mismatches0;
    std::printf("%s: round %d: %d tiles warmed, %llu mismatches\n", name.c_str(), r, warmed,
                static_cast<unsigned long long>(wrong));
    v.expect(wrong == 0, round + "a texel or poison flag was not that of the buffer's current image");

    // The eye stops
    for (int i = 0; i < 200; i++) bench.step();
    frame += 2;
  }
  return finish_case(bench, name, v);
}

#include "tb_cache_dual.cpp"
#include "tb_cache_ce.cpp"
#include "tb_cache_withdraw.cpp"
#include "tb_cache_rearm.cpp"
#include "tb_cache_rearm_random.cpp"

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  std::string path;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '+') path = argv[i];
  }
  Config cfg;
  if (path.empty() || !cfg.load(path)) {
    std::printf("FAIL: cannot read test case %s\n", path.c_str());
    return 1;
  }
  const std::string name = cfg.str("name", path);
  const std::string test = cfg.str("test", "");
  Bench bench(cfg, ctx.get());
  bench.reset();
  int rc;
  if (test == "stream") {
    rc = run_stream(cfg, bench, name);
  } else if (test == "dr9") {
    rc = run_dr9(cfg, bench, name);
  } else if (test == "dr4") {
    rc = run_dr4(cfg, bench, name);
  } else if (test == "reset") {
    rc = run_reset(cfg, bench, name);
  } else if (test == "queue_full") {
    rc = run_queue_full(cfg, bench, name);
  } else if (test == "separation") {
    rc = run_separation(cfg, bench, name);
  } else if (test == "hit_miss_set") {
    rc = run_hit_miss_set(cfg, bench, name);
  } else if (test == "pins") {
    rc = run_pins(cfg, bench, name);
  } else if (test == "flip_probe") {
    rc = run_flip_probe(cfg, bench, name);
  } else if (test == "probe_collide") {
    rc = run_probe_collide(cfg, bench, name);
  } else if (test == "realloc_outstanding") {
    rc = run_realloc(cfg, bench, name);
  } else if (test == "write_behind_read") {
    rc = run_write_behind(cfg, bench, name);
  } else if (test == "hold_probe") {
    rc = run_hold_probe(cfg, bench, name);
  } else if (test == "flip_limit_miss") {
    rc = run_flip_limit_miss(cfg, bench, name);
  } else if (test == "flip_recycle") {
    rc = run_flip_recycle(cfg, bench, name);
  } else if (test == "probe_marks") {
    rc = run_probe_marks(cfg, bench, name);
  } else if (test == "dropped_line") {
    rc = run_dropped_line(cfg, bench, name);
  } else if (test == "miss_recovery") {
    rc = run_miss_recovery(cfg, bench, name);
  } else if (test == "ce1_scrub") {
    rc = run_ce1_scrub(cfg, bench, name);
  } else if (test == "ce2_slow_probe") {
    rc = run_ce2_slow_probe(cfg, bench, name);
  } else if (test == "ce3_hold_misses") {
    rc = run_ce3_hold_misses(cfg, bench, name);
  } else if (test == "ce4_pinned_set") {
    rc = run_ce4_pinned_set(cfg, bench, name);
  } else if (test == "ce6_waiting_pair") {
    rc = run_ce6_waiting_pair(cfg, bench, name);
  } else if (test == "ce7_probe_realloc") {
    rc = run_ce7_probe_realloc(cfg, bench, name);
  } else if (test == "ce8_queue_read") {
    rc = run_ce8_queue_read(cfg, bench, name);
  } else if (test == "ce9_requeue") {
    rc = run_ce9_requeue(cfg, bench, name);
  } else if (test == "ce10_six_pinned") {
    rc = run_ce10_six_pinned(cfg, bench, name);
  } else if (test == "rollover_pitch") {
    rc = run_rollover_pitch(cfg, bench, name);
  } else if (test == "deferred_probes") {
    rc = run_deferred_probes(cfg, bench, name);
  } else if (test == "flip_rearm") {
    rc = run_flip_rearm(cfg, bench, name);
  } else if (test == "rollover_first_pair") {
    rc = run_rollover_first_pair(cfg, bench, name);
  } else if (run_dual_case(test, cfg, bench, name, rc)) {
  } else if (run_ce_case(test, cfg, bench, name, rc)) {
  } else if (run_withdraw_case(test, cfg, bench, name, rc)) {
  } else if (run_rearm_case(test, cfg, bench, name, rc)) {
  } else if (test == "rearm_random") {
    rc = run_rearm_random(cfg, bench, name);
  } else {
    std::printf("FAIL: unknown test '%s'\n", test.c_str());
    return 1;
  }
  // A key that no scenario read is a typo or a stale setting
  for (const auto& kv : cfg.values) {
    if (!cfg.used[kv.first]) {
      std::printf("FAIL: key '%s' in %s is not used by test '%s'\n", kv.first.c_str(), path.c_str(), test.c_str());
      return 1;
    }
  }
  if (rc == 0) std::printf("PASS: %s\n", name.c_str());
  return rc;
}
