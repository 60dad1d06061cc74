// =============================================================================
// cache_fill_model.cpp : texel cache fills on the full-size scenario
// =============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "vgm_cache_model.h"
#include "vgm_gen.h"
#include "vgm_warp.h"

using namespace vgm;

namespace {

// -----------------------------------------------------------------------------
// Case file
// -----------------------------------------------------------------------------
class Cases {
 public:
  explicit Cases(const std::string& path) {
    std::ifstream file(path);
    if (!file) throw std::runtime_error("cannot read " + path);
    std::string line;
    while (std::getline(file, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      std::string key, value;
      if (!(fields >> key)) continue;
      std::getline(fields, value);
      value.erase(0, value.find_first_not_of(" \t"));
      values_[key] = value;
    }
  }
  double real(const std::string& key, double fallback) const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : std::stod(found->second);
  }
  int number(const std::string& key, int fallback) const { return int(real(key, fallback)); }
  std::string text(const std::string& key, const std::string& fallback) const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : found->second;
  }

 private:
  std::map<std::string, std::string> values_;
};

// -----------------------------------------------------------------------------
// Head path
// -----------------------------------------------------------------------------
// The random walk of the top-level performance test: a start between three
// quarters of max_degrees and max_degrees, then at most per_band of turn per
// band, and shift and perspective drifting by up to drift of their ranges per
// band. Every late_every-th band takes a late pose, a further step of up to
// per_band on that band's turn.
struct HeadPath {
  double max_degrees = 0, per_band = 0, drift = 0, max_shift = 0, max_perspective = 0;
  double start_sign = 0.0;  // the drawn sign when zero
  bool   start_given = false;
  double start_degrees = 0.0;
  bool   started = false;
  std::array<double, 5> at{};  // degrees, shift x, shift y, p20, p21

  double step(std::mt19937_64& random, double value, double limit, double size) const {
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    return std::clamp(value + size * unit(random), -limit, limit);
  }

  void next(std::mt19937_64& random) {
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    if (!started) {
      double sign = unit(random) < 0.0 ? -1.0 : 1.0;
      at[0]       = (start_sign != 0.0 ? start_sign : sign) * max_degrees * (0.875 + 0.125 * unit(random));
      if (start_given) at[0] = start_degrees;
    }
    else
      at[0] = step(random, at[0], max_degrees, per_band);
    started = true;
    at[1]   = step(random, at[1], max_shift, max_shift * drift);
    at[2]   = step(random, at[2], max_shift, max_shift * drift);
    at[3]   = step(random, at[3], max_perspective, max_perspective * drift);
    at[4]   = step(random, at[4], max_perspective, max_perspective * drift);
  }

  Homography pose(double degrees, double cx, double cy) const {
    return shifted_homography(degrees, cx, cy, at[3], at[4], at[1], at[2]);
  }
};

// -----------------------------------------------------------------------------
// Scenario
// -----------------------------------------------------------------------------
// A flip takes effect at band, its trace starting at start_line with the flip
// pose and again at restart_line with the band's own pose, which the pose
// source sends in the middle of the band before. Lines are counted over the
// whole run.
struct Flip {
  int        band = 0, first_line = 0, start_line = 0, restart_line = 0, buffer = 0;
  Homography first_pose, restart_pose;
};

struct Scenario {
  std::string             name;
  int                     h_active, v_active, width, height, frames, lookahead, bands_per_frame;
  uint32_t                w_min = 0x1000;
  Mesh                    mesh, padded;
  std::vector<Homography> band;  // frames x bands
  std::vector<double>     band_degrees;
  std::vector<int>        band_buffer;
  std::vector<uint8_t>    band_fresh;  // H_prev is H_b
  std::vector<Flip>       flips;

  int lines() const { return frames * v_active; }
  int band_of(int line) const { return line / v_active * bands_per_frame + line % v_active / kBandLines; }

  LineHomography line_homography(int line) const {
    int               b        = band_of(line);
    const Homography& current  = band[size_t(b)];
    const Homography& previous = band_fresh[size_t(b)] ? current : band[size_t(b) - 1];
    return interpolate_line(previous, current, line % v_active % kBandLines);
  }
};

void line_coords(const Scenario& scenario, const LineHomography& hom, int y, std::vector<Coord>& coords) {
  coords.resize(size_t(3 * scenario.h_active));
  for (int x = 0; x < scenario.h_active; ++x)
    for (int k = 0; k < kChannels; ++k)
      coords[size_t(3 * x + k)] = warp_coord(scenario.mesh, hom, x, y, k, scenario.w_min);
}

void line_trace(const Scenario& scenario, const LineHomography& hom, int y, std::vector<SegmentRanges>& trace) {
  int segments = scenario.h_active / kTraceSegment;
  trace.assign(size_t(segments), SegmentRanges{});
  std::vector<std::array<Coord, kChannels>> ends(size_t(segments) + 1);
  for (int e = 0; e <= segments; ++e)
    for (int k = 0; k < kChannels; ++k)
      ends[size_t(e)][size_t(k)] =
          warp_coord(scenario.padded, hom, std::min(e * kTraceSegment, scenario.h_active), y, k, scenario.w_min);
  for (int s = 0; s < segments; ++s)
    for (int k = 0; k < kChannels; ++k)
      trace[size_t(s)][size_t(k)] = trace_range(ends[size_t(s)][size_t(k)], ends[size_t(s) + 1][size_t(k)],
                                                scenario.width, scenario.height);
}

void line_coords(const Scenario& scenario, int line, std::vector<Coord>& coords) {
  line_coords(scenario, scenario.line_homography(line), line % scenario.v_active, coords);
}

void line_trace(const Scenario& scenario, int line, std::vector<SegmentRanges>& trace) {
  line_trace(scenario, scenario.line_homography(line), line % scenario.v_active, trace);
}

// -----------------------------------------------------------------------------
// Set pressure
// -----------------------------------------------------------------------------
// Tiles of the last four lines counted per bank and set. Tiles of a set beyond
// its ways are refetched within four lines whatever the replacement does.
class SetPressure {
 public:
  explicit SetPressure(const CacheOrganization& organization)
      : organization_(organization), stamp_(kLineKeys, 0), count_(size_t(4 * organization.sets), 0) {}

  void add(const std::vector<uint32_t>& tiles) {
    history_.push_back(tiles);
    if (history_.size() > 4) history_.pop_front();
    if (history_.size() < 4) return;
    ++epoch_;
    std::fill(count_.begin(), count_.end(), 0);
    for (const auto& line : history_)
      for (uint32_t key : line)
        if (stamp_[key] != epoch_) {
          stamp_[key] = epoch_;
          ++window_;
          ++count_[size_t(cache_bank(key, organization_) * organization_.sets + cache_set(key, organization_))];
        }
    for (int count : count_)
      if (count > organization_.ways) {
        ++over_;
        excess_ += count - organization_.ways;
      }
    ++samples_;
  }

