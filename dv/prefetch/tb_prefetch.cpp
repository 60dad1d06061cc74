// =============================================================================
// tb_prefetch.cpp : prefetch engine unit testbench
// =============================================================================
#include <algorithm>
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
#include <string>
#include <vector>

#include "Vvgm_cache_prefetch.h"
#include "tb_common.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Bit fields of the packed structures, least significant first
// -----------------------------------------------------------------------------
namespace layout {
// trace_seg_t, 149 bits: range[c] from bit 40c, each hi.ty hi.tx lo.ty lo.tx
constexpr int kRangeW = 40;
constexpr int kChanValid = 120;
constexpr int kLastSegment = 123;
constexpr int kSegment = 124;
constexpr int kSegmentW = 9;
constexpr int kLine = 133;
constexpr int kRestart = 145;
constexpr int kFlip = 146;
constexpr int kFrameTag = 147;
// probe_t, 86 bits: pin, next_buffer, then one window with tile[b] (ty, tx)
// from bit 2 + 20b and need[b] at bit 82 + b
constexpr int kProbePin = 0;
constexpr int kProbeNext = 1;
constexpr int kProbeWindow = 2;
constexpr int kWindowNeed = 80;
constexpr int kProbeBits = 86;
// pair_tag_t, 31 bits
constexpr int kTagLast = 0;
constexpr int kTagX = 7;
constexpr int kTagLine = 19;
}  // namespace layout

constexpr int kChannels = 3;
constexpr int kStoreSegments = 270;
constexpr int kTileMax = 1023;
constexpr int kProbeBuffer = 2;  // flip probes that may still leave after a fall
constexpr int kBanks = 4;
// Turns seen at the port. A source counts as waiting once its oldest owing
// segment has been accepted for kTurnSettle cycles. Empty walker steps and
// the gaps between segments let the other source go alone for a while, so
// the bound is loose, and the exact rule is asserted inside the engine.
constexpr uint64_t kTurnSettle = 8;
constexpr int kTurnRun = 24;

// -----------------------------------------------------------------------------
// Test configuration, key = value lines
// -----------------------------------------------------------------------------
struct Config {
  std::map<std::string, std::string> values;

  bool load(const std::string& path) {
    std::ifstream in(path);
    if (!in) return false;
    std::string line;
    while (std::getline(in, line)) {
      const size_t hash = line.find('#');
      if (hash != std::string::npos) line.erase(hash);
      const size_t eq = line.find('=');
      if (eq == std::string::npos) {
        if (line.find_first_not_of(" \t\r") != std::string::npos) {
          std::printf("FAIL unparsed line: %s\n", line.c_str());
          return false;
        }
        continue;
      }
      auto trim = [](std::string s) {
        const size_t a = s.find_first_not_of(" \t\r");
        const size_t b = s.find_last_not_of(" \t\r");
        return a == std::string::npos ? std::string() : s.substr(a, b - a + 1);
      };
      values[trim(line.substr(0, eq))] = trim(line.substr(eq + 1));
    }
    return true;
  }

  double num(const std::string& key, double fallback) const {
    auto it = values.find(key);
    return it == values.end() ? fallback : std::stod(it->second);
  }

  std::string str(const std::string& key, const std::string& fallback) const {
    auto it = values.find(key);
    return it == values.end() ? fallback : it->second;
  }

  // A misspelt key would silently leave its default in place
  bool unknown_keys() const {
    static const char* kKnown[] = {
        "name",           "seed",          "mode",          "lines",          "width",
        "segment",        "angle",         "scale",         "chroma",         "src_width",
        "src_height",     "first_line",    "flip_runs",     "flip_lines",     "flip_angle",
        "flip_shift",     "flip_drop_prob", "restart_every", "restart_first_only",
        "trace_valid_prob", "probe_ready_prob", "stall_prob", "stall_max",     "resets",
        "pairs",          "pair_valid_prob", "miss_prob",    "replace_prob",   "double_issue_prob",
        "bands",          "watchdog",       "report_lines",  "expect_unpins",  "expect_flip_probes",
        "expect_dedup",   "row_entry_line", "max_segments",  "channel_overlap_prob",
        "neighbor_prob",  "expect_neighbor", "expect_passed", "expect_turns",
        "interleave"};
    bool bad = false;
    for (const auto& entry : values) {
      bool known = false;
      for (const char* key : kKnown) known = known || entry.first == key;
      if (!known) {
        std::printf("FAIL unknown key %s\n", entry.first.c_str());
        bad = true;
      }
    }
    return bad;
  }
};

// -----------------------------------------------------------------------------
// Trace segments
// -----------------------------------------------------------------------------
struct Range {
  bool valid = false;
  int x0 = 0, x1 = 0, y0 = 0, y1 = 0;
  bool contains(int x, int y) const { return valid && x >= x0 && x <= x1 && y >= y0 && y <= y1; }
};

struct Segment {
  int frame_tag = 0;
  bool flip = false;
  bool restart = false;
  int line = 0;
  int segment = 0;
  bool last = false;
  Range range[kChannels];
};

// Probe key: tile and flags
static uint32_t probe_key(int tx, int ty, bool flip) {
  return uint32_t(tx) << 12 | uint32_t(ty) << 2 | (flip ? 3u : 0u);
}

// -----------------------------------------------------------------------------
// Reference model of the added-tile rule
// -----------------------------------------------------------------------------
// A segment probes, once each, the tiles of its channels' new ranges that none
// of its channels' previous ranges (same segment and store, previous line)
// held. A restart, and the first line of each store after reset, void the
// previous ranges up to the end of that line, and a segment that the store's
// previous line did not reach has none. A lookahead segment skips the tiles
// that the segment accepted just before it chose, when that one was the
// previous lookahead segment of the same line.
class AddedTileModel {
 public:
  AddedTileModel() { reset(); }

  void reset() {
    pending_[0] = pending_[1] = true;
    segments_[0] = segments_[1] = 0;
    neighbor_valid_ = false;
  }

