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
// probe_t, 22 bits
constexpr int kProbePin = 0;
constexpr int kProbeNext = 1;
constexpr int kProbeTy = 2;
constexpr int kProbeTx = 12;
// fill_beat_t, 264 bits
constexpr int kBeatError = 256;
constexpr int kBeatHalf = 257;
constexpr int kBeatMshr = 258;
}  // namespace layout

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
static uint32_t mem_word(uint64_t line_addr, int word) {
  uint64_t x = (line_addr << 4) | static_cast<uint64_t>(word);
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return static_cast<uint32_t>(x);
}

struct Source {
  uint64_t base = 0;  // 64-byte units
  uint32_t pitch = 0;  // tiles
  uint32_t width = 0;
  uint32_t height = 0;
  bool border = false;
  uint32_t border_color = 0;
};

static uint32_t texel_at(const Source& s, int x, int y) {
  const uint64_t line = s.base + static_cast<uint64_t>(y >> 2) * s.pitch + static_cast<uint64_t>(x >> 2);
  return mem_word(line, 4 * (y & 3) + (x & 3)) & 0x3fffffffu;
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
  const double u = static_cast<double>(mem_word(line_addr ^ 0x5a5a5a5aULL, 17) & 0xffffff) / 16777216.0;
  return u < rate;
}

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
struct Probe {
  int tx;
  int ty;
  bool next_buffer;
  bool pin;
};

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
  int mshr;
  uint64_t line_addr;
  uint64_t due;
  int next_beat;
  int error_beats;  // bit k: beat k answers with an error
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
    pending_.clear();
    expected_.clear();
    fills_.clear();
    probes_.clear();
    trace_.clear();
    flip_valid_ = false;
    served_ = 0;
    window_index_ = 0;
    pair_poisoned_ = 0;
    // A pulse due in the first reset cycle is lost with the reset
    poisoned_pixels_expected_ -= static_cast<uint64_t>(__builtin_popcount(poison_due_));
    poison_due_ = 0;
    last_progress_ = cycle_;
    resets_++;
  }

  void offer(const Pair& p) {
    pending_.push_back(p);
    if (line_report_) note_tile_use(p);
  }
  void offer_lead_in(const Pair& p) {
    pending_.push_back(p);
    lead_in_pending_++;
  }
  void probe(const Probe& p) { probes_.push_back(p); }
  void trace(const TraceSeg& t) { trace_.push_back(t); }
  void set_trace_lookahead(int lines) { trace_lookahead_ = lines; }
  void set_line_period(uint64_t cycles) { line_period_ = cycles; }
  void set_measure_line(int line) { measure_line_ = line; }
  void set_line_report(bool on) { line_report_ = on; }
  size_t trace_pending() const { return trace_.size(); }
  void unpin() { unpin_ = true; }
  void arm_flip(const Source& s) {
    flip_valid_ = true;
    flip_src_ = s;
  }
  void disarm_flip() { flip_valid_ = false; }
  // A raster start in the next cycle, whose first band reads buffer s
  void raster_start(const Source& s) {
    start_pending_ = true;
    start_src_ = s;
  }
  size_t probes_pending() const { return probes_.size(); }
  uint64_t fills_of(uint64_t line_addr) const {
    auto it = fill_count_.find(line_addr);
    return it == fill_count_.end() ? 0 : it->second;
  }

  // Request queue occupancy, read for coverage of the occupancy sweep only
  int queue_occupancy() const { return top_->rootp->vgm_texel_cache__DOT__u_queue__DOT__count_q; }
  size_t pending() const { return pending_.size(); }
  size_t outstanding_pairs() const { return expected_.size(); }
  bool idle() const { return pending_.empty() && expected_.empty(); }

  // filter_mode: 0 random, 1 always ready, 2 never ready
  void set_filter_mode(int mode) { filter_mode_ = mode; }
  void set_input_enable(bool enable) { input_enable_ = enable; }

  // One clock cycle
  void step() {
    // Drive inputs for this cycle
    top_->clk = 0;
    const bool in_valid = input_enable_ && !pending_.empty() && pending_.front().offer_cycle <= cycle_;
    const bool in_counted = in_valid && !pending_.front().lead_in;
    top_->coord_cache_valid = in_valid;
    if (in_valid) pack_pair(pending_.front());
    bool filter_ready;
    if (filter_mode_ == 1) {
      filter_ready = true;
    } else if (filter_mode_ == 2) {
      filter_ready = false;
    } else {
      filter_ready = uniform() < filter_ready_prob_;
    }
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
    if (in_counted && !blocked) offered_cycles_++;
    if (in_counted && !blocked && static_cast<int>(pending_.front().line) >= measure_line_) offered_late_++;
    if (in_fire && in_counted && static_cast<int>(pending_.front().line) >= measure_line_) accepted_late_++;
    if (top_->cache_stats_pair_offered != static_cast<uint8_t>(in_valid && !blocked)) fail("pair-offered statistic");
    if (top_->cache_stats_pair_accepted != static_cast<uint8_t>(in_valid && top_->cache_coord_ready)) {
      fail("pair-accepted statistic");
    }
    if (top_->cache_stats_fill_issued) stat_fills_++;
    if (top_->cache_stats_probe_fill) probe_fills_++;
    if (top_->cache_stats_mshr_busy > peak_mshr_busy_) peak_mshr_busy_ = top_->cache_stats_mshr_busy;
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
    if (top_->cache_stats_probe_issued != static_cast<uint8_t>(probe_fire)) fail("probe-issued statistic");
    // A probe is decided in the tag stage after it is taken. Dropped ones are
    // recorded, as their tiles may be fetched again by demand.
    auto* root = top_->rootp;
    const bool p1_valid = root->vgm_texel_cache__DOT__u_tag__DOT__p1_valid_q;
    const bool p1_dropped =
        (root->vgm_texel_cache__DOT__u_tag__DOT__p1_first_q && !p1_valid) ||
        (p1_valid && root->vgm_texel_cache__DOT__u_tag__DOT__p1_done &&
         !((root->vgm_texel_cache__DOT__u_tag__DOT__hit >> 12) & 1) &&
         !root->vgm_texel_cache__DOT__u_tag__DOT__probe_alloc);
    if (p1_dropped) dropped_probes_.push_back(probe_in_tag_);
    if (probe_fire) {
      probe_in_tag_ = probes_.front();
      probes_.pop_front();
      probes_accepted_++;
    }
#endif
    if (line_report_) sample_line_stats(in_valid && !blocked && !in_fire);
    if (beat_sent_ && top_->cache_filter_valid) beats_while_output_++;
    if (out_fire) check_window();
    if (req_fire) take_request();
    if (top_->cache_regs_fill_error) error_pulses_++;
    if (in_fire) {
      expected_.push_back(pending_.front());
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

  // Probe fills have no pair waiting for them, so their return is awaited too
  void run_until_idle() {
    while (!idle() || !probes_.empty() || !trace_.empty()) step();
    const uint64_t limit = cycle_ + static_cast<uint64_t>(lat_max_) + 2000;
    while (!fills_.empty() && cycle_ < limit) step();
    for (int i = 0; i < 200; i++) step();
    if (!fills_.empty()) fail("fills left outstanding with no pair waiting");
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
    if (mismatches_ != 0) fail(std::to_string(mismatches_) + " mismatches");
  }

  // Statistics
  uint64_t cycle_ = 0;
  uint64_t accepted_ = 0;
  uint64_t offered_cycles_ = 0;
  uint64_t windows_ = 0;
  uint64_t fills_requested_ = 0;
  uint64_t beats_while_output_ = 0;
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
  uint32_t peak_mshr_busy_ = 0;
  uint64_t outside_footprints_ = 0;
  uint64_t pairs_without_lookup_ = 0;
  size_t peak_fills_ = 0;

  // ---------------------------------------------------------------------------
  // Per-line statistics, grouped by the line of the last pair that left the
  // data stage
  // ---------------------------------------------------------------------------
  struct LineStats {
    uint64_t cycles = 0;
    uint64_t refused = 0;
    uint64_t demand_fills = 0;
    uint64_t demand_cold = 0;
    uint64_t demand_probe_lost = 0;
    uint64_t demand_refetch = 0;
    uint64_t probe_fills = 0;
    uint64_t probe_passed = 0;
    uint64_t probe_unused = 0;
    uint64_t probe_ahead_sum = 0;
    uint64_t probes = 0;
    uint64_t probe_hits = 0;
    uint64_t probe_drops = 0;
    uint64_t probe_blocked = 0;
    uint64_t probe_reserve = 0;
    uint64_t trace_blocked = 0;
    uint64_t mshr_demand = 0;
    uint64_t mshr_probe = 0;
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

  // MSHRs kept free of probes, as set in the cache package
  static constexpr uint32_t kMshrReserve = 2;
  bool line_report_ = false;
  int data_line_ = 0;
  std::vector<LineStats> line_stats_;
  std::unordered_map<uint64_t, TileUse> tile_use_;
  int mshr_kind_[64] = {};  // 0 free, 1 demand, 2 probe
  Probe probe_in_tag_{};
  std::vector<Probe> dropped_probes_;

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

  // A probe fill is passed when the data stage is already beyond the tile's
  // last use. A demand fill is cold, lost (probed, evicted before any read)
  // or a refetch of a line that was read and evicted.
  void classify_fill(int mshr, uint64_t line_addr) {
    LineStats& s = line_stats();
    TileUse& u = tile_use_[line_addr];
    if (mshr_kind_[mshr] == 2) {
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

  void sample_line_stats(bool refused) {
    auto* root = top_->rootp;
    LineStats& s = line_stats();
    s.cycles++;
    if (refused) s.refused++;

    // MSHR owners: frees first, as a freed MSHR is allocated again a cycle later
    if (root->vgm_texel_cache__DOT__data_mshr_free) mshr_kind_[root->vgm_texel_cache__DOT__data_mshr_free_id & 63] = 0;
    const uint32_t alloc = root->vgm_texel_cache__DOT__tag_mshr_alloc;
    const uint32_t ids = root->vgm_texel_cache__DOT__tag_mshr_alloc_id;
    const bool probe_alloc = root->vgm_texel_cache__DOT__u_tag__DOT__probe_alloc;
    const uint32_t probe_bank = root->vgm_texel_cache__DOT__u_tag__DOT__p1_bank_q;
    for (uint32_t b = 0; b < 4; b++) {
      if (!((alloc >> b) & 1)) continue;
      mshr_kind_[(ids >> (6 * b)) & 63] = (probe_alloc && probe_bank == b) ? 2 : 1;
    }
    for (int m = 0; m < 64; m++) {
      if (mshr_kind_[m] == 1) s.mshr_demand++;
      if (mshr_kind_[m] == 2) s.mshr_probe++;
    }

    // Probe outcomes in the tag stage
    const bool probe_valid = root->vgm_texel_cache__DOT__prefetch_tag_probe_valid;
    const bool probe_ready = root->vgm_texel_cache__DOT__tag_prefetch_probe_ready;
    if (probe_valid && probe_ready) s.probes++;
    if (probe_valid && !probe_ready) {
      s.probe_blocked++;
      if (root->vgm_texel_cache__DOT__mshr_tag_free_count <= kMshrReserve) s.probe_reserve++;
    }
    const bool p1_valid = root->vgm_texel_cache__DOT__u_tag__DOT__p1_valid_q;
    if (root->vgm_texel_cache__DOT__u_tag__DOT__p1_first_q && !p1_valid) s.probe_drops++;
    if (p1_valid && root->vgm_texel_cache__DOT__u_tag__DOT__p1_done) {
      if ((root->vgm_texel_cache__DOT__u_tag__DOT__hit >> 12) & 1) {
        s.probe_hits++;
      } else if (!probe_alloc) {
        s.probe_drops++;
      }
    }
    if (top_->coord_cache_trace_valid && !top_->cache_coord_trace_ready) s.trace_blocked++;
    s.trace_lead_min = std::min(s.trace_lead_min, trace_line_ - data_line_);
    s.trace_lead_max = std::max(s.trace_lead_max, trace_line_ - data_line_);
    s.input_lead_max = std::max(s.input_lead_max, accepted_line_ - data_line_);
  }

  void print_line_stats(const std::string& name) const {
    auto u = [](uint64_t v) { return static_cast<unsigned long long>(v); };
    std::printf("%s: per line, by the line the data stage is on\n", name.c_str());
    std::printf(
        "  line  cycles refused | dfill  cold  lost refetch | pfill passed unused ahead | probes  hits drops "
        "blocked reserve | trace_blk | mshr_d mshr_p | lead_trace lead_in\n");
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
          "  %4zu %7llu %7llu | %5llu %5llu %5llu %7llu | %5llu %6llu %6llu %5.2f | %6llu %5llu %5llu %7llu %7llu | "
          "%9llu | %6.1f %6.1f | %4d..%-4d %7d\n",
          l, u(s.cycles), u(s.refused), u(s.demand_fills), u(s.demand_cold), u(s.demand_probe_lost),
          u(s.demand_refetch), u(s.probe_fills), u(s.probe_passed), u(s.probe_unused), ahead, u(s.probes),
          u(s.probe_hits), u(s.probe_drops), u(s.probe_blocked), u(s.probe_reserve), u(s.trace_blocked),
          static_cast<double>(s.mshr_demand) / cyc, static_cast<double>(s.mshr_probe) / cyc, s.trace_lead_min,
          s.trace_lead_max, s.input_lead_max);
      sum.cycles += s.cycles;
      sum.refused += s.refused;
      sum.demand_fills += s.demand_fills;
      sum.demand_cold += s.demand_cold;
      sum.demand_probe_lost += s.demand_probe_lost;
      sum.demand_refetch += s.demand_refetch;
      sum.probe_fills += s.probe_fills;
      sum.probe_passed += s.probe_passed;
      sum.probe_unused += s.probe_unused;
      sum.probes += s.probes;
      sum.probe_hits += s.probe_hits;
      sum.probe_drops += s.probe_drops;
      sum.probe_blocked += s.probe_blocked;
      sum.probe_reserve += s.probe_reserve;
      sum.mshr_demand += s.mshr_demand;
      sum.mshr_probe += s.mshr_probe;
    }
    std::printf(
        "%s: totals demand_fills %llu (cold %llu lost %llu refetch %llu) probe_fills %llu (passed %llu unused %llu) "
        "probes %llu hits %llu drops %llu mshr_demand %.1f mshr_probe %.1f\n",
        name.c_str(), u(sum.demand_fills), u(sum.demand_cold), u(sum.demand_probe_lost), u(sum.demand_refetch),
        u(sum.probe_fills), u(sum.probe_passed), u(sum.probe_unused), u(sum.probes), u(sum.probe_hits),
        u(sum.probe_drops), static_cast<double>(sum.mshr_demand) / static_cast<double>(sum.cycles),
        static_cast<double>(sum.mshr_probe) / static_cast<double>(sum.cycles));
  }

 private:
  void drive_idle() {
    top_->coord_cache_valid = 0;
    top_->filter_cache_ready = 0;
    top_->axi_cache_fill_ready = 0;
    top_->axi_cache_beat_valid = 0;
    top_->coord_cache_trace_valid = 0;
    top_->timing_flip_valid = 0;
    top_->timing_frame_start = 0;
#ifndef CACHE_PREFETCH_ENGINE
    top_->rootp->vgm_texel_cache__DOT__u_prefetch__DOT__tb_probe_valid = 0;
    top_->rootp->vgm_texel_cache__DOT__u_prefetch__DOT__tb_unpin = 0;
#endif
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
    if (probes_.empty()) return;
    const Probe& p = probes_.front();
    uint32_t word = 0;
    word |= static_cast<uint32_t>(p.pin) << layout::kProbePin;
    word |= static_cast<uint32_t>(p.next_buffer) << layout::kProbeNext;
    word |= static_cast<uint32_t>(p.ty & 1023) << layout::kProbeTy;
    word |= static_cast<uint32_t>(p.tx & 1023) << layout::kProbeTx;
    root->vgm_texel_cache__DOT__u_prefetch__DOT__tb_probe = word;
  }
#endif

  void drive_flip() {
    top_->timing_flip_valid = flip_valid_;
    top_->timing_flip_band = 0;
    auto& w = top_->timing_flip_src;
    put_bits(w, 0, 30, flip_src_.border_color);
    put_bits(w, 30, 1, flip_src_.border);
    put_bits(w, 31, 12, flip_src_.height);
    put_bits(w, 43, 12, flip_src_.width);
    put_bits(w, 55, 16, flip_src_.pitch);
    put_bits(w, 71, 34, flip_src_.base);
  }

  void drive_start() {
    top_->timing_frame_start = start_pending_;
    auto& w = top_->timing_frame_src;
    put_bits(w, 0, 30, start_src_.border_color);
    put_bits(w, 30, 1, start_src_.border);
    put_bits(w, 31, 12, start_src_.height);
    put_bits(w, 43, 12, start_src_.width);
    put_bits(w, 55, 16, start_src_.pitch);
    put_bits(w, 71, 34, start_src_.base);
    start_pending_ = false;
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

  // Memory side: requests queue up with a random latency, and each cycle one
  // beat of a random due fill is returned, so fills reorder and interleave.
  void take_request() {
    const uint64_t req = top_->cache_axi_fill;
    const int mshr = static_cast<int>(req & 63);
    const uint64_t line_addr = req >> 6;
    for (const auto& f : fills_) {
      if (f.mshr == mshr) fail("fill request for an MSHR with a fill outstanding");
      if (f.line_addr == line_addr) fail("second fill of a line already in flight");
    }
    int error_beats = 0;
    if (error_line(line_addr, error_lines_)) error_beats = irange(1, 3);
    fills_.push_back(Fill{mshr, line_addr, cycle_ + static_cast<uint64_t>(irange(lat_min_, lat_max_)), 0, error_beats});
    if (line_report_) classify_fill(mshr, line_addr);
    fills_requested_++;
    fill_count_[line_addr]++;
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
    for (int k = 0; k < 8; k++) put_bits(w, 32 * k, 32, mem_word(f.line_addr, 8 * f.next_beat + k));
    put_bits(w, layout::kBeatError, 1, error);
    put_bits(w, layout::kBeatHalf, 1, static_cast<uint64_t>(f.next_beat));
    put_bits(w, layout::kBeatMshr, 6, static_cast<uint64_t>(f.mshr));
    top_->axi_cache_beat_valid = 1;
    beat_sent_ = true;
    f.next_beat++;
    if (f.next_beat == 2) {
      if (f.error_beats != 0) expected_errors_++;
      fills_.erase(fills_.begin() + static_cast<long>(pick));
    }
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
        const uint32_t want = (texel_at(p.src, r.x[t & 1], r.y[t >> 1]) >> (10 * c)) & 1023;
        texels_checked_++;
        if (got != want) {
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
  std::deque<Probe> probes_;
  std::deque<TraceSeg> trace_;
  int accepted_line_ = 0;
  int lead_in_pending_ = 0;
  int trace_lookahead_ = 3;
  uint64_t line_period_ = 0;
  int measure_line_ = 0;
  int trace_line_ = 0;
  std::map<uint64_t, uint64_t> fill_count_;
  bool unpin_ = false;
  bool flip_valid_ = false;
  bool start_pending_ = false;
  Source start_src_;
  Source flip_src_;
  int window_index_ = 0;
  uint32_t pair_poisoned_ = 0;
  uint32_t poison_due_ = 0;
  uint32_t served_ = 0;
  int pair_lookups_ = 0;
  int lat_min_;
  int lat_max_;
  double fill_ready_prob_;
  double beat_prob_;
  double error_lines_;
  double filter_ready_prob_;
  int filter_mode_ = 0;
  bool input_enable_ = true;
  bool beat_sent_ = false;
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
    bench.trace(t);
  }
}

// Scattered pairs: channels and pixels can land far apart, so pairs split
static Pair random_pair(Bench& bench, const Source& src, int index, double margin, double spread) {
  Pair p;
  p.line = static_cast<uint32_t>(index / 64);
  p.x = static_cast<uint32_t>((index % 64) * 2);
  p.epoch = static_cast<uint32_t>(index & 15);
  p.last_in_line = (index % 64) == 63;
  p.src = src;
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

// Pairs inside one of eight tiles that share a set and a bank, so queued
// references pin every way and the tag stage must wait for the data stage
static Pair set_conflict_pair(Bench& bench, const Source& src, int index) {
  Pair p;
  p.line = static_cast<uint32_t>(index / 64);
  p.x = static_cast<uint32_t>((index % 64) * 2);
  p.last_in_line = (index % 64) == 63;
  p.src = src;
  const int k = bench.irange(0, 7);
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
  Pair p;
  p.line = static_cast<uint32_t>(index / 64);
  p.x = static_cast<uint32_t>((index % 64) * 2);
  p.epoch = static_cast<uint32_t>(index & 15);
  p.last_in_line = (index % 64) == 63;
  p.src = src;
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

// Tile k of the eight tiles that share the set and bank of tile (tx, ty)
static void same_set_tile(int tx, int ty, int k, int* out_x, int* out_y) {
  *out_x = tx ^ (k << 5);
  *out_y = ty ^ (k << 1);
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
      "%s: pairs %llu windows %llu split_pairs %llu texels %llu fills %llu peak_fills %zu peak_mshr %u "
      "error_pulses %llu poisoned_pixels %llu probes %llu probe_fills %llu beats_during_output %llu cycles %llu "
      "clocks_per_pair %.3f\n",
      name.c_str(), u(b.accepted_), u(b.windows_), u(b.split_pairs_), u(b.texels_checked_), u(b.fills_requested_),
      b.peak_fills_, b.peak_mshr_busy_, u(b.error_pulses_), u(b.poisoned_pixels_), u(b.probes_accepted_),
      u(b.probe_fills_), u(b.beats_while_output_), u(b.cycle_), clocks_per_pair);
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
  const double probe_prob = cfg.num("probe_prob", 0.0);
  const double probe_pin_prob = cfg.num("probe_pin_prob", 0.0);
  const int unpin_every = static_cast<int>(cfg.num("unpin_every", 0));
  const int trace_lines = static_cast<int>(cfg.num("trace_lookahead", -1));
  // Lines paced at the line time, as the line buffer releases them
  const uint64_t line_period = static_cast<uint64_t>(cfg.num("line_period", 0));
  bench.set_line_period(line_period);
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
      p = set_conflict_pair(bench, src, i);
    } else if (kind == "channel_set") {
      // Each channel reads one of eight tiles of one set and bank
      int tx[3];
      int ty[3];
      for (int c = 0; c < 3; c++) same_set_tile(set_tx, set_ty, bench.irange(0, 7), &tx[c], &ty[c]);
      p = tile_pair(bench, src, tx, ty, i);
    } else {
      p = walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line));
    }
    p.offer_cycle = bench.cycle_ + blanking + line_period * static_cast<uint64_t>(i / per_line);
    bench.offer(p);
    // Probes to tiles of the same set, and of the set's neighbours
    if (bench.uniform() < probe_prob) {
      int tx;
      int ty;
      same_set_tile(set_tx, set_ty, bench.irange(0, 7), &tx, &ty);
      tx ^= bench.irange(0, 1);
      bench.probe(Probe{tx, ty, false, bench.uniform() < probe_pin_prob});
    }
  }
  if (probe_prob > 0.0) {
    // Probes enter while the pairs stream, and the stream paces itself
    int since_unpin = 0;
    while (!bench.idle() || bench.probes_pending() != 0) {
      bench.step();
      if (unpin_every > 0 && ++since_unpin >= unpin_every) {
        bench.unpin();
        since_unpin = 0;
      }
    }
  }
  bench.run_until_idle();
  bench.finish_checks();
  const double cpp = static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_);
  report(bench, name, cpp);
  if (measure_line > 0) {
    std::printf("%s: clocks per pair from line %d on %.3f over %llu pairs\n", name.c_str(), measure_line,
                static_cast<double>(bench.offered_late_) / static_cast<double>(bench.accepted_late_),
                static_cast<unsigned long long>(bench.accepted_late_));
  }
  const double limit = cfg.num("max_clocks_per_pair", 0.0);
  if (limit > 0.0 && cpp > limit) bench.fail("clocks per pair above " + std::to_string(limit));
  const double min_peak = cfg.num("min_peak_fills", 0.0);
  if (static_cast<double>(bench.peak_fills_) < min_peak) bench.fail("MSHR pool never filled");
  if (cfg.num("min_error_pulses", 0) > static_cast<double>(bench.error_pulses_)) bench.fail("too few error pulses");
  if (cfg.num("min_probe_fills", 0) > static_cast<double>(bench.probe_fills_)) bench.fail("too few probe fills");
  if (cfg.num("min_poisoned_pixels", 0) > static_cast<double>(bench.poisoned_pixels_)) {
    bench.fail("too few poisoned pixels");
  }
  if (cfg.num("min_split_pairs", 0) > static_cast<double>(bench.split_pairs_)) bench.fail("too few split pairs");
  std::printf("%s: footprints entirely outside %llu, pairs without a lookup %llu\n", name.c_str(),
              static_cast<unsigned long long>(bench.outside_footprints_),
              static_cast<unsigned long long>(bench.pairs_without_lookup_));
  if (cfg.num("min_outside_footprints", 0) > static_cast<double>(bench.outside_footprints_)) {
    bench.fail("too few footprints entirely outside");
  }
  if (cfg.num("min_pairs_without_lookup", 0) > static_cast<double>(bench.pairs_without_lookup_)) {
    bench.fail("too few pairs without a lookup");
  }
  if (bench.line_report_) bench.print_line_stats(name);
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
    // Pairs held with the filter blocked, one window each: 2 in the output
    // buffer, 512 in the queue, 1 in the tag stage, 2 in the window buffer,
    // 1 in the split register and 2 in the input buffer
    if (taken != 520) bench.fail("capacity behind a blocked filter is not 520 pairs");
    bench.set_filter_mode(0);
    bench.run_until_idle();
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return 0;
}

