// =============================================================================
// tb_filter.cpp : bilinear filter unit testbench
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vvgm_filter.h"
#include "tb_common.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Bit fields of the packed structures, least significant first
// -----------------------------------------------------------------------------
namespace layout {
// cache_window_t, 2192 bits, channel window c from bit 640c
constexpr int kTexelW = 10;
constexpr int kChanWinW = 640;
constexpr int kWinSel = 1920;
constexpr int kSelW = 33;
constexpr int kWinBorderColor = 2118;
constexpr int kWinPoison = 2148;
constexpr int kWinChanValid = 2154;
constexpr int kWinLast = 2160;
constexpr int kWinTag = 2161;
constexpr int kWinBits = 2192;
// footprint_sel_t, from bit 0: fy, fx, outside, y1, y0, x1, x0, serve
constexpr int kSelFy = 0;
constexpr int kSelFx = 8;
constexpr int kSelOutside = 16;
constexpr int kSelY1 = 20;
constexpr int kSelY0 = 23;
constexpr int kSelX1 = 26;
constexpr int kSelX0 = 29;
constexpr int kSelServe = 32;
// pixel_pair_t, 91 bits
constexpr int kPairRgb1 = 30;
constexpr int kPairTag = 60;
constexpr int kTagW = 31;
}  // namespace layout

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
constexpr int kFootprints = 6;
constexpr int kChannels = 3;

struct Select {
  bool serve = false;
  int x0 = 0, x1 = 0, y0 = 0, y1 = 0;
  int outside = 0;
  int fx = 0, fy = 0;
};

struct Window {
  uint64_t tag = 0;
  bool last = false;
  int chan_valid = 0;
  int poison = 0;
  uint32_t border = 0;
  Select sel[kFootprints];
  uint16_t texel[kChannels][2][2][16] = {};

  int at(int channel, int ox, int oy) const {
    return texel[channel][oy / 4][ox / 4][4 * (oy % 4) + ox % 4];
  }
};

struct Pair {
  uint64_t tag = 0;
  uint32_t rgb[2] = {0, 0};
};

// -----------------------------------------------------------------------------
// Reference filter, written from the interface specification
// -----------------------------------------------------------------------------
static int component(uint32_t rgb30, int channel) { return int((rgb30 >> (10 * channel)) & 1023u); }

static int bilinear(int t00, int t01, int t10, int t11, int fx, int fy) {
  const uint64_t sum = uint64_t(256 - fx) * uint64_t(256 - fy) * uint64_t(t00) +
                       uint64_t(fx) * uint64_t(256 - fy) * uint64_t(t01) +
                       uint64_t(256 - fx) * uint64_t(fy) * uint64_t(t10) +
                       uint64_t(fx) * uint64_t(fy) * uint64_t(t11) + 32768u;
  return int(sum >> 16);
}

// Footprint cases seen by the scoreboard
struct Tally {
  uint64_t filtered = 0, invalid = 0, poisoned = 0, unserved = 0, twice = 0, outside = 0;
};

// Expected pair from the reference filter and the window format
static Pair expected_pair(const std::vector<Window>& windows, Tally& tally) {
  Pair pair;
  pair.tag = windows.back().tag;
  for (int f = 0; f < kFootprints; f++) {
    const int channel = f % kChannels;
    const Window* serving = nullptr;
    int serves = 0;
    for (const Window& w : windows)
      if (w.sel[f].serve) serving = &w, serves++;
    if (serves > 1) tally.twice++;
    if (!serving) tally.unserved++;

    int value = component(windows.back().border, channel);
    if (serving && ((serving->chan_valid >> f) & 1) && !((serving->poison >> f) & 1)) {
      const Select& s = serving->sel[f];
      const int border = component(serving->border, channel);
      auto corner = [&](int index, int ox, int oy) {
        return ((s.outside >> index) & 1) ? border : serving->at(channel, ox, oy);
      };
      value = bilinear(corner(0, s.x0, s.y0), corner(1, s.x1, s.y0),
                                  corner(2, s.x0, s.y1), corner(3, s.x1, s.y1), s.fx, s.fy);
      tally.filtered++;
      if (s.outside) tally.outside++;
    } else if (serving) {
      value = component(serving->border, channel);
      if (!((serving->chan_valid >> f) & 1)) tally.invalid++;
      else tally.poisoned++;
    }
    pair.rgb[f / kChannels] |= uint32_t(value) << (10 * channel);
  }
  return pair;
}