  // A lookahead segment whose line the data stage has reached makes no probe.
  // It keeps the stored ranges, or voids them within a restart, and it breaks
  // the neighbour chain.
  void skip(const Segment& seg) {
    const bool restart = seg.restart || pending_[0] || seg.segment >= segments_[0];
    if (restart) {
      for (int c = 0; c < kChannels; c++) previous_[0][seg.segment][c] = Range();
    }
    neighbor_valid_ = false;
    pending_[0] = restart && !seg.last;
    if (seg.last) segments_[0] = seg.segment + 1;
  }

  std::vector<uint32_t> probes(const Segment& seg, int& dedup, int& repeated) {
    const int store = seg.flip ? 1 : 0;
    const bool restart = seg.restart || pending_[store] || seg.segment >= segments_[store];
    Range old[kChannels];
    for (int c = 0; c < kChannels; c++) {
      old[c] = restart ? Range() : previous_[store][seg.segment][c];
    }
    auto in_any = [](const Range* ranges, int tx, int ty) {
      bool hit = false;
      for (int c = 0; c < kChannels; c++) hit = hit || ranges[c].contains(tx, ty);
      return hit;
    };

    // Union of the new ranges less the union of the previous ones
    std::set<std::pair<int, int>> chosen;
    int channel_adds = 0;
    for (int c = 0; c < kChannels; c++) {
      const Range& r = seg.range[c];
      if (!r.valid) continue;
      for (int ty = r.y0; ty <= r.y1; ty++) {
        for (int tx = r.x0; tx <= r.x1; tx++) {
          if (old[c].contains(tx, ty)) continue;
          channel_adds++;
          if (!in_any(old, tx, ty)) chosen.insert({tx, ty});
        }
      }
    }
    dedup += channel_adds - int(chosen.size());

    const bool neighbor = neighbor_valid_ && !seg.flip && seg.segment == neighbor_segment_ + 1;
    std::vector<uint32_t> out;
    for (const auto& tile : chosen) {
      if (neighbor && in_any(neighbor_new_, tile.first, tile.second) &&
          !in_any(neighbor_old_, tile.first, tile.second)) {
        repeated++;
        continue;
      }
      out.push_back(probe_key(tile.first, tile.second, seg.flip));
    }

    for (int c = 0; c < kChannels; c++) {
      previous_[store][seg.segment][c] = seg.range[c];
      neighbor_new_[c] = seg.range[c];
      neighbor_old_[c] = old[c];
    }
    neighbor_valid_ = !seg.flip;
    neighbor_segment_ = seg.segment;
    pending_[store] = restart && !seg.last;
    if (seg.last) segments_[store] = seg.segment + 1;
    return out;
  }

 private:
  Range previous_[2][kStoreSegments][kChannels];
  bool pending_[2];
  int segments_[2];
  bool neighbor_valid_ = false;
  int neighbor_segment_ = 0;
  Range neighbor_new_[kChannels], neighbor_old_[kChannels];
};

// -----------------------------------------------------------------------------
// Reference model of the pin release
// -----------------------------------------------------------------------------
// Watching starts when the flip signals fall at the flip band's job issue. The
// pins are released in the cycle after the band's first line leaves the data
// stage, after a pair of a later line of that band leaves it, or after a
// second flip band issues while the first is still watched.
class UnpinModel {
 public:
  void reset() { armed_ = watch_ = false, band_ = first_ = 0; }

  // One clock edge, returns whether unpin is expected in the next cycle
  bool edge(bool flip_valid, int flip_band, bool pair_valid, int pair_line, bool pair_last,
            int& cause) {
    const bool issue = armed_ && !flip_valid;
    const bool passed = watch_ && pair_valid &&
                        ((pair_line == first_ && pair_last) ||
                         (pair_line > first_ && pair_line <= first_ + 15));
    cause = passed ? (pair_line == first_ ? 1 : 2) : ((issue && watch_) ? 3 : 0);
    const bool unpin = passed || (issue && watch_);
    if (issue) {
      watch_ = true;
      first_ = 16 * band_;
    } else if (passed) {
      watch_ = false;
    }
    if (flip_valid) band_ = flip_band;
    armed_ = flip_valid;
    return unpin;
  }

 private:
  bool armed_ = false, watch_ = false;
  int band_ = 0, first_ = 0;
};

// -----------------------------------------------------------------------------
// Trace source: lens geometry or random ranges
// -----------------------------------------------------------------------------
class TraceSource {
 public:
  TraceSource(const Config& cfg, uint32_t seed) : rng_(seed) {
    mode_ = cfg.str("mode", "geometry");
    lines_ = int(cfg.num("lines", 64));
    width_ = int(cfg.num("width", 2160));
    segment_ = int(cfg.num("segment", 16));
    angle_ = cfg.num("angle", 0.0) * M_PI / 180.0;
    scale_ = cfg.num("scale", 1.25);
    chroma_ = cfg.num("chroma", 0.0);
    src_width_ = int(cfg.num("src_width", 2700));
    src_height_ = int(cfg.num("src_height", 2700));
    first_line_ = int(cfg.num("first_line", 0));
    flip_runs_ = int(cfg.num("flip_runs", 0));
    flip_lines_ = int(cfg.num("flip_lines", 4));
    flip_angle_ = cfg.num("flip_angle", 2.0) * M_PI / 180.0;
    flip_shift_ = cfg.num("flip_shift", 20.0);
    restart_every_ = int(cfg.num("restart_every", 0));
    restart_first_only_ = cfg.num("restart_first_only", 0.0);
    max_segments_ = int(cfg.num("max_segments", kStoreSegments));
    overlap_prob_ = cfg.num("channel_overlap_prob", 0.5);
    neighbor_prob_ = cfg.num("neighbor_prob", 0.3);
    interleave_ = int(cfg.num("interleave", 0));
    build_schedule();
  }

  bool done() const { return schedule_index_ >= schedule_.size() && pending_.empty(); }

  // Next segment to offer, built a line at a time
  bool next(Segment& seg) {
    if (pending_.empty()) {
      if (schedule_index_ >= schedule_.size()) return false;
      const LinePlan plan = schedule_[schedule_index_++];
      make_line(plan);
      if (interleave_ > 0 && plan.flip && schedule_index_ < schedule_.size() &&
          !schedule_[schedule_index_].flip) {
        interleave_lines();
      }
    }
    seg = pending_.front();
    return true;
  }
  void consume() { pending_.pop_front(); }