  void print() const {
    if (organization_.index == SetIndex::kSkewed || organization_.groups == 2) {
      std::printf("  set pressure: not defined for a skewed index or two groups\n");
      return;
    }
    double samples = double(std::max<int64_t>(1, samples_));
    std::printf("  set pressure over lines y-3..y: %.1f tiles, %.1f of %d sets above %d ways, %.1f tiles beyond "
                "the ways\n",
                window_ / samples, over_ / samples, 4 * organization_.sets, organization_.ways, excess_ / samples);
  }

 private:
  CacheOrganization                 organization_;
  std::vector<uint32_t>             stamp_;
  std::vector<int>                  count_;
  std::deque<std::vector<uint32_t>> history_;
  uint32_t                          epoch_ = 0;
  int64_t                           samples_ = 0, window_ = 0, over_ = 0, excess_ = 0;
};

// -----------------------------------------------------------------------------
// Run and report
// -----------------------------------------------------------------------------
struct Summary {
  int64_t     lines = 0;
  LineFigures total;
  int64_t     peak_set = 0, peak_prefetch = 0, peak_fresh = 0;
};

void add(Summary& summary, const LineFigures& line) {
  LineFigures& t = summary.total;
  ++summary.lines;
  t.pairs += line.pairs;
  t.requests += line.requests;
  for (int i = 0; i <= kChannels; ++i) {
    t.touched[i] += line.touched[i];
    t.fresh[i] += line.fresh[i];
    t.lru_fills[i] += line.lru_fills[i];
    t.set_fills[i] += line.set_fills[i];
    t.demand_fills[i] += line.demand_fills[i];
  }
  t.probes += line.probes;
  t.probe_fills += line.probe_fills;
  t.reference_demand += line.reference_demand;
  t.reference_probe_fills += line.reference_probe_fills;
  summary.peak_set      = std::max(summary.peak_set, line.set_fills[kShared]);
  summary.peak_prefetch = std::max(summary.peak_prefetch, line.prefetch_total());
  summary.peak_fresh    = std::max(summary.peak_fresh, line.fresh[kShared]);
}

void print_summary(const Scenario& scenario, int frame, const Summary& summary) {
  const LineFigures& t = summary.total;
  double lines = double(std::max<int64_t>(1, summary.lines));
  double pairs = double(std::max<int64_t>(1, t.pairs));
  std::printf("\n%s, frame %d, %lld lines, %.3f requests per pair\n", scenario.name.c_str(), frame,
              (long long)summary.lines, double(t.requests) / pairs);
  std::printf("  %-34s %9s %9s %9s %9s %10s\n", "per line, mean", "red", "green", "blue", "shared", "per pair");
  auto row = [&](const char* name, const int64_t* values) {
    std::printf("  %-34s %9.1f %9.1f %9.1f %9.1f %10.4f\n", name, values[0] / lines, values[1] / lines,
                values[2] / lines, values[kShared] / lines, values[kShared] / pairs);
  };
  row("tiles touched", t.touched);
  row("new tiles, (a) compulsory fills", t.fresh);
  row("(b) fully associative LRU fills", t.lru_fills);
  row("(c) organization fills", t.set_fills);
  row("(d) demand fills with lookahead", t.demand_fills);
  std::printf("  %-34s %9s %9s %9s %9.1f %10.4f\n", "(d) probe fills", "", "", "", t.probe_fills / lines,
              t.probe_fills / pairs);
  std::printf("  %-34s %9s %9s %9s %9.1f %10.4f\n", "(d) all fills", "", "", "", t.prefetch_total() / lines,
              t.prefetch_total() / pairs);
  std::printf("  %-34s %9s %9s %9s %9.1f\n", "(d) probes", "", "", "", t.probes / lines);
  std::printf("  %-34s %9s %9s %9s %9.1f %10.4f\n", "(e) demand fills, fully assoc.", "", "", "",
              t.reference_demand / lines, t.reference_demand / pairs);
  std::printf("  %-34s %9s %9s %9s %9.1f %10.4f\n", "(e) probe fills", "", "", "", t.reference_probe_fills / lines,
              t.reference_probe_fills / pairs);
  std::printf("  %-34s %9s %9s %9s %9.1f %10.4f\n", "(e) all fills", "", "", "", t.reference_total() / lines,
              t.reference_total() / pairs);
  std::printf("  peak per line: new tiles %lld, (c) %lld, (d) %lld\n", (long long)summary.peak_fresh,
              (long long)summary.peak_set, (long long)summary.peak_prefetch);
}

// -----------------------------------------------------------------------------
// Flip prefetch
// -----------------------------------------------------------------------------
// The architecture rule traces the first lookahead + 1 lines of the flip
// band, the first in full and the rest as additions, and the first-trace rule
// traces only the first line in full. Both pin every line allocated under the
// armed number. The first-line rule warms and pins the footprint tiles of the
// flip band's first line only.
enum class FlipRule { kNone, kArchitecture, kFirstLine, kFirstTrace };

struct FlipOptions {
  FlipRule rule       = FlipRule::kNone;
  int      band       = -1;  // of every frame, none when negative
  int      lead_lines = -1;  // the case's lead less the pose delay when negative
  int      pin_limit  = 4;
  int      capacity   = 305;  // fills per line time
};

const char* flip_rule_name(FlipRule rule) {
  return rule == FlipRule::kArchitecture ? "architecture"
         : rule == FlipRule::kFirstLine  ? "first-line"
         : rule == FlipRule::kFirstTrace ? "first-trace"
                                         : "none";
}

// Distinct footprint tiles of a line, in the order its pairs first name them
std::vector<uint32_t> footprint_tiles(const Scenario& scenario, const std::vector<Coord>& coords) {
  std::vector<uint32_t> keys;
  std::vector<uint8_t>  seen(size_t(kTileKeys), 0);
  for (int x = 0; x < scenario.h_active; x += 2) {
    CacheRequest requests[2];
    int count = pair_requests(&coords[size_t(3 * x)], &coords[size_t(3 * x + 3)], scenario.width, scenario.height,
                              requests);
    for (int r = 0; r < count; ++r)
      for (int k = 0; k < kChannels; ++k)
        for (int i = 0; i < requests[r].count[k]; ++i) {
          uint32_t key = requests[r].tile[k][i];
          if (!seen[key]) keys.push_back(key);
          seen[key] = 1;
        }
  }
  return keys;
}