// Resets at random points of a stream, each followed at once by new pairs
static int run_reset(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int pairs = static_cast<int>(cfg.num("pairs", 800));
  const int probes = static_cast<int>(cfg.num("probes", 0));
  Walk walk;
  walk.angle = 10.0;
  walk.out_width = 128;
  const int per_line = walk.out_width / 2;
  for (int r = 0; r < rounds; r++) {
    Source src = make_source(cfg, 0x500000ULL + 0x10000ULL * static_cast<uint64_t>(r));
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
    if (r & 1) bench.arm_flip(make_source(cfg, 0x540000ULL + 0x10000ULL * static_cast<uint64_t>(r)));
    for (int i = 0; i < probes; i++) {
      bench.probe(Probe{bench.irange(0, tiles_x - 1), bench.irange(0, tiles_y - 1), (r & 1) != 0 && (i & 1) != 0,
                        bench.uniform() < 0.5});
    }
    const int run = bench.irange(50, 3000);
    for (int i = 0; i < run; i++) bench.step();
    const uint64_t before = bench.outstanding_pairs() + bench.pending();
    const uint64_t probes_before = bench.probes_pending();
    bench.reset_in_traffic(bench.irange(1, 4));
    std::printf("%s: round %d reset after %d cycles with %llu pairs and %llu probes waiting\n", name.c_str(), r,
                run, static_cast<unsigned long long>(before), static_cast<unsigned long long>(probes_before));
    // A probe and a pair are offered in the first cycle after reset
    bench.probe(Probe{1, 1, false, false});
  }
  Source src = make_source(cfg, 0x580000ULL);
  for (int i = 0; i < pairs; i++) bench.offer(walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line)));
  for (int i = 0; i < probes; i++) bench.probe(Probe{bench.irange(0, 100), bench.irange(0, 100), false, false});
  bench.run_until_idle();
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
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