  // After a reset the source drops the rest of its line and restarts both runs
  void reset() {
    pending_.clear();
    restart_normal_ = restart_flip_ = true;
  }

  int segments_per_line() const { return (width_ + segment_ - 1) / segment_; }

 private:
  struct LinePlan {
    bool flip;
    int line;
    bool restart;
  };

  void build_schedule() {
    // Flip runs are spread evenly and interleaved with the lookahead lines
    std::set<int> flip_start;
    for (int r = 0; r < flip_runs_; r++)
      flip_start.insert(int((r + 0.5) * lines_ / std::max(flip_runs_, 1)));
    int flip_left = 0, flip_line = 0;
    for (int i = 0; i < lines_; i++) {
      if (flip_start.count(i)) {
        flip_left = flip_lines_;
        flip_line = first_line_ + i + 8;
        schedule_.push_back({true, flip_line, true});
        flip_line++;
        flip_left--;
      } else if (flip_left > 0) {
        schedule_.push_back({true, flip_line, false});
        flip_line++;
        flip_left--;
      }
      const bool restart = i == 0 || (restart_every_ > 0 && i % restart_every_ == 0);
      schedule_.push_back({false, first_line_ + i, restart});
    }
  }

  // A flip line and the lookahead line after it, in turns of a few segments
  void interleave_lines() {
    std::deque<Segment> flip_line, look_line;
    flip_line.swap(pending_);
    make_line(schedule_[schedule_index_++]);
    look_line.swap(pending_);
    while (!flip_line.empty() || !look_line.empty()) {
      for (auto* line : {&flip_line, &look_line}) {
        for (int i = 0; i < interleave_ && !line->empty(); i++) {
          pending_.push_back(line->front());
          line->pop_front();
        }
      }
    }
  }

  void make_line(const LinePlan& plan) {
    bool restart = plan.restart;
    bool& forced = plan.flip ? restart_flip_ : restart_normal_;
    if (forced) restart = true, forced = false;
    const bool first_only = restart && chance(restart_first_only_);
    int count = segments_per_line();
    if (mode_ == "random") count = 1 + int(rng_() % uint32_t(max_segments_));
    for (int s = 0; s < count; s++) {
      Segment seg;
      seg.frame_tag = (plan.line / 64) & 3;
      seg.flip = plan.flip;
      seg.restart = restart && (!first_only || s == 0);
      seg.line = plan.line & 0xfff;
      seg.segment = s;
      seg.last = s == count - 1;
      for (int c = 0; c < kChannels; c++) {
        if (mode_ != "random") {
          seg.range[c] = geometry_range(plan.flip, plan.line, s, c);
        } else if (s > 0 && chance(neighbor_prob_)) {
          seg.range[c] = neighbor_range(pending_.back().range[c]);
        } else {
          seg.range[c] = random_range(plan.flip, s, c);
        }
      }
      pending_.push_back(seg);
    }
  }

  // Source position of output pixel (x, y) for channel c: scale, rotation and
  // a radial chromatic offset of up to chroma texels at the corners
  void source(bool flip, double x, double y, int c, double& u, double& v) const {
    const double angle = angle_ + (flip ? flip_angle_ : 0.0);
    const double dx = x - width_ / 2.0, dy = y - width_ / 2.0;
    u = src_width_ / 2.0 + scale_ * (std::cos(angle) * dx - std::sin(angle) * dy);
    v = src_height_ / 2.0 + scale_ * (std::sin(angle) * dx + std::cos(angle) * dy);
    if (flip) u += flip_shift_, v -= flip_shift_ / 2;
    const double radius = std::sqrt(dx * dx + dy * dy);
    const double corner = width_ / 2.0 * std::sqrt(2.0);
    if (radius > 0.0 && c != 1) {
      const double offset = (c == 0 ? -1.0 : 1.0) * chroma_ * radius / corner;
      u += offset * dx / radius;
      v += offset * dy / radius;
    }
  }

  // Range of the trace: footprints at the segment's end points x = s * segment
  // and min((s + 1) * segment, width), each texel span floor(u - 1/4) to
  // floor(u + 1/4) + 1 (the interface specification, 5.6)
  Range geometry_range(bool flip, int line, int s, int c) const {
    double umin = 1e9, umax = -1e9, vmin = 1e9, vmax = -1e9;
    const int x0 = s * segment_, x1 = std::min(width_, (s + 1) * segment_);
    for (int x : {x0, x1}) {
      double u, v;
      source(flip, x, line, c, u, v);
      umin = std::min(umin, u), umax = std::max(umax, u);
      vmin = std::min(vmin, v), vmax = std::max(vmax, v);
    }
    const int tiles_x = (src_width_ + 3) / 4, tiles_y = (src_height_ + 3) / 4;
    const int lo_x = int(std::floor((umin - 0.25) / 4.0));
    const int hi_x = int(std::floor((std::floor(umax + 0.25) + 1.0) / 4.0));
    const int lo_y = int(std::floor((vmin - 0.25) / 4.0));
    const int hi_y = int(std::floor((std::floor(vmax + 0.25) + 1.0) / 4.0));
    Range r;
    if (hi_x < 0 || hi_y < 0 || lo_x >= tiles_x || lo_y >= tiles_y) return r;
    r.valid = true;
    r.x0 = std::max(lo_x, 0), r.x1 = std::min(hi_x, tiles_x - 1);
    r.y0 = std::max(lo_y, 0), r.y1 = std::min(hi_y, tiles_y - 1);
    return r;
  }