class Stimulus {
 public:
  Stimulus(const CaseSettings& cfg, uint32_t seed) : rng_(seed) {
    windows_min_ = int(cfg.num("windows_min", 1));
    windows_max_ = int(cfg.num("windows_max", 4));
    outside_prob_ = cfg.num("outside_prob", 0.1);
    invalid_prob_ = cfg.num("invalid_prob", 0.05);
    poison_prob_ = cfg.num("poison_prob", 0.05);
    unserved_prob_ = cfg.num("unserved_prob", 0.05);
    edge_prob_ = cfg.num("edge_prob", 0.2);
    flat_prob_ = cfg.num("flat_prob", 0.0);
    twice_prob_ = cfg.num("twice_prob", 0.0);
  }

  std::vector<Window> pair() {
    const int count = windows_min_ + int(rng_() % uint32_t(windows_max_ - windows_min_ + 1));
    std::vector<Window> windows(count);

    // pair-level fields
    const uint64_t tag = rng_() & ((1ull << layout::kTagW) - 1);
    const uint32_t border = rng_() & 0x3fffffff;
    int chan_valid = 0;
    for (int f = 0; f < kFootprints; f++)
      if (!chance(invalid_prob_)) chan_valid |= 1 << f;
    // A footprint can also be served by an earlier window, and the last one
    // that serves it decides.
    int serving[kFootprints], earlier[kFootprints];
    for (int f = 0; f < kFootprints; f++) {
      serving[f] = chance(unserved_prob_) ? -1 : int(rng_() % uint32_t(count));
      earlier[f] = (serving[f] > 0 && chance(twice_prob_)) ? int(rng_() % uint32_t(serving[f])) : -1;
    }

    for (int i = 0; i < count; i++) {
      Window& w = windows[i];
      w.tag = tag;
      w.last = (i == count - 1);
      w.chan_valid = chan_valid;
      w.border = border;
      // Each channel window holds its own tiles
      const bool flat = chance(flat_prob_);
      const uint32_t flat_texel = rng_() & 0x3fffffff;
      for (int c = 0; c < kChannels; c++)
        for (auto& row : w.texel[c])
          for (auto& tile : row)
            for (auto& t : tile) t = uint16_t(component(flat ? flat_texel : rng_(), c));
      for (int f = 0; f < kFootprints; f++) {
        if (chance(poison_prob_)) w.poison |= 1 << f;
        Select& s = w.sel[f];
        s.serve = (serving[f] == i) || (earlier[f] == i);
        s.x0 = int(rng_() % 8);
        s.y0 = int(rng_() % 8);
        // Mostly a neighbour, as in a real footprint, otherwise any position
        s.x1 = chance(0.8) ? std::min(s.x0 + 1, 7) : int(rng_() % 8);
        s.y1 = chance(0.8) ? std::min(s.y0 + 1, 7) : int(rng_() % 8);
        s.outside = chance(outside_prob_) ? int(rng_() % 16) : 0;
        s.fx = fraction();
        s.fy = fraction();
      }
    }
    return windows;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

 private:
  int fraction() {
    if (chance(edge_prob_)) {
      static const int kEdges[] = {0, 1, 127, 128, 254, 255};
      return kEdges[rng_() % 6];
    }
    return int(rng_() % 256);
  }

  std::mt19937 rng_;
  int windows_min_, windows_max_;
  double outside_prob_, invalid_prob_, poison_prob_, unserved_prob_, edge_prob_, flat_prob_,
      twice_prob_;
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const CaseSettings& cfg, VerilatedContext* context)
      : top_(new Vvgm_filter(context)), stim_(cfg, uint32_t(cfg.num("seed", 1))),
        rng_(uint32_t(cfg.num("seed", 1)) ^ 0x5a5a5a5au), cfg_(cfg) {
    pairs_ = int(cfg.num("pairs", 2000));
    in_valid_prob_ = cfg.num("in_valid_prob", 0.8);
    out_ready_prob_ = cfg.num("out_ready_prob", 0.8);
    resets_ = int(cfg.num("resets", 0));
    throughput_ = cfg.num("check_throughput", 0) != 0;
    watchdog_ = uint64_t(cfg.num("watchdog", 2000));
  }

  ~Bench() { top_->final(); }