std::vector<uint32_t> flip_tiles(const Scenario& scenario, const Flip& flip, const Homography& pose, FlipRule rule) {
  int                   y = flip.first_line % scenario.v_active;
  std::vector<uint32_t> keys;
  if (rule == FlipRule::kFirstLine) {
    std::vector<Coord> coords;
    line_coords(scenario, interpolate_line(pose, pose, 0), y, coords);
    keys = footprint_tiles(scenario, coords);
  }
  else {
    LookaheadStore             store(scenario.h_active / kTraceSegment);
    std::vector<SegmentRanges> trace;
    std::vector<uint32_t>      probes;
    int traced = rule == FlipRule::kArchitecture ? scenario.lookahead : 0;
    for (int l = 0; l <= traced; ++l) {
      line_trace(scenario, interpolate_line(pose, pose, l), y + l, trace);
      for (size_t s = 0; s < trace.size(); ++s) {
        store.segment(int(s), trace[s], l == 0, probes);
        keys.insert(keys.end(), probes.begin(), probes.end());
      }
    }
  }
  for (uint32_t& key : keys) key = line_key(key, flip.buffer);
  return keys;
}

// Tiles of a line's footprints that the lookahead organization lacks
int64_t cold_tiles(const Scenario& scenario, const FillModel& model, const std::vector<Coord>& coords, int buffer) {
  int64_t cold = 0;
  for (uint32_t key : footprint_tiles(scenario, coords)) cold += !model.prefetch_cache().holds(line_key(key, buffer));
  return cold;
}

struct FlipFigures {
  int64_t               traces = 0, probes = 0, hits = 0, fills = 0, dropped = 0, unreached = 0;
  std::vector<uint32_t> dropped_tiles;
  int64_t               first_tiles = 0, dropped_read = 0, first_cold = 0;
  int64_t               window_lines = 0, window_fills = 0, window_demand = 0, window_peak = 0;
  int64_t               pinned_evictions = 0;
  int                   pinned_lines = 0, sets_at_limit = 0;
  std::vector<int64_t>  band_demand;  // lines of the flip band, demand fills
  // Lines from a trace's start until its last flip probe was made, -1 when
  // it was not finished
  int                   trace_line = -1, first_done = -1, restart_done = -1;
  bool                  restarted = false;
};

void print_flip(const Scenario& scenario, const Flip& flip, const FlipOptions& options, const FlipFigures& f,
                int sets) {
  int    frame = flip.first_line / scenario.v_active, y = flip.first_line % scenario.v_active;
  double lines = double(std::max<int64_t>(1, f.window_lines));
  std::printf("  flip at band %d of frame %d, line %d, %s rule, pin limit %d, warm-up of %d lines from line %d\n",
              flip.band % scenario.bands_per_frame, frame, y, flip_rule_name(options.rule), options.pin_limit,
              flip.first_line - flip.start_line, flip.start_line % scenario.v_active);
  if (options.rule != FlipRule::kNone) {
    std::printf("    flip probes: %lld in %lld traces, %lld hits, %lld fills, %lld dropped at the limit (%zu tiles), "
                "%lld not reached\n",
                (long long)f.probes, (long long)f.traces, (long long)f.hits, (long long)f.fills, (long long)f.dropped,
                f.dropped_tiles.size(), (long long)f.unreached);
    std::printf("    first line: %lld tiles, %lld of the dropped tiles read, %lld tiles absent at the band's issue\n",
                (long long)f.first_tiles, (long long)f.dropped_read, (long long)f.first_cold);
    std::printf("    pinned at the flip band: %d lines, %.2f per set, %d sets at the limit, %lld pinned lines evicted\n",
                f.pinned_lines, f.pinned_lines / double(sets), f.sets_at_limit, (long long)f.pinned_evictions);
    std::printf("    flip trace done after %d lines, restart trace after %d lines (-1 not done)\n", f.first_done,
                f.restart_done);
  }
  std::printf("    old buffer over %lld lines of the warm-up: %.1f fills per line, %.1f demand, peak %lld\n",
              (long long)f.window_lines, f.window_fills / lines, f.window_demand / lines, (long long)f.window_peak);
  std::printf("    flip band demand fills, lines 0 to %zu:", f.band_demand.size() - 1);
  for (int64_t fills : f.band_demand) std::printf(" %lld", (long long)fills);
  std::printf("\n");
}

void write_flip(FILE* file, const Scenario& scenario, const Flip& flip, const FlipOptions& options,
                const FlipFigures& f, int sets) {
  int64_t later = 0;
  for (size_t i = 1; i < f.band_demand.size(); ++i) later += f.band_demand[i];
  std::fprintf(file,
               "%s,%d,%d,%s,%d,%d,%lld,%lld,%lld,%lld,%zu,%lld,%lld,%lld,%lld,%.2f,%d,%.2f,%.2f,%lld,%lld,%lld,%d,%d\n",
               scenario.name.c_str(), flip.first_line / scenario.v_active, flip.band % scenario.bands_per_frame,
               flip_rule_name(options.rule), options.pin_limit, flip.first_line - flip.start_line,
               (long long)f.probes, (long long)f.fills, (long long)f.hits, (long long)f.dropped,
               f.dropped_tiles.size(), (long long)f.dropped_read, (long long)f.unreached,
               (long long)f.first_tiles, (long long)f.first_cold, f.pinned_lines / double(sets), f.sets_at_limit,
               f.window_fills / double(std::max<int64_t>(1, f.window_lines)),
               f.window_demand / double(std::max<int64_t>(1, f.window_lines)), (long long)f.window_peak,
               (long long)(f.band_demand.empty() ? 0 : f.band_demand[0]), (long long)later, f.first_done,
               f.restart_done);
}

// -----------------------------------------------------------------------------
// Bands
// -----------------------------------------------------------------------------
struct BandFigures {
  int64_t lines = 0, fresh = 0, set_fills = 0, demand = 0, probe = 0, flip = 0, peak = 0, reference = 0;
  int     peak_line = -1;
};

struct BandGroup {
  int first, last;
};

void add_band(BandFigures& total, const BandFigures& band) {
  total.lines += band.lines;
  total.fresh += band.fresh;
  total.set_fills += band.set_fills;
  total.demand += band.demand;
  total.probe += band.probe;
  total.flip += band.flip;
  total.reference += band.reference;
  if (band.peak > total.peak || total.peak_line < 0) {
    total.peak      = band.peak;
    total.peak_line = band.peak_line;
  }
}

void print_group(const char* name, const BandFigures& group) {
  double lines = double(std::max<int64_t>(1, group.lines));
  std::printf("    %-14s %5lld lines, (a) %6.1f, (c) %6.1f, (d) %6.1f demand + %6.1f probe = %6.1f, (e) %6.1f, "
              "peak %lld in line %d\n",
              name, (long long)group.lines, group.fresh / lines, group.set_fills / lines, group.demand / lines,
              group.probe / lines, (group.demand + group.probe) / lines, group.reference / lines,
              (long long)group.peak, group.peak_line);
}