  // Each range drifts from its previous line, and later channels often
  // overlap the first one so that the cross-channel rule is exercised
  Range random_range(bool flip, int s, int c) {
    Range& r = random_[flip][s][c];
    if (!r.valid || chance(0.05)) {
      r.valid = true;
      r.x0 = int(rng_() % 1000), r.y0 = int(rng_() % 1000);
      r.x1 = std::min(kTileMax, r.x0 + int(rng_() % 8));
      r.y1 = std::min(kTileMax, r.y0 + int(rng_() % 4));
    } else {
      auto drift = [&](int& a) { a = std::clamp(a + int(rng_() % 3) - 1, 0, kTileMax); };
      drift(r.x0), drift(r.x1), drift(r.y0), drift(r.y1);
      if (r.x0 > r.x1) std::swap(r.x0, r.x1);
      if (r.y0 > r.y1) std::swap(r.y0, r.y1);
      if (r.x1 - r.x0 > 9) r.x1 = r.x0 + 9;
      if (r.y1 - r.y0 > 5) r.y1 = r.y0 + 5;
    }
    Range out = r;
    if (c > 0 && chance(overlap_prob_)) {
      out = random_[flip][s][0];
      const int shift_x = int(rng_() % 5) - 2, shift_y = int(rng_() % 3) - 1;
      out.x0 = std::clamp(out.x0 + shift_x, 0, kTileMax);
      out.x1 = std::clamp(out.x1 + shift_x, out.x0, kTileMax);
      out.y0 = std::clamp(out.y0 + shift_y, 0, kTileMax);
      out.y1 = std::clamp(out.y1 + shift_y, out.y0, kTileMax);
    }
    out.valid = !chance(0.05);
    return out;
  }

  // The previous segment's range moved by up to two tiles
  Range neighbor_range(Range r) {
    const int shift_x = int(rng_() % 3), shift_y = int(rng_() % 3) - 1;
    r.x0 = std::clamp(r.x0 + shift_x, 0, kTileMax), r.x1 = std::clamp(r.x1 + shift_x, r.x0, kTileMax);
    r.y0 = std::clamp(r.y0 + shift_y, 0, kTileMax), r.y1 = std::clamp(r.y1 + shift_y, r.y0, kTileMax);
    return r;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  std::mt19937 rng_;
  std::string mode_;
  int lines_, width_, segment_, src_width_, src_height_, first_line_;
  double angle_, scale_, chroma_;
  int flip_runs_, flip_lines_, restart_every_, max_segments_, interleave_;
  double flip_angle_, flip_shift_, restart_first_only_, overlap_prob_, neighbor_prob_;
  std::vector<LinePlan> schedule_;
  size_t schedule_index_ = 0;
  std::deque<Segment> pending_;
  bool restart_normal_ = false, restart_flip_ = false;
  Range random_[2][kStoreSegments][kChannels];
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const Config& cfg, VerilatedContext* context)
      : top_(new Vvgm_cache_prefetch(context)),
        source_(cfg, uint32_t(cfg.num("seed", 1))),
        rng_(uint32_t(cfg.num("seed", 1)) ^ 0x2545f491u),
        cfg_(cfg) {
    trace_valid_prob_ = cfg.num("trace_valid_prob", 1.0);
    probe_ready_prob_ = cfg.num("probe_ready_prob", 1.0);
    stall_prob_ = cfg.num("stall_prob", 0.0);
    stall_max_ = int(cfg.num("stall_max", 200));
    resets_ = int(cfg.num("resets", 0));
    flip_drop_prob_ = cfg.num("flip_drop_prob", 0.0);
    pairs_per_line_ = int(cfg.num("pairs", 0));
    pair_valid_prob_ = cfg.num("pair_valid_prob", 0.7);
    miss_prob_ = cfg.num("miss_prob", 0.0);
    replace_prob_ = cfg.num("replace_prob", 0.0);
    double_issue_prob_ = cfg.num("double_issue_prob", 0.0);
    bands_ = int(cfg.num("bands", 16));
    watchdog_ = uint64_t(cfg.num("watchdog", 20000));
    report_lines_ = int(cfg.num("report_lines", 0));
  }

  ~Bench() { top_->final(); }

  int run() {
    reset(4);
    const uint64_t lines = uint64_t(cfg_.num("lines", 64));
    const uint64_t reset_gap = resets_ ? std::max<uint64_t>(1, lines / uint64_t(resets_ + 1)) : 0;
    uint64_t next_reset_line = reset_gap;
    uint64_t reset_at = 0;

    while (!source_.done() || owed() || top_->prefetch_tag_probe_valid ||
           (pairs_per_line_ && !data_done())) {
      if (failed_) break;
      if (cycle_ - last_progress_ > watchdog_) {
        fail("watchdog: no progress for " + std::to_string(watchdog_) + " cycles");
        break;
      }
      // Reset a few segments into a line
      if (reset_gap && resets_done_ < resets_ && !reset_at && lines_accepted_ >= next_reset_line) {
        reset_at = accepted_ + 1 + rng_() % 20;
      }
      if (reset_at && accepted_ >= reset_at) {
        mid_traffic_reset();
        next_reset_line = lines_accepted_ + reset_gap;
        reset_at = 0;
        continue;
      }
      step();
      // Only tolerant segments may be left once the source is drained
      if (source_.done() && !top_->prefetch_tag_probe_valid && idle_cycles_ > 1000) {
        drain_tolerant();
        for (int kind = 0; kind < 2 && !failed_; kind++) {
          if (!expected_[kind].empty()) {
            fail("segment never completed: " + describe(expected_[kind].front()));
          }
        }
      }
    }
    // Nothing may follow once every expected probe has left
    for (int i = 0; i < 300 && !failed_; i++) step();
    if (failed_) return 1;
    if (top_->prefetch_cache_probe_count != uint32_t(probes_since_reset_))
      return fail("probe count " + std::to_string(top_->prefetch_cache_probe_count) + ", " +
                  std::to_string(probes_since_reset_) + " probes taken since reset"), 1;
    return summarize();
  }

 private:
  struct Expected {
    Segment seg;
    std::multiset<uint32_t> left;
    bool tolerant = false;
    int64_t cut_at = -1;  // flip probes taken when the flip signals fell
    uint64_t accepted_at = 0;
  };

  struct LineStat {
    int probes = 0;
    int tiles = 0;
    bool flip = false;
    bool restart = false;
    int line = 0;
  };

  bool owed() const { return !expected_[0].empty() || !expected_[1].empty(); }