  int run() {
    reset(4);
    uint64_t reset_gap = resets_ ? uint64_t(pairs_) * 2 / uint64_t(resets_ + 1) : 0;
    uint64_t next_reset = reset_gap ? cycle_ + reset_gap : 0;

    while (sent_pairs_ < pairs_ || current_.size() || !expected_.empty()) {
      if (failed_) break;
      if (cycle_ - last_progress_ > watchdog_) {
        fail("watchdog: no progress for " + std::to_string(watchdog_) + " cycles");
        break;
      }
      if (next_reset && cycle_ >= next_reset && resets_done_ < resets_) {
        mid_traffic_reset();
        next_reset = cycle_ + reset_gap;
        continue;
      }
      step();
    }

    if (failed_) return 1;
    if (checked_ == 0) return fail("no pair was checked"), 1;

    // every case the configuration asks for must have occurred
    std::printf("footprints: %llu filtered, %llu with outside texels, %llu invalid, %llu poisoned, "
                "%llu unserved, %llu served twice\n",
                (unsigned long long)tally_.filtered, (unsigned long long)tally_.outside,
                (unsigned long long)tally_.invalid, (unsigned long long)tally_.poisoned,
                (unsigned long long)tally_.unserved, (unsigned long long)tally_.twice);
    const struct {
      const char* key;
      double fallback;
      uint64_t count;
    } wanted[] = {{"outside_prob", 0.1, tally_.outside},
                  {"invalid_prob", 0.05, tally_.invalid},
                  {"poison_prob", 0.05, tally_.poisoned},
                  {"unserved_prob", 0.05, tally_.unserved},
                  {"twice_prob", 0.0, tally_.twice}};
    for (const auto& w : wanted)
      if (cfg_.num(w.key, w.fallback) > 0.0 && w.count == 0)
        return fail(std::string("no footprint exercised ") + w.key), 1;
    if (throughput_) {
      const double rate = double(accepted_) / double(offered_cycles_);
      std::printf("throughput: %.4f windows per offered cycle, %llu stall cycles\n", rate,
                  (unsigned long long)in_stalls_);
      if (in_stalls_ != 0) return fail("backpressure while the line buffer was ready"), 1;
    }
    std::printf("PASS %llu pairs, %llu windows, %llu cycles, %d resets, %llu input stalls, "
                "%llu output stalls\n",
                (unsigned long long)checked_, (unsigned long long)accepted_,
                (unsigned long long)cycle_, resets_done_, (unsigned long long)in_stalls_,
                (unsigned long long)out_stalls_);
    return 0;
  }

 private:
  void drive_window(const Window& w) {
    auto& bus = top_->cache_filter_window;
    for (int c = 0; c < kChannels; c++)
      for (int i = 0; i < 2; i++)
        for (int j = 0; j < 2; j++)
          for (int k = 0; k < 16; k++)
            put_bits(bus, c * layout::kChanWinW + ((i * 2 + j) * 16 + k) * layout::kTexelW,
                     layout::kTexelW, w.texel[c][i][j][k]);
    for (int f = 0; f < kFootprints; f++) {
      const Select& s = w.sel[f];
      const int base = layout::kWinSel + f * layout::kSelW;
      put_bits(bus, base + layout::kSelFy, 8, uint64_t(s.fy));
      put_bits(bus, base + layout::kSelFx, 8, uint64_t(s.fx));
      put_bits(bus, base + layout::kSelOutside, 4, uint64_t(s.outside));
      put_bits(bus, base + layout::kSelY1, 3, uint64_t(s.y1));
      put_bits(bus, base + layout::kSelY0, 3, uint64_t(s.y0));
      put_bits(bus, base + layout::kSelX1, 3, uint64_t(s.x1));
      put_bits(bus, base + layout::kSelX0, 3, uint64_t(s.x0));
      put_bits(bus, base + layout::kSelServe, 1, s.serve ? 1 : 0);
    }
    put_bits(bus, layout::kWinBorderColor, 30, w.border);
    put_bits(bus, layout::kWinPoison, 6, uint64_t(w.poison));
    put_bits(bus, layout::kWinChanValid, 6, uint64_t(w.chan_valid));
    put_bits(bus, layout::kWinLast, 1, w.last ? 1 : 0);
    put_bits(bus, layout::kWinTag, layout::kTagW, w.tag);
  }

  // Garbage on an idle bus must not matter
  void drive_idle() {
    auto& bus = top_->cache_filter_window;
    for (int bit = 0; bit < layout::kWinBits; bit += 32)
      put_bits(bus, bit, std::min(32, layout::kWinBits - bit), rng_());
  }

  void step() {
    // input side: a window stays on the bus until taken
    if (!presenting_) {
      if (current_.empty() && sent_pairs_ < pairs_) {
        current_ = stim_.pair();
        window_index_ = 0;
        expected_.push_back(expected_pair(current_, tally_));
        sent_pairs_++;
      }
      if (!current_.empty() && stim_.chance(in_valid_prob_)) presenting_ = true;
    }
    top_->cache_filter_valid = presenting_;
    if (presenting_) {
      drive_window(current_[window_index_]);
    } else {
      drive_idle();
    }
    top_->lb_filter_ready = stim_.chance(out_ready_prob_);
    top_->clk = 0;
    top_->eval();

    // sample before the edge
    const bool in_fire = presenting_ && top_->filter_cache_ready;
    const bool out_fire = top_->filter_lb_valid && top_->lb_filter_ready;
    if (presenting_) {
      offered_cycles_++;
      // ready is a flop and rises in the second cycle after reset
      if (!top_->filter_cache_ready && cycle_ > release_cycle_) in_stalls_++;
    }
    if (top_->filter_lb_valid && !top_->lb_filter_ready) out_stalls_++;
    if (out_fire) check_output();

    top_->clk = 1;
    top_->eval();
    cycle_++;

    if (in_fire) {
      accepted_++;
      last_progress_ = cycle_;
      presenting_ = false;
      window_index_++;
      if (window_index_ == int(current_.size())) current_.clear();
    }
    if (out_fire) last_progress_ = cycle_;
  }