void print_bands(const Scenario& scenario, const std::vector<BandFigures>& bands,
                 const std::vector<BandGroup>& groups, bool flips, FILE* band_csv) {
  int per_frame = scenario.bands_per_frame, frames = scenario.frames;
  std::printf("  per band, fills per line and the most (d) fills in one line:\n  %4s", "band");
  for (int frame = 0; frame < frames; ++frame)
    std::printf(" | f%d %7s %6s %6s %6s %6s %6s %5s%s", frame, "degrees", "(c)", "(d)dem", "(d)prb", "(d)all",
                "(e)all", "peak", flips ? "  flip" : "");
  std::printf("\n");
  for (int b = 0; b < per_frame; ++b) {
    bool any = false;
    for (int frame = 0; frame < frames; ++frame) any |= bands[size_t(frame * per_frame + b)].lines > 0;
    if (!any) continue;
    std::printf("  %4d", b);
    for (int frame = 0; frame < frames; ++frame) {
      const BandFigures& band  = bands[size_t(frame * per_frame + b)];
      double             lines = double(std::max<int64_t>(1, band.lines));
      std::printf(" |    %7.3f %6.1f %6.1f %6.1f %6.1f %6.1f %5lld",
                  scenario.band_degrees[size_t(frame * per_frame + b)], band.set_fills / lines, band.demand / lines,
                  band.probe / lines, (band.demand + band.probe) / lines, band.reference / lines,
                  (long long)band.peak);
      if (flips) std::printf(" %5.1f", band.flip / lines);
      if (band_csv && band.lines)
        std::fprintf(band_csv, "%s,%d,%d,%.4f,%lld,%lld,%lld,%lld,%lld,%lld,%lld,%d,%lld,%lld\n",
                     scenario.name.c_str(), frame, b, scenario.band_degrees[size_t(frame * per_frame + b)],
                     (long long)band.lines, (long long)band.fresh, (long long)band.set_fills, (long long)band.demand,
                     (long long)band.probe, (long long)(band.demand + band.probe), (long long)band.peak,
                     band.peak_line % scenario.v_active, (long long)band.flip, (long long)band.reference);
    }
    std::printf("\n");
  }

  // Named band groups against the rest of each frame
  if (groups.empty()) return;
  for (int frame = 0; frame < frames; ++frame) {
    std::printf("  %s, frame %d, bands:\n", scenario.name.c_str(), frame);
    std::vector<uint8_t> grouped(size_t(per_frame), 0);
    for (const BandGroup& group : groups) {
      BandFigures total;
      for (int b = group.first; b <= group.last && b < per_frame; ++b) {
        add_band(total, bands[size_t(frame * per_frame + b)]);
        grouped[size_t(b)] = 1;
      }
      if (total.peak_line >= 0) total.peak_line %= scenario.v_active;
      std::string name = std::to_string(group.first) + " to " + std::to_string(group.last);
      print_group(name.c_str(), total);
    }
    BandFigures rest;
    for (int b = 0; b < per_frame; ++b)
      if (!grouped[size_t(b)]) add_band(rest, bands[size_t(frame * per_frame + b)]);
    if (rest.peak_line >= 0) rest.peak_line %= scenario.v_active;
    print_group("others", rest);
  }
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
int run(const Scenario& scenario, CacheOrganization organization, bool warm, int first_lines,
        const std::map<int, int>& pair_limits, const FlipOptions& flip_options, const std::vector<BandGroup>& groups,
        FILE* csv, FILE* band_csv, FILE* flip_csv) {
  organization.row_pairs = tile_row_pairs(scenario.width);
  FillModel model(scenario.width, scenario.height, scenario.h_active, organization, 4096);
  std::vector<Coord>         coords;
  std::vector<SegmentRanges> trace;
  int                        total = scenario.lines();
  int                        lookahead = scenario.lookahead;
  bool                       flipping = flip_options.rule != FlipRule::kNone;

  // Lines 0 to L - 1 are probed before line 0, the warm-up at a rollover
  LineFigures warm_up;
  if (warm)
    for (int line = 0; line < std::min(lookahead, total); ++line) {
      line_trace(scenario, line, trace);
      LineFigures figures = model.trace_only(trace, line == 0, scenario.band_buffer[size_t(scenario.band_of(line))]);
      warm_up.probes += figures.probes;
      warm_up.probe_fills += figures.probe_fills;
    }

  std::vector<Summary>     frames(size_t(scenario.frames));
  std::vector<BandFigures> bands(scenario.band.size());
  std::vector<FlipFigures> recordigures(scenario.flips.size());
  std::vector<uint32_t>    flip_list;
  size_t                   flip_next = 0;
  int64_t                  flip_total = 0;
  SetPressure              pressure(organization);
  std::printf("\n%s, first %d lines of frame 0\n", scenario.name.c_str(), first_lines);
  std::printf("  %5s %8s %6s %8s %8s %8s %8s %8s %8s %8s\n", "line", "degrees", "pairs", "touched", "new", "(b)",
              "(c)", "(d) dem", "(d) prb", "(d) all");
  for (int line = 0; line < total; ++line) {
    int frame = line / scenario.v_active, y = line % scenario.v_active, band = scenario.band_of(line);
    if (y == 0) model.new_frame();

    // The flip whose warm-up or first lines this line belongs to
    int flip_index = -1;
    for (size_t i = 0; i < scenario.flips.size(); ++i)
      if (line >= scenario.flips[i].start_line && line <= scenario.flips[i].first_line + lookahead) flip_index = int(i);
    const Flip*  flip = flip_index >= 0 ? &scenario.flips[size_t(flip_index)] : nullptr;
    FlipFigures* record = flip ? &recordigures[size_t(flip_index)] : nullptr;
    bool         warming = flip && line < flip->first_line;
    if (flipping && flip && line == flip->start_line) {
      model.arm_flip(flip->buffer, flip_options.pin_limit, flip_options.rule != FlipRule::kFirstLine);
      flip_list = flip_tiles(scenario, *flip, flip->first_pose, flip_options.rule);
      flip_next = 0;
      ++record->traces;
      record->trace_line = line;
    }
    if (flipping && flip && line == flip->restart_line && flip->restart_line > flip->start_line) {
      flip_list = flip_tiles(scenario, *flip, flip->restart_pose, flip_options.rule);
      flip_next = 0;
      ++record->traces;
      record->trace_line = line;
      record->restarted  = true;
    }
    if (flipping && flip && line == flip->first_line) {
      record->unreached    = int64_t(flip_list.size() - flip_next);
      record->pinned_lines = model.prefetch_cache().pinned_lines();
      record->sets_at_limit = model.prefetch_cache().sets_at_pin_limit();
      flip_list.clear();
      flip_next = 0;
    }

    line_coords(scenario, line, coords);
    if (flip && line == flip->first_line) record->first_cold = cold_tiles(scenario, model, coords, flip->buffer);

    // A line of the armed flip band is not traced ahead of the band's issue,
    // and the first one traced after it restarts
    int  target  = line + lookahead;
    bool traced  = target < total;
    bool restart = target % scenario.v_active == 0;
    if (flipping && flip && traced && scenario.band_of(target) == flip->band) {
      traced &= line >= flip->first_line;
      restart |= line == flip->first_line;
    }
    if (traced) line_trace(scenario, target, trace);
    auto        limit   = pair_limits.find(line);
    LineFigures figures = model.line(coords, traced ? &trace : nullptr, restart,
                                     limit == pair_limits.end() ? -1 : limit->second,
                                     scenario.band_buffer[size_t(band)],
                                     traced ? scenario.band_buffer[size_t(scenario.band_of(target))] : 0);
    add(frames[size_t(frame)], figures);
    pressure.add(model.line_tiles());

    // Flip probes take the fills that the line leaves spare
    int64_t recordills = 0;
    if (flipping && warming) {
      int64_t spare = flip_options.capacity - figures.prefetch_total();
      while (spare > 0 && flip_next < flip_list.size()) {
        uint32_t    key    = flip_list[flip_next++];
        ProbeResult result = model.flip_probe(key);
        ++record->probes;
        if (result == ProbeResult::kHit) ++record->hits;
        if (result == ProbeResult::kDropped) {
          ++record->dropped;
          record->dropped_tiles.push_back(key);
        }
        if (result == ProbeResult::kFill) {
          ++recordills;
          --spare;
        }
      }
      record->fills += recordills;
      flip_total += recordills;
      if (flip_next == flip_list.size() && !flip_list.empty()) {
        int& done = record->restarted ? record->restart_done : record->first_done;
        if (done < 0) done = line - record->trace_line + 1;
      }
    }
    // The old buffer's own fills, on lines whose lookahead precedes the flip band
    if (flip && line + lookahead < flip->first_line) {
      ++record->window_lines;
      record->window_fills += figures.prefetch_total();
      record->window_demand += figures.demand_fills[kShared];
      record->window_peak = std::max(record->window_peak, figures.prefetch_total());
    }
    if (flip && line >= flip->first_line) record->band_demand.push_back(figures.demand_fills[kShared]);
    if (flip && line == flip->first_line) {
      std::vector<uint32_t>& dropped = record->dropped_tiles;
      std::sort(dropped.begin(), dropped.end());
      dropped.erase(std::unique(dropped.begin(), dropped.end()), dropped.end());
      record->first_tiles = int64_t(model.line_tiles().size());
      for (uint32_t key : model.line_tiles())
        record->dropped_read += std::binary_search(dropped.begin(), dropped.end(), key);
      if (flipping) {
        record->pinned_evictions = model.prefetch_cache().pinned_evictions();
        for (size_t i = 0; i < size_t(flip_index); ++i) record->pinned_evictions -= recordigures[i].pinned_evictions;
        model.release_flip();
      }
    }

    BandFigures& b = bands[size_t(band)];
    ++b.lines;
    b.fresh += figures.fresh[kShared];
    b.set_fills += figures.set_fills[kShared];
    b.demand += figures.demand_fills[kShared];
    b.probe += figures.probe_fills;
    b.flip += recordills;
    b.reference += figures.reference_total();
    if (figures.prefetch_total() > b.peak || b.peak_line < 0) {
      b.peak      = figures.prefetch_total();
      b.peak_line = line;
    }

    double degrees = scenario.band_degrees[size_t(band)];
    if (line < first_lines)
      std::printf("  %5d %8.3f %6lld %8lld %8lld %8lld %8lld %8lld %8lld %8lld\n", y, degrees,
                  (long long)figures.pairs, (long long)figures.touched[kShared], (long long)figures.fresh[kShared],
                  (long long)figures.lru_fills[kShared], (long long)figures.set_fills[kShared],
                  (long long)figures.demand_fills[kShared], (long long)figures.probe_fills,
                  (long long)figures.prefetch_total());
    if (csv) {
      std::fprintf(csv, "%s,%d,%d,%.4f,%lld,%lld", scenario.name.c_str(), frame, y, degrees,
                   (long long)figures.pairs, (long long)figures.requests);
      for (const int64_t* values : {figures.touched, figures.fresh, figures.lru_fills, figures.set_fills,
                                    figures.demand_fills})
        for (int i = 0; i <= kChannels; ++i) std::fprintf(csv, ",%lld", (long long)values[i]);
      std::fprintf(csv, ",%lld,%lld,%lld\n", (long long)figures.probes, (long long)figures.probe_fills,
                   (long long)recordills);
    }
  }
  for (int frame = 0; frame < scenario.frames; ++frame) print_summary(scenario, frame, frames[size_t(frame)]);
  if (flipping)
    std::printf("  %-34s %9s %9s %9s %9.1f\n", "flip fills, all frames", "", "", "",
                flip_total / double(std::max(1, total)));
  print_bands(scenario, bands, groups, flipping, band_csv);
  for (size_t i = 0; i < scenario.flips.size(); ++i)
    if (scenario.flips[i].first_line < total) {
      print_flip(scenario, scenario.flips[i], flip_options, recordigures[i], 4 * organization.sets);
      if (flip_csv) write_flip(flip_csv, scenario, scenario.flips[i], flip_options, recordigures[i], 4 * organization.sets);
    }
  pressure.print();
  std::printf("  warm-up before line 0: %lld probes, %lld probe fills (not in the line figures)\n",
              (long long)warm_up.probes, (long long)warm_up.probe_fills);

  // Model invariants over the whole run
  const SetCache& set = model.set_cache();
  const SetCache& pf  = model.prefetch_cache();
  std::printf("  (c) stalls: %lld queue entries retired early, %lld lines resident\n",
              (long long)set.stall_pops(), (long long)set.resident());
  std::printf("  (d) stalls: %lld queue entries retired early, %lld probes dropped without a legal way\n",
              (long long)pf.stall_pops(), (long long)pf.probe_drops());
  double lines = double(std::max(1, total));
  std::printf("  lines reallocated while a queued entry names them: (c) %.2f, (d) %.2f per line\n",
              set.queued_evictions() / lines, pf.queued_evictions() / lines);
  bool last_reference = organization.victim_rule == VictimRule::kLastReference;
  int  failures = 0;
  for (const SetCache* cache : {&set, &pf}) {
    bool ok = (last_reference ? cache->queued_evictions() == 0
                              : cache->stall_pops() == 0 && cache->probe_drops() == 0) &&
              cache->duplicate_tiles() == 0 &&
              cache->misplaced_tiles() == 0 && cache->pinned_lines() == 0 &&
              cache->fills() == cache->evictions() + cache->resident() && cache->fills() == cache->tag_writes();
    if (!ok) {
      std::printf("FAIL %s: cache invariant broken (queued evictions %lld, duplicates %d, misplaced %d, pinned %d)\n",
                  scenario.name.c_str(), (long long)cache->queued_evictions(), cache->duplicate_tiles(),
                  cache->misplaced_tiles(), cache->pinned_lines());
      ++failures;
    }
  }

  // Flip probes add up
  for (size_t i = 0; i < scenario.flips.size(); ++i) {
    const FlipFigures& f = recordigures[i];
    if (flipping && scenario.flips[i].first_line < total &&
        (f.hits + f.fills + f.dropped != f.probes || int64_t(f.dropped_tiles.size()) > f.dropped ||
         f.dropped_read > int64_t(f.dropped_tiles.size()))) {
      std::printf("FAIL %s: flip %zu figures do not add up\n", scenario.name.c_str(), i);
      ++failures;
    }
  }
  return failures;
}

Scenario make_scenario(const Cases& cases, const std::string& name, bool head_path, int eye, int frames_limit,
                       int lines_limit, double start_sign, const std::vector<double>& start_degrees,
                       int source_width, int source_height, const FlipOptions& flip_options) {
  Scenario scenario;
  scenario.name      = name;
  scenario.h_active  = cases.number("h_active", 2160);
  scenario.v_active  = cases.number("v_active", 2160);
  scenario.width     = source_width > 0 ? source_width : cases.number("src_width", 2700);
  scenario.height    = source_height > 0 ? source_height : cases.number("src_height", 2700);
  if (scenario.width > 4 << kTileCoordBits || scenario.height > 4 << kTileCoordBits)
    throw std::runtime_error("source larger than the tile coordinates");
  if (scenario.v_active % kBandLines) throw std::runtime_error("v_active not a whole number of bands");
  scenario.frames    = frames_limit > 0 ? frames_limit : cases.number("frames", 2);
  scenario.lookahead = cases.number("lookahead", 3);
  scenario.bands_per_frame = scenario.v_active / kBandLines;
  if (cases.text("mesh", "chromatic") != "chromatic") throw std::runtime_error("only the chromatic mesh is modeled");
  scenario.mesh = chromatic_mesh(scenario.h_active, scenario.v_active, scenario.width, scenario.height,
                                 16.0 * scenario.width / 2700.0);
  scenario.padded = trace_mesh(scenario.mesh);

  // Drift defaults to the turn's share of its range, none without a range,
  // as in the performance test
  double          cx = scenario.width / 2.0, cy = scenario.height / 2.0;
  int             bands = scenario.bands_per_frame;
  int             late  = cases.number("late_every", 8);
  std::mt19937_64 random(uint64_t(cases.number("seed", 1)) * 2 + uint64_t(eye));
  std::mt19937_64 flip_random(uint64_t(cases.number("seed", 1)) * 2 + uint64_t(eye) + 0x5eed);
  HeadPath        head;
  head.max_degrees     = cases.real("max_degrees", 20.0);
  head.per_band        = cases.real("max_degrees_per_band", 0.0);
  head.drift           = cases.real("drift_per_band", head.max_degrees > 0.0 ? head.per_band / head.max_degrees : 0.0);
  head.max_shift       = cases.real("max_shift", 8.0);
  head.max_perspective = cases.real("max_perspective", 2e-5);
  head.start_sign      = start_sign;
  if (head_path && head.per_band <= 0.0)
    throw std::runtime_error("the head path needs max_degrees_per_band, fresh poses per band are not modeled");
  if (size_t(eye) < start_degrees.size()) {
    head.start_given   = true;
    head.start_degrees = start_degrees[size_t(eye)];
  }

  // Flips: the warm-up starts the case's lead, less the pose delay, ahead of
  // the flip band's first line
  int lead_lines = flip_options.lead_lines;
  if (lead_lines < 0)
    lead_lines = (cases.number("flip_lead", 0) - cases.number("flip_pose_delay", 0)) / cases.number("h_total", 1665);
  if (flip_options.band >= 0 && (flip_options.band >= bands || flip_options.band * kBandLines < lead_lines))
    throw std::runtime_error("flip band out of range or warm-up before the frame");
  bool flipping = flip_options.rule != FlipRule::kNone;

  int buffer = 0;
  for (int frame = 0; frame < scenario.frames; ++frame)
    for (int b = 0; b < bands; ++b) {
      bool late_band = b % late == late - 1;
      bool flip_band = b == flip_options.band;
      if (flip_band && flipping) buffer = (buffer + 1) % (1 << kBufferBits);
      Homography own = rotation_homography(0.0, cx, cy), flip_pose = own;
      if (head_path) {
        head.next(random);
        own       = head.pose(head.at[0], cx, cy);
        flip_pose = head.pose(head.step(flip_random, head.at[0], head.max_degrees, head.per_band), cx, cy);
        double turn = late_band ? head.step(random, head.at[0], head.max_degrees, head.per_band) : head.at[0];
        scenario.band.push_back(head.pose(turn, cx, cy));
      }
      else
        scenario.band.push_back(own);
      scenario.band_degrees.push_back(head_path ? head.at[0] : 0.0);
      scenario.band_buffer.push_back(buffer);
      scenario.band_fresh.push_back(b == 0 || (flip_band && flipping));
      if (flip_band) {
        Flip flip;
        flip.band         = frame * bands + b;
        flip.first_line   = frame * scenario.v_active + b * kBandLines;
        flip.start_line   = flip.first_line - lead_lines;
        flip.restart_line = flip.first_line - kBandLines / 2;
        flip.buffer       = buffer;
        flip.first_pose   = flip_pose;
        flip.restart_pose = own;
        scenario.flips.push_back(flip);
      }
    }
  if (lines_limit > 0 && lines_limit < scenario.lines()) {
    scenario.frames = 1;
    scenario.v_active = std::min(scenario.v_active, (lines_limit + kBandLines - 1) / kBandLines * kBandLines);
  }
  std::vector<Flip> kept;
  for (const Flip& flip : scenario.flips)
    if (flip.first_line + scenario.lookahead < scenario.lines()) kept.push_back(flip);
  scenario.flips = kept;
  return scenario;
}

}  // namespace