  static std::string describe(const Expected& e) {
    char text[400];
    int n = std::snprintf(text, sizeof text, "line %d segment %d flip %d restart %d, %zu probes missing, ranges",
                  e.seg.line, e.seg.segment, e.seg.flip ? 1 : 0, e.seg.restart ? 1 : 0, e.left.size());
    for (int c = 0; c < kChannels; c++) {
      const Range& r = e.seg.range[c];
      n += std::snprintf(text + n, sizeof text - size_t(n), " %d:[%d..%d]x[%d..%d]", r.valid ? 1 : 0,
                         r.x0, r.x1, r.y0, r.y1);
    }
    return text;
  }

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  void drive_trace(const Segment& seg) {
    auto& bus = top_->coord_cache_trace;
    for (int c = 0; c < kChannels; c++) {
      const Range& r = seg.range[c];
      const int base = c * layout::kRangeW;
      put_bits(bus, base + 0, 10, uint64_t(r.y1));
      put_bits(bus, base + 10, 10, uint64_t(r.x1));
      put_bits(bus, base + 20, 10, uint64_t(r.y0));
      put_bits(bus, base + 30, 10, uint64_t(r.x0));
      put_bits(bus, layout::kChanValid + c, 1, r.valid ? 1 : 0);
    }
    put_bits(bus, layout::kLastSegment, 1, seg.last ? 1 : 0);
    put_bits(bus, layout::kSegment, layout::kSegmentW, uint64_t(seg.segment));
    put_bits(bus, layout::kLine, 12, uint64_t(seg.line));
    put_bits(bus, layout::kRestart, 1, seg.restart ? 1 : 0);
    put_bits(bus, layout::kFlip, 1, seg.flip ? 1 : 0);
    put_bits(bus, layout::kFrameTag, 2, uint64_t(seg.frame_tag));
  }

  // Idle bus contents must not matter
  void drive_trace_idle() {
    auto& bus = top_->coord_cache_trace;
    for (int bit = 0; bit < 149; bit += 32) put_bits(bus, bit, std::min(32, 149 - bit), rng_());
  }

  // Flip signals: raised ahead of each flip run, and dropped at random or once
  // the run has drained. The band follows the data stage.
  void drive_flip(const Segment* offered) {
    if (offered && offered->flip && !flip_valid_ && flip_hold_ == 0) {
      flip_valid_ = true;
      flip_band_ = (data_line_ / 16 + 2) % bands_;
    }
    if (flip_valid_) {
      if (chance(replace_prob_ / 1000.0)) flip_band_ = (flip_band_ + 1) % bands_, replaced_++;
      bool flip_in_flight = offered && offered->flip;
      flip_in_flight = flip_in_flight || !expected_[1].empty();
      const bool drop = chance(flip_drop_prob_ / 100.0);
      // The job issues as the data stage comes near the flip band
      const bool issue = pairs_per_line_ && data_line_ / 16 == (flip_band_ + bands_ - 1) % bands_ &&
                         data_line_ % 16 == 12;
      if (drop || issue || (!flip_in_flight && !pairs_per_line_)) {
        flip_valid_ = false;
        flip_hold_ = 8;
        if (drop) drops_++;
      }
    } else if (flip_hold_ > 0) {
      flip_hold_--;
    } else if (pairs_per_line_ && chance(double_issue_prob_ / 100.0)) {
      // A short arm and issue with no flip trace, to meet a watch in progress
      flip_valid_ = true;
      flip_band_ = (data_line_ / 16 + 1) % bands_;
    }
    top_->timing_flip_valid = flip_valid_;
    top_->timing_flip_band = uint32_t(flip_band_);
  }

  // Data stage: lines of pairs in order, a line sometimes cut short by a miss
  void drive_pairs() {
    pair_valid_ = false;
    if (pairs_per_line_ && !data_done() && chance(pair_valid_prob_)) {
      pair_valid_ = true;
      pair_line_ = data_line_;
      pair_frame_ = int(data_frame_count_ & 3);
      pair_last_ = data_pair_ == pairs_per_line_ - 1;
      uint32_t tag = 0;
      tag |= uint32_t(pair_last_ ? 1 : 0) << layout::kTagLast;
      tag |= uint32_t(2 * data_pair_ & 0xfff) << layout::kTagX;
      tag |= uint32_t(pair_line_ & 0xfff) << layout::kTagLine;
      tag |= rng_() & 0x78;  // epoch
      tag |= uint32_t(data_frame_count_ & 3) << 1;
      top_->data_prefetch_pair_tag = tag;
      data_pair_++;
      if (pair_last_ || (data_pair_ > 1 && chance(miss_prob_ / 100.0))) {
        data_pair_ = 0;
        data_line_ = (data_line_ + 1) % (16 * bands_);
        if (data_line_ == 0) data_frame_count_++;
        data_lines_done_++;
      }
    } else {
      top_->data_prefetch_pair_tag = rng_() & 0x7fffffff;
    }
    top_->data_prefetch_pair_valid = pair_valid_;
  }

  bool data_done() const { return data_lines_done_ >= uint64_t(cfg_.num("lines", 64)); }