// A request that hits a set's least recently used line with one channel and
// misses in the same set with another: the miss must take another way
static int run_hit_miss_set(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x700000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 16));
  bench.set_filter_mode(1);
  int index = 0;
  bool failed = false;
  for (int r = 0; r < rounds; r++) {
    const int base_x = 2 + 2 * (r % 8);
    const int base_y = 3 + 2 * (r / 8);
    int tx[5];
    int ty[5];
    for (int k = 0; k < 5; k++) same_set_tile(base_x, base_y, k, &tx[k], &ty[k]);
    // Tiles 0 to 3 fill the set in order, so tile 0 is the replacement choice
    for (int k = 0; k < 4; k++) {
      bench.offer(one_tile_pair(bench, src, tx[k], ty[k], index++));
      bench.run_until_idle();
    }
    const uint64_t fills0 = bench.fills_requested_;
    const uint64_t tile0 = bench.fills_of(tile_line(src, tx[0], ty[0]));
    // Even rounds: red and green hit tile 0 and blue misses on tile 4. Odd
    // rounds: red misses and green and blue hit.
    const bool red_misses = (r & 1) != 0;
    const int rx[3] = {red_misses ? tx[4] : tx[0], tx[0], red_misses ? tx[0] : tx[4]};
    const int ry[3] = {red_misses ? ty[4] : ty[0], ty[0], red_misses ? ty[0] : ty[4]};
    bench.offer(tile_pair(bench, src, rx, ry, index++));
    bench.run_until_idle();
    bench.offer(one_tile_pair(bench, src, tx[0], ty[0], index++));
    bench.run_until_idle();
    const uint64_t fills = bench.fills_requested_ - fills0;
    if (fills != 1 || bench.fills_of(tile_line(src, tx[4], ty[4])) != 1 ||
        bench.fills_of(tile_line(src, tx[0], ty[0])) != tile0) {
      std::printf("FAIL: round %d made %llu fills, expected one for tile 4 and none for tile 0\n", r,
                  static_cast<unsigned long long>(fills));
      failed = true;
    }
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// Pins at the limit of two ways per set: pinned lines survive demand
// thrashing, a third pin is not kept, a request that needs more ways than are
// unpinned takes a pinned one, and unpin releases them
static int run_pins(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  bench.set_filter_mode(0);
  int index = 0;
  bool failed = false;
  auto expect = [&](bool ok, const std::string& what) {
    if (!ok) {
      std::printf("FAIL: %s\n", what.c_str());
      failed = true;
    }
  };
  // Demand pairs need a number for the buffer before probes can name it
  bench.offer(one_tile_pair(bench, src, 0, 0, index++));
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const int base_x = 4 + 2 * r;
    const int base_y = 7;
    int tx[8];
    int ty[8];
    for (int k = 0; k < 8; k++) same_set_tile(base_x, base_y, k, &tx[k], &ty[k]);
    auto fills_of = [&](int k) { return bench.fills_of(tile_line(src, tx[k], ty[k])); };
    auto request = [&](int k) {
      bench.offer(one_tile_pair(bench, src, tx[k], ty[k], index++));
      bench.run_until_idle();
    };

    // Pin tiles 0 and 1, then try a third pin on tile 2
    const uint64_t before0 = fills_of(0);
    const uint64_t before1 = fills_of(1);
    bench.probe(Probe{tx[0], ty[0], false, true});
    bench.probe(Probe{tx[1], ty[1], false, true});
    bench.run_until_idle();
    bench.probe(Probe{tx[2], ty[2], false, true});
    bench.run_until_idle();
    expect(fills_of(0) == before0 + 1 && fills_of(1) == before1 + 1, "pin probes did not fill tiles 0 and 1");

    // Demand thrashes the two unpinned ways with tiles 3 to 6
    for (int pass = 0; pass < 2; pass++) {
      for (int k = 3; k < 7; k++) request(k);
    }
    const uint64_t pinned0 = fills_of(0);
    const uint64_t pinned1 = fills_of(1);
    const uint64_t third = fills_of(2);
    request(0);
    request(1);
    request(2);
    expect(fills_of(0) == pinned0 && fills_of(1) == pinned1, "a pinned line was evicted by demand");
    expect(fills_of(2) == third + 1, "the third pin of a set was kept");

    // Three misses in one set with two unpinned ways: one takes a pinned way
    const int mx[3] = {tx[3], tx[4], tx[7]};
    const int my[3] = {ty[3], ty[4], ty[7]};
    for (int k = 3; k < 7; k++) request(k);
    bench.offer(tile_pair(bench, src, mx, my, index++));
    bench.run_until_idle();

    // After unpin, four new misses replace every way
    bench.unpin();
    bench.run_until_idle();
    for (int k = 3; k < 7; k++) request(k);
    for (int k = 3; k < 7; k++) request(k);
    const uint64_t released0 = fills_of(0);
    const uint64_t released1 = fills_of(1);
    request(0);
    request(1);
    expect(fills_of(0) == released0 + 1 && fills_of(1) == released1 + 1, "unpin did not release the pins");
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

// Probes into the armed flip buffer: the flip's tiles are fetched ahead and
// the flip band's pairs hit them. A flip replaced before it is taken recycles
// the number while its probe fills are still outstanding, and the new
// buffer's pairs must read the new buffer.
static int run_flip_probe(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int tiles = static_cast<int>(cfg.num("tiles", 24));
  bench.set_filter_mode(0);
  int index = 0;
  bool failed = false;
  Source current = make_source(cfg, 0x900000ULL);
  for (int i = 0; i < 64; i++) bench.offer(one_tile_pair(bench, current, i % 16, i / 16, index++));
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    Source next = make_source(cfg, 0xa00000ULL + 0x40000ULL * static_cast<uint64_t>(r));
    Source replaced = make_source(cfg, 0xf00000ULL + 0x40000ULL * static_cast<uint64_t>(r));
    const bool replace = (r & 1) != 0;
    std::vector<std::pair<int, int>> set;
    for (int k = 0; k < tiles; k++) set.push_back({bench.irange(0, 60), bench.irange(0, 60)});
    // The flip's number is claimed in the cycle after the flip is armed, and a
    // probe into a buffer without a number is dropped
    if (replace) {
      // Probes into a flip that is replaced before its fills return
      bench.arm_flip(replaced);
      for (int i = 0; i < 4; i++) bench.step();
      for (auto& t : set) bench.probe(Probe{t.first, t.second, true, true});
      for (int i = 0; i < 20; i++) bench.step();
    }
    // A replaced flip's pins are released with it
    bench.arm_flip(next);
    if (replace) bench.unpin();
    for (int i = 0; i < 4; i++) bench.step();
    const uint64_t probe_fills0 = bench.probe_fills_;
    bench.dropped_probes_.clear();
    for (auto& t : set) bench.probe(Probe{t.first, t.second, true, true});
    // The old buffer keeps streaming meanwhile
    for (int i = 0; i < 64; i++) bench.offer(one_tile_pair(bench, current, i % 16, i / 16, index++));
    bench.run_until_idle();
    const uint64_t fills0 = bench.fills_requested_;
    std::vector<uint64_t> tile_fills0;
    for (auto& t : set) tile_fills0.push_back(bench.fills_of(tile_line(next, t.first, t.second)));
    for (auto& t : set) bench.offer(one_tile_pair(bench, next, t.first, t.second, index++));
    bench.run_until_idle();
    bench.disarm_flip();
    bench.unpin();
    const uint64_t fills = bench.fills_requested_ - fills0;
    // A probe that found no legal way was dropped, and only its tile may miss
    std::set<std::pair<int, int>> dropped;
    for (const Probe& p : bench.dropped_probes_) dropped.insert({p.tx, p.ty});
    std::printf("%s: round %d%s: %llu probe fills, %zu tiles dropped in the tag stage, then %llu fills for the flip "
                "band's %d tiles\n",
                name.c_str(), r, replace ? " (replaced flip)" : "",
                static_cast<unsigned long long>(bench.probe_fills_ - probe_fills0), dropped.size(),
                static_cast<unsigned long long>(fills), tiles);
    bool missed = false;
    for (size_t k = 0; k < set.size(); k++) {
      const bool refetched = bench.fills_of(tile_line(next, set[k].first, set[k].second)) != tile_fills0[k];
      if (refetched && !dropped.count(set[k])) missed = true;
    }
    if (missed || fills > dropped.size()) {
      std::printf("FAIL: flip-prefetched tiles missed\n");
      failed = true;
    }
    current = next;
  }
  bench.finish_checks();
  report(bench, name, static_cast<double>(bench.offered_cycles_) / static_cast<double>(bench.accepted_));
  return failed ? 1 : 0;
}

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