int main(int argc, char** argv) {
  std::string case_path = "dv/tests/cases/top_perf.txt", csv_path, band_csv_path, flip_csv_path, pairs_path;
  int         frames = 0, lines = 0, eyes = 2, first_lines = 32;
  bool        warm = true;
  double      start_sign = 0.0;
  int         lookahead = -1;
  int         source_width = 0, source_height = 0;
  bool        replacement_given = false;
  std::vector<double> start_degrees;
  std::vector<BandGroup> groups;
  FlipOptions       flip_options;
  CacheOrganization organization = request_order_organization();
  std::string       fold_name, second_name;
  for (int i = 1; i < argc; ++i) {
    std::string option = argv[i];
    auto        value  = [&]() -> std::string {
      if (i + 1 >= argc) throw std::runtime_error("missing value after " + option);
      return argv[++i];
    };
    if (option == "--case") case_path = value();
    else if (option == "--csv") csv_path = value();
    else if (option == "--band-csv") band_csv_path = value();
    else if (option == "--flip-csv") flip_csv_path = value();
    else if (option == "--band-groups") {
      std::stringstream list(value());
      std::string       item;
      while (std::getline(list, item, ',')) {
        size_t    dash = item.find('-');
        BandGroup group;
        group.first = std::stoi(item.substr(0, dash));
        group.last  = dash == std::string::npos ? group.first : std::stoi(item.substr(dash + 1));
        if (group.last < group.first) throw std::runtime_error("band group " + item + " runs backwards");
        groups.push_back(group);
      }
    }
    else if (option == "--flip") {
      std::string name = value();
      if (name == "none") flip_options.rule = FlipRule::kNone;
      else if (name == "architecture") flip_options.rule = FlipRule::kArchitecture;
      else if (name == "first-line") flip_options.rule = FlipRule::kFirstLine;
      else if (name == "first-trace") flip_options.rule = FlipRule::kFirstTrace;
      else throw std::runtime_error("unknown flip rule " + name);
    }
    else if (option == "--flip-band") flip_options.band = std::stoi(value());
    else if (option == "--flip-lead-lines") flip_options.lead_lines = std::stoi(value());
    else if (option == "--pin-limit") flip_options.pin_limit = std::stoi(value());
    else if (option == "--fill-capacity") flip_options.capacity = std::stoi(value());
    else if (option == "--frames") frames = std::stoi(value());
    else if (option == "--lines") lines = std::stoi(value());
    else if (option == "--eyes") eyes = std::stoi(value());
    else if (option == "--first-lines") first_lines = std::stoi(value());
    else if (option == "--queue") organization.queue_depth = std::stoi(value());
    else if (option == "--index") {
      std::string name = value();
      if (name == "folded") organization.index = SetIndex::kFolded;
      else if (name == "plain") organization.index = SetIndex::kPlain;
      else if (name == "hashed") organization.index = SetIndex::kHashed;
      else if (name == "linear") organization.index = SetIndex::kLinear;
      else if (name == "linear-folded") organization.index = SetIndex::kLinearFolded;
      else if (name == "skewed") organization.index = SetIndex::kSkewed;
      else throw std::runtime_error("unknown index " + name);
    }
    else if (option == "--fold") {
      std::string name = value();
      if (!select_fold(name, organization)) throw std::runtime_error("unknown fold " + name);
      fold_name = name;
    }
    else if (option == "--second-fold") {
      std::string name = value();
      if (!select_second_fold(name, organization)) throw std::runtime_error("unknown fold " + name);
      second_name = name;
    }
    else if (option == "--group-choice") {
      std::string name = value();
      if (name == "toggle") organization.group_older = false;
      else if (name == "older") organization.group_older = true;
      else throw std::runtime_error("unknown group choice " + name);
    }
    else if (option == "--group-bits") organization.group_stamp_bits = std::stoi(value());
    else if (option == "--group-period") organization.group_stamp_period = std::stoi(value());
    else if (option == "--bank") {
      std::string name = value();
      if (name == "parity") organization.bank = BankSelect::kParity;
      else if (name == "hashed") organization.bank = BankSelect::kHashed;
      else throw std::runtime_error("unknown bank selection " + name);
    }
    else if (option == "--replacement") {
      std::string name = value();
      replacement_given = true;
      if (name == "plru") organization.replacement = Replacement::kTreePlru;
      else if (name == "last-use") organization.replacement = Replacement::kLastUse;
      else if (name == "round-robin") organization.replacement = Replacement::kRoundRobin;
      else throw std::runtime_error("unknown replacement " + name);
    }
    else if (option == "--victim-rule") {
      std::string name = value();
      if (name == "order") organization.victim_rule = VictimRule::kRequestOrder;
      else if (name == "last-reference") organization.victim_rule = VictimRule::kLastReference;
      else throw std::runtime_error("unknown victim rule " + name);
    }
    else if (option == "--stamp-bits") organization.stamp_bits = std::stoi(value());
    else if (option == "--stamp-period") organization.stamp_period = std::stoi(value());
    else if (option == "--source") {
      std::string size = value();
      size_t      cross = size.find('x');
      if (cross == std::string::npos) throw std::runtime_error("source size must be WIDTHxHEIGHT");
      source_width  = std::stoi(size.substr(0, cross));
      source_height = std::stoi(size.substr(cross + 1));
    }
    else if (option == "--sets") organization.sets = std::stoi(value());
    else if (option == "--ways") organization.ways = std::stoi(value());
    else if (option == "--cold") warm = false;
    else if (option == "--pairs") pairs_path = value();
    else if (option == "--start-sign") start_sign = std::stod(value());
    else if (option == "--lookahead") lookahead = std::stoi(value());
    else if (option == "--start-degrees") {
      std::stringstream list(value());
      std::string       item;
      while (std::getline(list, item, ',')) start_degrees.push_back(std::stod(item));
    }
    else {
      std::fprintf(stderr, "unknown option %s\n", option.c_str());
      return 2;
    }
  }

  // A skewed index has no common set, so it takes last-use replacement
  if (organization.index == SetIndex::kSkewed && !replacement_given)
    organization.replacement = Replacement::kLastUse;

  try {
    if (flip_options.rule != FlipRule::kNone && flip_options.band < 0)
      throw std::runtime_error("a flip rule needs --flip-band");
    if (flip_options.rule != FlipRule::kNone && organization.groups == 2)
      throw std::runtime_error("pins of two groups are not modeled");
    if (flip_options.pin_limit < 1 || flip_options.pin_limit > organization.ways)
      throw std::runtime_error("pin limit outside 1 to the ways");
    Cases cases(case_path);
    FILE* csv = csv_path.empty() ? nullptr : std::fopen(csv_path.c_str(), "w");
    if (!csv_path.empty() && !csv) throw std::runtime_error("cannot write " + csv_path);
    if (csv) {
      std::fprintf(csv, "scenario,frame,line,degrees,pairs,requests");
      for (const char* name : {"touched", "new", "lru", "set", "demand"})
        for (const char* channel : {"red", "green", "blue", "shared"}) std::fprintf(csv, ",%s_%s", name, channel);
      std::fprintf(csv, ",probes,probe_fills,recordills\n");
    }
    FILE* band_csv = band_csv_path.empty() ? nullptr : std::fopen(band_csv_path.c_str(), "w");
    if (!band_csv_path.empty() && !band_csv) throw std::runtime_error("cannot write " + band_csv_path);
    if (band_csv)
      std::fprintf(band_csv,
                   "scenario,frame,band,degrees,lines,new,set,demand,probe,all,peak,peak_line,flip,reference\n");
    FILE* flip_csv = flip_csv_path.empty() ? nullptr : std::fopen(flip_csv_path.c_str(), "w");
    if (!flip_csv_path.empty() && !flip_csv) throw std::runtime_error("cannot write " + flip_csv_path);
    if (flip_csv)
      std::fprintf(flip_csv, "scenario,frame,band,rule,pin_limit,warm_lines,probes,fills,hits,dropped,dropped_tiles,"
                             "dropped_read,unreached,first_tiles,first_cold,pinned_per_set,sets_at_limit,old_fills,old_demand,"
                             "old_peak,first_demand,later_demand,first_trace_lines,restart_trace_lines\n");
    const char* index_names[] = {"folded", "plain", "hashed", "linear", "linear-folded", "skewed", "xor-fold"};
    std::string replacement_name =
        organization.replacement == Replacement::kTreePlru     ? "pseudo-LRU"
        : organization.replacement == Replacement::kRoundRobin ? "round-robin"
        : organization.stamp_bits == 0                         ? "exact last-use"
                                                               : "last-use of " + std::to_string(organization.stamp_bits) +
                                           " bits per " + std::to_string(organization.stamp_period) + " requests";
    std::string rule_name = organization.victim_rule == VictimRule::kRequestOrder
                                ? "request-order victims"
                                : "last-reference generation " + std::to_string(organization.generation);
    std::printf("Cache of 4 banks x %d sets x %d ways, %s set index, %s banks, %s replacement, queue of %d "
                "entries, %s, lookahead %d lines, %s start\n",
                organization.sets, organization.ways, index_names[int(organization.index)],
                organization.bank == BankSelect::kHashed ? "hashed" : "parity", replacement_name.c_str(),
                organization.queue_depth, rule_name.c_str(),
                lookahead >= 0 ? lookahead : cases.number("lookahead", 3),
                warm ? "warmed" : "cold");
    std::printf("Case %s\n", case_path.c_str());

    // Bank, set and line tag must name one tile, so the tag rows stay as they are
    if (organization.groups == 2 && fold_name.empty()) throw std::runtime_error("--second-fold needs --fold");

    // Every tile-pair bit tx[9:1] and ty[9:1] must move some tile to another
    // set, in the first way and the last
    bool every_bit = true;
    for (int way : {0, organization.ways - 1})
      for (int bit = 1; bit < 2 * kTileCoordBits; ++bit) {
        if (bit == kTileCoordBits) continue;
        bool moves = false;
        for (uint32_t key = 0; key < uint32_t(kTileKeys) && !moves; key += 4099)
          moves = cache_set(key, organization, way) != cache_set(key ^ (1u << bit), organization, way);
        every_bit &= moves;
      }
    std::string name = organization.index == SetIndex::kXorFold
                           ? fold_name + (organization.groups == 2 ? "+" + second_name : "")
                           : index_names[int(organization.index)] + std::string("-") +
                                 std::to_string(4 * organization.sets * organization.ways);

    if (organization.index == SetIndex::kXorFold) {
      int repeated = 0;
      for (int group = 0; group < organization.groups; ++group) {
        int                  way = group * organization.ways / 2;
        std::vector<uint8_t> named(size_t(4 * 256) << kFoldTagBits, 0);
        for (uint32_t key = 0; key < uint32_t(kTileKeys); ++key) {
          size_t slot =
              (size_t(cache_bank(key, organization) * 256 + cache_set(key, organization, way)) << kFoldTagBits) |
              fold_tag(key);
          repeated += named[slot];
          named[slot] = 1;
        }
        std::printf("Fold %s: set = %s\n", group ? second_name.c_str() : fold_name.c_str(),
                    fold_expression(organization, group).c_str());
      }
      if (repeated) throw std::runtime_error("fold " + name + " puts two tiles on one bank, set and tag");
      if (every_bit != fold_uses_every_bit(organization))
        throw std::runtime_error("fold " + name + ": masks and sets disagree on the bits used");
    }
    std::printf("FOLD %s every-bit %s\n", name.c_str(), every_bit ? "yes" : "no");
    if (flip_options.band >= 0)
      std::printf("Flip at band %d of every frame, %s rule, pin limit %d, %d fills per line time\n", flip_options.band,
                  flip_rule_name(flip_options.rule), flip_options.pin_limit, flip_options.capacity);

    // Pairs kept per line of the head path, as "line pairs" rows, one file
    // per eye, to match the lines that a run cut at their deadlines
    std::vector<std::map<int, int>> pair_limits;
    std::stringstream               paths(pairs_path);
    std::string                     path;
    while (std::getline(paths, path, ',')) {
      std::ifstream file(path);
      if (!file) throw std::runtime_error("cannot read " + path);
      std::map<int, int> limits;
      int                line, pairs;
      while (file >> line >> pairs) limits[line] = pairs;
      if (!file.eof()) throw std::runtime_error("unparsed row in " + path);
      std::printf("Head path eye %zu cut to the pair counts of %zu lines\n", pair_limits.size(), limits.size());
      pair_limits.push_back(limits);
    }

    int failures = 0;
    Scenario still =
        make_scenario(cases, "0 degrees", false, 0, 1, lines, 0.0, {}, source_width, source_height, flip_options);
    if (lookahead >= 0) still.lookahead = lookahead;
    failures += run(still, organization, warm, first_lines, {}, flip_options, groups, csv, band_csv, flip_csv);
    for (int eye = 0; eye < eyes; ++eye) {
      Scenario moving =
          make_scenario(cases, "head path eye " + std::to_string(eye), true, eye, frames, lines, start_sign,
                        start_degrees, source_width, source_height, flip_options);
      if (lookahead >= 0) moving.lookahead = lookahead;
      failures += run(moving, organization, warm, first_lines,
                      size_t(eye) < pair_limits.size() ? pair_limits[size_t(eye)] : std::map<int, int>{}, flip_options,
                      groups, csv, band_csv, flip_csv);
    }
    if (csv) std::fclose(csv);
    if (band_csv) std::fclose(band_csv);
    if (flip_csv) std::fclose(flip_csv);
    std::printf("%s cache_fill_model\n", failures ? "FAIL" : "DONE");
    return failures ? 1 : 0;
  } catch (const std::exception& error) {
    std::printf("FAIL cache_fill_model: %s\n", error.what());
    return 1;
  }
}