  void step() {
    // trace input: a segment stays on the bus until taken
    Segment seg;
    const bool have = source_.next(seg);
    if (have && !presenting_ && chance(trace_valid_prob_)) presenting_ = true;
    top_->coord_cache_trace_valid = presenting_;
    if (presenting_) {
      drive_trace(seg);
    } else {
      drive_trace_idle();
    }
    drive_flip(have ? &seg : nullptr);
    drive_pairs();

    // probe port: random ready with long stalls
    if (stall_left_ > 0) {
      stall_left_--;
      top_->tag_prefetch_probe_ready = 0;
    } else {
      if (chance(stall_prob_)) stall_left_ = 1 + int(rng_() % uint32_t(stall_max_));
      top_->tag_prefetch_probe_ready = chance(probe_ready_prob_);
    }
    top_->clk = 0;
    top_->eval();

    // sample before the edge
    const bool trace_fire = presenting_ && top_->cache_coord_trace_ready;
    const bool probe_fire = top_->prefetch_tag_probe_valid && top_->tag_prefetch_probe_ready;
    std::vector<uint32_t> probe_words;
    for (int word = 0; word < (layout::kProbeBits + 31) / 32; word++)
      probe_words.push_back(top_->prefetch_tag_probe[word]);
    probe_words.push_back(top_->prefetch_tag_probe_frame);
    if (top_->prefetch_tag_probe_valid && !top_->tag_prefetch_probe_ready) {
      if (held_valid_ && probe_words != held_probe_) fail("probe changed while held");
      held_valid_ = true, held_probe_ = probe_words;
      probe_stalls_++;
    } else {
      held_valid_ = false;
    }
    // Flip segments waiting when the flip signals fall may still be served by
    // the probes already queued, and by no later one
    if (flip_was_valid_ && !flip_valid_) {
      for (Expected& e : expected_[1]) {
        if (!e.tolerant) e.tolerant = true, e.cut_at = flip_probes_;
      }
    }
    flip_was_valid_ = flip_valid_;
    // The segment is judged against the pairs that left before this cycle
    const bool seg_passed = trace_fire && line_passed(seg);
    if (pair_valid_) {
      data_seen_ = true;
      data_frame_ = pair_frame_;
      data_pos_line_ = pair_line_;
    }
    if (probe_fire) check_probe(top_->prefetch_tag_probe, int(top_->prefetch_tag_probe_frame));
    check_unpin();
    if (flip_valid_) flip_low_probes_ = 0;

    top_->clk = 1;
    top_->eval();
    cycle_++;

    int cause = 0;
    unpin_expected_ = unpin_model_.edge(flip_valid_, flip_band_, pair_valid_, pair_line_,
                                        pair_last_, cause);
    if (cause) unpin_causes_[cause]++;

    if (trace_fire && seg_passed) {
      model_.skip(seg);
      passed_segments_++;
    } else if (trace_fire) {
      Expected e;
      e.seg = seg;
      int dedup = 0, repeated = 0;
      for (uint32_t key : model_.probes(seg, dedup, repeated)) e.left.insert(key);
      dedup_ += uint64_t(dedup);
      repeated_ += uint64_t(repeated);
      e.accepted_at = cycle_;
      expected_probes_ += e.left.size();
      // A flip segment that arrives while no flip is armed is never probed
      if (seg.flip && !flip_valid_) {
        tolerated_ += e.left.size();
      } else {
        expected_[seg.flip ? 1 : 0].push_back(e);
      }
    }
    if (trace_fire) {
      source_.consume();
      presenting_ = false;
      accepted_++;
      if (seg.last) lines_accepted_++;
      last_progress_ = cycle_;
    }
    if (probe_fire) last_progress_ = cycle_;
    if (pair_valid_) last_progress_ = cycle_;
    idle_cycles_ = (trace_fire || probe_fire) ? 0 : idle_cycles_ + 1;
    for (int kind = 0; kind < 2; kind++) {
      while (!expected_[kind].empty() && expected_[kind].front().left.empty()) complete_front(kind);
    }
  }

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  void complete_front(int kind) {
    const Expected& e = expected_[kind].front();
    if (!e.seg.flip || !e.tolerant) {
      LineStat& stat = line_stats_[{e.seg.flip, e.seg.line}];
      stat.flip = e.seg.flip;
      stat.line = e.seg.line;
      stat.restart = stat.restart || e.seg.restart;
    }
    expected_[kind].pop_front();
  }

  void drain_tolerant() {
    for (auto& queue : expected_) {
      while (!queue.empty() && (queue.front().left.empty() || queue.front().tolerant)) {
        tolerated_ += queue.front().left.size();
        queue.pop_front();
      }
    }
  }

  // A lookahead line is passed once the data stage has reached it, or when the
  // data stage is in the frame after the line's (the interface specification,
  // 6.4)
  bool line_passed(const Segment& seg) const {
    if (seg.flip || !data_seen_) return false;
    return (seg.frame_tag == data_frame_ && seg.line <= data_pos_line_) ||
           seg.frame_tag == ((data_frame_ + 3) & 3);
  }

  // A source waits while its oldest owing segment has been accepted for a
  // while. Cut flip segments no longer count.
  bool waiting(int kind) const {
    for (const Expected& e : expected_[kind]) {
      if (e.left.empty() || e.tolerant) continue;
      return cycle_ >= e.accepted_at + kTurnSettle;
    }
    return false;
  }

  // With both sources waiting, neither takes a long run of probes
  void check_turn(bool pin) {
    const int source = pin ? 1 : 0;
    const bool both = waiting(0) && waiting(1);
    if (both) turn_probes_++;
    if (source != run_source_) run_source_ = source, run_length_ = 0;
    run_length_ = both ? run_length_ + 1 : 0;
    longest_run_ = std::max(longest_run_, run_length_);
    if (run_length_ > kTurnRun)
      fail(std::string(pin ? "flip" : "lookahead") + " probes took " + std::to_string(run_length_) +
           " turns in a row while both sources waited");
  }