  void check_output() {
    Pair got;
    got.rgb[0] = uint32_t(get_bits(top_->filter_lb_pair, 0, 30));
    got.rgb[1] = uint32_t(get_bits(top_->filter_lb_pair, layout::kPairRgb1, 30));
    got.tag = get_bits(top_->filter_lb_pair, layout::kPairTag, layout::kTagW);
    if (expected_.empty()) {
      fail("pair out with none expected");
      return;
    }
    const Pair want = expected_.front();
    expected_.pop_front();
    if (got.tag != want.tag || got.rgb[0] != want.rgb[0] || got.rgb[1] != want.rgb[1]) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "MISMATCH pair %llu: tag %08llx rgb %08x %08x, expected tag %08llx rgb %08x "
                    "%08x",
                    (unsigned long long)checked_, (unsigned long long)got.tag, got.rgb[0],
                    got.rgb[1], (unsigned long long)want.tag, want.rgb[0], want.rgb[1]);
      fail(text);
      return;
    }
    checked_++;
  }

  // Reset with traffic in flight. Every pair in flight is lost, and a new pair
  // is offered in the first cycle after the reset ends.
  void mid_traffic_reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < 3; i++) {
      top_->cache_filter_valid = 0;
      top_->lb_filter_ready = stim_.chance(0.5);
      tick();
      if (top_->filter_cache_ready || top_->filter_lb_valid) fail("ready or valid high in reset");
    }
    expected_.clear();
    current_.clear();
    presenting_ = false;
    resets_done_++;
    top_->rst_n = 1;
    release_cycle_ = cycle_;

    // first cycle out of reset
    current_ = stim_.pair();
    window_index_ = 0;
    expected_.push_back(expected_pair(current_, tally_));
    sent_pairs_++;
    presenting_ = true;
    last_progress_ = cycle_;
  }

  // rst_n falls after time zero, so the flops see the edge
  void reset(int cycles) {
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 0;
    top_->cache_filter_valid = 0;
    top_->lb_filter_ready = 0;
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) tick();
    top_->rst_n = 1;
    release_cycle_ = cycle_;
    last_progress_ = cycle_;
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  void fail(const std::string& text) {
    if (!failed_) std::printf("FAIL %s at cycle %llu\n", text.c_str(), (unsigned long long)cycle_);
    failed_ = true;
  }

  std::unique_ptr<Vvgm_filter> top_;
  Stimulus stim_;
  std::mt19937 rng_;
  const CaseSettings& cfg_;
  Tally tally_;
  int pairs_ = 0;
  double in_valid_prob_ = 1.0, out_ready_prob_ = 1.0;
  int resets_ = 0, resets_done_ = 0;
  bool throughput_ = false;
  uint64_t watchdog_ = 0;

  std::vector<Window> current_;
  int window_index_ = 0;
  bool presenting_ = false;
  int sent_pairs_ = 0;
  std::deque<Pair> expected_;

  uint64_t cycle_ = 0, last_progress_ = 0, release_cycle_ = 0;
  uint64_t accepted_ = 0, offered_cycles_ = 0, checked_ = 0;
  uint64_t in_stalls_ = 0, out_stalls_ = 0;
  bool failed_ = false;
};

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  if (argc < 2 || argv[1][0] == '+') {
    std::printf("FAIL usage: %s case.txt [+verilator+...]\n", argv[0]);
    return 1;
  }
  CaseSettings cfg;
  if (!cfg.load(argv[1])) {
    std::printf("FAIL cannot read case %s\n", argv[1]);
    return 1;
  }
  if (cfg.unknown_keys({"name", "seed", "pairs", "windows_min", "windows_max", "in_valid_prob",
                        "out_ready_prob", "outside_prob", "invalid_prob", "poison_prob", "unserved_prob",
                        "edge_prob", "flat_prob", "twice_prob", "resets", "check_throughput", "watchdog"}))
    return 1;
  const int windows_min = int(cfg.num("windows_min", 1));
  const int windows_max = int(cfg.num("windows_max", 4));
  if (windows_min < 1 || windows_max > 4 || windows_min > windows_max) {
    std::printf("FAIL windows per pair must lie within 1 to 4\n");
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