  // Every tile of a probe belongs to the oldest segment of its trace that
  // still owes tiles. Each probe is one aligned 2x2-tile window with at most
  // one tile per bank.
  template <typename Words>
  void check_probe(const Words& probe, int frame) {
    const bool pin = get_bits(probe, layout::kProbePin, 1);
    const bool next = get_bits(probe, layout::kProbeNext, 1);
    probes_++;
    probes_since_reset_++;
    if (pin != next) return fail("probe with pin and next_buffer unequal");
    std::vector<std::pair<int, int>> tiles;
    int block_x = -1, block_y = -1;
    for (int b = 0; b < kBanks; b++) {
      const int ty = int(get_bits(probe, layout::kProbeWindow + 20 * b, 10));
      const int tx = int(get_bits(probe, layout::kProbeWindow + 20 * b + 10, 10));
      if (!get_bits(probe, layout::kProbeWindow + layout::kWindowNeed + b, 1)) continue;
      if ((tx & 1) != (b & 1) || (ty & 1) != (b >> 1)) return fail("probe tile in the wrong bank");
      if (block_x >= 0 && (block_x != tx >> 1 || block_y != ty >> 1))
        return fail("probe window is not one aligned 2x2-tile block");
      block_x = tx >> 1, block_y = ty >> 1;
      tiles.push_back({tx, ty});
    }
    if (tiles.empty()) return fail("probe names no tile");
    probe_tiles_ += tiles.size();
    check_turn(pin);
    if (pin) {
      flip_probes_++;
      if (!flip_valid_ && ++flip_low_probes_ > kProbeBuffer)
        return fail("flip probe issued after the flip signals fell");
    }
    auto& queue = expected_[pin ? 1 : 0];
    LineStat* stat = nullptr;
    for (const auto& tile : tiles) {
      const uint32_t key = probe_key(tile.first, tile.second, pin);
      // Segments not cut take the tile first, then those cut by a fall while
      // the probes queued at the fall may still leave
      Expected* owner = nullptr;
      for (Expected& e : queue) {
        if (!e.tolerant && e.left.count(key)) {
          owner = &e;
          break;
        }
      }
      for (Expected& e : queue) {
        if (owner) break;
        const bool may_own = e.cut_at >= 0 && int64_t(flip_probes_) - e.cut_at <= kProbeBuffer;
        if (e.tolerant && may_own && e.left.count(key)) owner = &e;
      }
      if (!owner) {
        char text[200];
        std::snprintf(text, sizeof text, "probe tile (%d, %d) pin %d that no segment owes%s%s",
                      tile.first, tile.second, pin ? 1 : 0, queue.empty() ? "" : ", oldest ",
                      queue.empty() ? "" : describe(queue.front()).c_str());
        return fail(text);
      }
      // Segments ahead of the owner are finished, or cut and given up
      while (&queue.front() != owner) {
        Expected& e = queue.front();
        if (!e.left.empty() && !e.tolerant)
          return fail("probe of a later segment while " + describe(e));
        tolerated_ += e.left.size();
        queue.pop_front();
      }
      Expected& e = queue.front();
      e.left.erase(e.left.find(key));
      if (!pin && frame != e.seg.frame_tag) return fail("probe frame tag differs from its segment's");
      LineStat& line = line_stats_[{e.seg.flip, e.seg.line}];
      line.tiles++;
      line.flip = e.seg.flip;
      line.line = e.seg.line;
      line.restart = line.restart || e.seg.restart;
      if (!stat) stat = &line, line.probes++;
    }
  }

  void check_unpin() {
    const bool got = top_->prefetch_tag_unpin;
    if (got != unpin_expected_) {
      fail(std::string("unpin ") + (got ? "pulsed" : "missing") + " at cycle " +
           std::to_string(cycle_));
    }
    if (got) unpins_++;
  }

  int summarize() {
    std::printf("probes: %llu issued with %llu tiles, %llu flip, %llu tiles expected, %llu tolerated "
                "after a flip drop, %llu passed segments, %llu dropped across channels, %llu left to "
                "the previous segment\n",
                (unsigned long long)probes_, (unsigned long long)probe_tiles_,
                (unsigned long long)flip_probes_, (unsigned long long)expected_probes_,
                (unsigned long long)tolerated_,
                (unsigned long long)passed_segments_,
                (unsigned long long)dedup_, (unsigned long long)repeated_);
    std::printf("unpins: %llu (first line %llu, later line %llu, second issue %llu), flips "
                "dropped %d, replaced %d\n",
                (unsigned long long)unpins_, (unsigned long long)unpin_causes_[1],
                (unsigned long long)unpin_causes_[2], (unsigned long long)unpin_causes_[3],
                drops_, replaced_);
    std::printf("turns: %llu probes taken while both sources waited, longest run of one source %d\n",
                (unsigned long long)turn_probes_, longest_run_);

    // Probes and tiles per lookahead line
    int lines = 0, max_probes = 0, max_line = 0;
    uint64_t total = 0, total_tiles = 0;
    for (const auto& entry : line_stats_) {
      const LineStat& s = entry.second;
      if (s.flip) continue;
      lines++;
      total += uint64_t(s.probes);
      total_tiles += uint64_t(s.tiles);
      if (s.probes > max_probes) max_probes = s.probes, max_line = s.line;
    }
    if (lines) {
      std::printf("lines: %d lookahead lines, %.1f probes with %.1f tiles per line on average, most "
                  "%d probes on line %d, %llu cycles\n",
                  lines, double(total) / lines, double(total_tiles) / lines, max_probes, max_line,
                  (unsigned long long)cycle_);
    }
    // The first line of a run is probed in full, so it is left out here
    int later_lines = 0, later_max = 0;
    uint64_t later_total = 0, later_tiles = 0;
    bool first = true;
    for (const auto& entry : line_stats_) {
      if (entry.second.flip) continue;
      if (first) {
        first = false;
        continue;
      }
      later_lines++;
      later_total += uint64_t(entry.second.probes);
      later_tiles += uint64_t(entry.second.tiles);
      later_max = std::max(later_max, entry.second.probes);
    }
    if (later_lines) {
      std::printf("lines after the first: %.1f probes with %.1f tiles per line on average, at most "
                  "%d probes\n",
                  double(later_total) / later_lines, double(later_tiles) / later_lines, later_max);
    }
    // Flip lines traced in full, whole runs only
    int flip_first = 0;
    uint64_t flip_first_probes = 0, flip_first_tiles = 0;
    for (const auto& entry : line_stats_) {
      if (!entry.second.flip || !entry.second.restart) continue;
      flip_first++;
      flip_first_probes += uint64_t(entry.second.probes);
      flip_first_tiles += uint64_t(entry.second.tiles);
    }
    if (flip_first) {
      std::printf("flip first lines: %d, %.1f probes with %.1f tiles per line on average\n",
                  flip_first, double(flip_first_probes) / flip_first,
                  double(flip_first_tiles) / flip_first);
    }
    const int row_entry = int(cfg_.num("row_entry_line", -1));
    if (row_entry >= 0) {
      auto it = line_stats_.find({false, row_entry});
      const int probes = it == line_stats_.end() ? 0 : it->second.probes;
      const int tiles = it == line_stats_.end() ? 0 : it->second.tiles;
      std::printf("row entry: line %d, %d probes with %d tiles\n", row_entry, probes, tiles);
    }
    int reported = 0;
    for (const auto& entry : line_stats_) {
      if (reported++ >= report_lines_) break;
      std::printf("line %4d%s %d probes with %d tiles\n", entry.second.line,
                  entry.second.flip ? " flip" : "", entry.second.probes, entry.second.tiles);
    }

    // every case the configuration asks for must have occurred
    if (probes_ == 0 && expected_probes_ > 0) return fail("no probe checked"), 1;
    if (expected_probes_ == 0) return fail("the stream asked for no probe"), 1;
    if (cfg_.num("expect_flip_probes", 0) > 0 && flip_probes_ == 0)
      return fail("no flip probe"), 1;
    if (cfg_.num("expect_dedup", 0) > 0 && dedup_ == 0)
      return fail("no tile was dropped across channels"), 1;
    if (cfg_.num("expect_passed", 0) > 0 && passed_segments_ == 0)
      return fail("no segment arrived for a passed line"), 1;
    if (cfg_.num("expect_neighbor", 0) > 0 && repeated_ == 0)
      return fail("no tile was left to the previous segment"), 1;
    if (cfg_.num("expect_unpins", 0) > 0) {
      for (int cause = 1; cause <= 3; cause++) {
        if (unpin_causes_[cause] == 0) {
          return fail("unpin cause " + std::to_string(cause) + " never occurred"), 1;
        }
      }
    }
    if (cfg_.num("expect_turns", 0) > 0 && turn_probes_ == 0)
      return fail("both sources never waited at once"), 1;
    if (stall_prob_ > 0 && probe_stalls_ == 0) return fail("probe port never stalled"), 1;
    if (flip_drop_prob_ > 0 && drops_ == 0) return fail("no flip was dropped"), 1;
    if (resets_done_ != resets_) return fail("not every reset was applied"), 1;
    std::printf("PASS %llu segments, %llu probes, %llu cycles, %d resets, %llu probe stall "
                "cycles\n",
                (unsigned long long)accepted_, (unsigned long long)probes_,
                (unsigned long long)cycle_, resets_done_, (unsigned long long)probe_stalls_);
    return 0;
  }

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Every segment in flight is lost, and a segment of the next line is offered
  // in the first cycle after the reset ends.
  void mid_traffic_reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < 3; i++) {
      top_->coord_cache_trace_valid = 1;
      top_->tag_prefetch_probe_ready = chance(0.5);
      tick();
      if (top_->cache_coord_trace_ready || top_->prefetch_tag_probe_valid ||
          top_->prefetch_tag_unpin)
        fail("trace ready, probe valid or unpin high in reset");
    }
    expected_[0].clear();
    expected_[1].clear();
    data_seen_ = false;
    probes_since_reset_ = 0;
    source_.reset();
    model_.reset();
    unpin_model_.reset();
    unpin_expected_ = false;
    flip_valid_ = false;
    flip_was_valid_ = false;
    flip_hold_ = 0;
    presenting_ = true;
    held_valid_ = false;
    resets_done_++;
    top_->rst_n = 1;
    last_progress_ = cycle_;
  }

  // rst_n falls after time zero, so the flops see the edge
  void reset(int cycles) {
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 0;
    top_->coord_cache_trace_valid = 0;
    top_->tag_prefetch_probe_ready = 0;
    top_->timing_flip_valid = 0;
    top_->data_prefetch_pair_valid = 0;
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) tick();
    top_->rst_n = 1;
    last_progress_ = cycle_;
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  void fail(const std::string& text) {
    if (!failed_) std::printf("FAIL %s at cycle %llu\n", text.c_str(), (unsigned long long)cycle_);
    failed_ = true;
  }

  std::unique_ptr<Vvgm_cache_prefetch> top_;
  TraceSource source_;
  AddedTileModel model_;
  UnpinModel unpin_model_;
  std::mt19937 rng_;
  const Config& cfg_;

  double trace_valid_prob_, probe_ready_prob_, stall_prob_, flip_drop_prob_;
  double pair_valid_prob_, miss_prob_, replace_prob_, double_issue_prob_;
  int stall_max_, resets_, pairs_per_line_, bands_, report_lines_;
  uint64_t watchdog_;

  std::deque<Expected> expected_[2];  // lookahead, flip
  std::map<std::pair<bool, int>, LineStat> line_stats_;
  bool presenting_ = false;
  bool held_valid_ = false;
  std::vector<uint32_t> held_probe_;
  int stall_left_ = 0;

  bool flip_valid_ = false, flip_was_valid_ = false;
  int flip_band_ = 0, flip_hold_ = 0, drops_ = 0, replaced_ = 0, flip_low_probes_ = 0;
  bool pair_valid_ = false, pair_last_ = false, unpin_expected_ = false;
  int pair_line_ = 0, data_line_ = 0, data_pair_ = 0;
  bool data_seen_ = false;
  int data_frame_ = 0, data_pos_line_ = 0, pair_frame_ = 0;
  uint64_t data_frame_count_ = 0;
  uint64_t passed_segments_ = 0;
  uint64_t data_lines_done_ = 0;
  uint64_t unpin_causes_[4] = {0, 0, 0, 0};

  uint64_t cycle_ = 0, last_progress_ = 0, idle_cycles_ = 0, accepted_ = 0, lines_accepted_ = 0;
  uint64_t probes_ = 0, flip_probes_ = 0, expected_probes_ = 0, tolerated_ = 0, dedup_ = 0;
  uint64_t repeated_ = 0, probes_since_reset_ = 0, probe_tiles_ = 0, turn_probes_ = 0;
  int run_source_ = -1, run_length_ = 0, longest_run_ = 0;
  uint64_t unpins_ = 0, probe_stalls_ = 0;
  int resets_done_ = 0;
  bool failed_ = false;
};

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  if (argc < 2 || argv[1][0] == '+') {
    std::printf("FAIL usage: %s case.txt [+verilator+...]\n", argv[0]);
    return 1;
  }
  Config cfg;
  if (!cfg.load(argv[1])) {
    std::printf("FAIL cannot read case %s\n", argv[1]);
    return 1;
  }
  if (cfg.unknown_keys()) return 1;
  const int width = int(cfg.num("width", 2160));
  const int segment = int(cfg.num("segment", 16));
  if ((segment != 8 && segment != 16) || width < 16 || (width + segment - 1) / segment > kStoreSegments) {
    std::printf("FAIL segments of 8 or 16 pixels, at most %d per line\n", kStoreSegments);
    return 1;
  }
  std::printf("case %s\n", cfg.str("name", argv[1]).c_str());
  int status;
  {
    Bench bench(cfg, context.get());
    status = bench.run();
  }
  return status;
}
