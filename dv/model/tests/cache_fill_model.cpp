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
// band with shift and perspective drifting in proportion. Every late_every-th
// band takes a late pose, a further step of up to per_band.
struct HeadPath {
  double max_degrees, per_band, max_shift, max_perspective;
  double start_sign = 0.0;  // the drawn sign when zero
  bool   start_given = false;
  double start_degrees = 0.0;
  bool   started = false;
  double degrees = 0, shift_x = 0, shift_y = 0, p20 = 0, p21 = 0;

  Homography next(std::mt19937_64& random, bool late, double cx, double cy) {
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    auto   step = [&](double value, double limit, double size) {
      return std::clamp(value + size * unit(random), -limit, limit);
    };
    double fraction = per_band / max_degrees;
    if (!started) {
      double sign = unit(random) < 0.0 ? -1.0 : 1.0;
      degrees     = (start_sign != 0.0 ? start_sign : sign) * max_degrees * (0.875 + 0.125 * unit(random));
      if (start_given) degrees = start_degrees;
    }
    else
      degrees = step(degrees, max_degrees, per_band);
    started = true;
    shift_x = step(shift_x, max_shift, max_shift * fraction);
    shift_y = step(shift_y, max_shift, max_shift * fraction);
    p20     = step(p20, max_perspective, max_perspective * fraction);
    p21     = step(p21, max_perspective, max_perspective * fraction);
    double turn = late ? step(degrees, max_degrees, per_band) : degrees;

    double m[9];
    homography_to_real(perspective_homography(turn, cx, cy, p20, p21), m);
    m[2] += shift_x;
    m[5] += shift_y;
    return homography_from_real(m);
  }
};

// -----------------------------------------------------------------------------
// Scenario
// -----------------------------------------------------------------------------
struct Scenario {
  std::string             name;
  int                     h_active, v_active, width, height, frames, lookahead;
  uint32_t                w_min = 0x1000;
  Mesh                    mesh, padded;
  std::vector<Homography> band;  // frames x bands
  std::vector<double>     band_degrees;

  int lines() const { return frames * v_active; }

  LineHomography line_homography(int line) const {
    int bands = v_active / kBandLines;
    int frame = line / v_active, y = line % v_active, b = y / kBandLines;
    const Homography& current  = band[size_t(frame * bands + b)];
    const Homography& previous = b == 0 ? current : band[size_t(frame * bands + b - 1)];
    return interpolate_line(previous, current, y % kBandLines);
  }
};

void line_coords(const Scenario& scenario, int line, std::vector<Coord>& coords) {
  LineHomography hom = scenario.line_homography(line);
  int            y   = line % scenario.v_active;
  coords.resize(size_t(3 * scenario.h_active));
  for (int x = 0; x < scenario.h_active; ++x)
    for (int k = 0; k < kChannels; ++k)
      coords[size_t(3 * x + k)] = warp_coord(scenario.mesh, hom, x, y, k, scenario.w_min);
}

void line_trace(const Scenario& scenario, int line, std::vector<SegmentRanges>& trace) {
  LineHomography hom = scenario.line_homography(line);
  int            y   = line % scenario.v_active;
  int            segments = scenario.h_active / kTraceSegment;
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

// -----------------------------------------------------------------------------
// Set pressure
// -----------------------------------------------------------------------------
// Tiles of the last four lines counted per bank and set. Tiles of a set beyond
// its ways are refetched within four lines whatever the replacement does.
class SetPressure {
 public:
  explicit SetPressure(const CacheOrganization& organization)
      : organization_(organization), stamp_(kTileKeys, 0), count_(size_t(4 * organization.sets), 0) {}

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
    if (organization_.index == SetIndex::kSkewed) {
      std::printf("  set pressure: not defined for a skewed index\n");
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
  std::printf("  peak per line: new tiles %lld, (c) %lld, (d) %lld\n", (long long)summary.peak_fresh,
              (long long)summary.peak_set, (long long)summary.peak_prefetch);
}

int run(const Scenario& scenario, CacheOrganization organization, bool warm, int first_lines,
        const std::map<int, int>& pair_limits, FILE* csv) {
  organization.row_pairs = tile_row_pairs(scenario.width);
  FillModel model(scenario.width, scenario.height, scenario.h_active, organization, 4096);
  std::vector<Coord>         coords;
  std::vector<SegmentRanges> trace;
  int                        total = scenario.lines();
  int                        lookahead = scenario.lookahead;

  // Lines 0 to L - 1 are probed before line 0, the warm-up at a rollover
  LineFigures warm_up;
  if (warm)
    for (int line = 0; line < std::min(lookahead, total); ++line) {
      line_trace(scenario, line, trace);
      LineFigures figures = model.trace_only(trace, line == 0);
      warm_up.probes += figures.probes;
      warm_up.probe_fills += figures.probe_fills;
    }

  std::vector<Summary> frames(size_t(scenario.frames));
  SetPressure          pressure(organization);
  std::printf("\n%s, first %d lines of frame 0\n", scenario.name.c_str(), first_lines);
  std::printf("  %5s %8s %6s %8s %8s %8s %8s %8s %8s %8s\n", "line", "degrees", "pairs", "touched", "new", "(b)",
              "(c)", "(d) dem", "(d) prb", "(d) all");
  for (int line = 0; line < total; ++line) {
    int frame = line / scenario.v_active, y = line % scenario.v_active;
    if (y == 0) model.new_frame();
    line_coords(scenario, line, coords);
    bool traced = line + lookahead < total;
    if (traced) line_trace(scenario, line + lookahead, trace);
    bool        restart = (line + lookahead) % scenario.v_active == 0;
    auto        limit   = pair_limits.find(line);
    LineFigures figures = model.line(coords, traced ? &trace : nullptr, restart,
                                     limit == pair_limits.end() ? -1 : limit->second);
    add(frames[size_t(frame)], figures);
    pressure.add(model.line_tiles());

    double degrees = scenario.band_degrees[size_t(line / kBandLines)];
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
      std::fprintf(csv, ",%lld,%lld\n", (long long)figures.probes, (long long)figures.probe_fills);
    }
  }
  for (int frame = 0; frame < scenario.frames; ++frame) print_summary(scenario, frame, frames[size_t(frame)]);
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
              cache->misplaced_tiles() == 0 &&
              cache->fills() == cache->evictions() + cache->resident() && cache->fills() == cache->tag_writes();
    if (!ok) {
      std::printf("FAIL %s: cache invariant broken (queued evictions %lld, duplicates %d, misplaced %d)\n",
                  scenario.name.c_str(), (long long)cache->queued_evictions(), cache->duplicate_tiles(),
                  cache->misplaced_tiles());
      ++failures;
    }
  }
  return failures;
}

Scenario make_scenario(const Cases& cases, const std::string& name, bool head_path, int eye, int frames_limit,
                       int lines_limit, double start_sign, const std::vector<double>& start_degrees,
                       int source_width, int source_height) {
  Scenario scenario;
  scenario.name      = name;
  scenario.h_active  = cases.number("h_active", 2160);
  scenario.v_active  = cases.number("v_active", 2160);
  scenario.width     = source_width > 0 ? source_width : cases.number("src_width", 2700);
  scenario.height    = source_height > 0 ? source_height : cases.number("src_height", 2700);
  if (scenario.width > 4 << kTileCoordBits || scenario.height > 4 << kTileCoordBits)
    throw std::runtime_error("source larger than the tile coordinates");
  scenario.frames    = frames_limit > 0 ? frames_limit : cases.number("frames", 2);
  scenario.lookahead = cases.number("lookahead", 3);
  if (cases.text("mesh", "chromatic") != "chromatic") throw std::runtime_error("only the chromatic mesh is modeled");
  scenario.mesh = chromatic_mesh(scenario.h_active, scenario.v_active, scenario.width, scenario.height,
                                 16.0 * scenario.width / 2700.0);
  scenario.padded = trace_mesh(scenario.mesh);

  double         cx = scenario.width / 2.0, cy = scenario.height / 2.0;
  int            bands = scenario.v_active / kBandLines;
  int            late  = cases.number("late_every", 8);
  std::mt19937_64 random(uint64_t(cases.number("seed", 1)) * 2 + uint64_t(eye));
  HeadPath       head{cases.real("max_degrees", 20.0), cases.real("max_degrees_per_band", 0.05),
                      cases.real("max_shift", 8.0), cases.real("max_perspective", 2e-5), start_sign};
  if (size_t(eye) < start_degrees.size()) {
    head.start_given   = true;
    head.start_degrees = start_degrees[size_t(eye)];
  }
  for (int frame = 0; frame < scenario.frames; ++frame)
    for (int b = 0; b < bands; ++b) {
      bool late_band = b % late == late - 1;
      scenario.band.push_back(head_path ? head.next(random, late_band, cx, cy) : rotation_homography(0.0, cx, cy));
      scenario.band_degrees.push_back(head_path ? head.degrees : 0.0);
    }
  if (lines_limit > 0 && lines_limit < scenario.lines()) {
    scenario.frames = 1;
    scenario.v_active = std::min(scenario.v_active, (lines_limit + kBandLines - 1) / kBandLines * kBandLines);
  }
  return scenario;
}

}  // namespace

int main(int argc, char** argv) {
  std::string case_path = "dv/tests/cases/top_perf.txt", csv_path, pairs_path;
  int         frames = 0, lines = 0, eyes = 2, first_lines = 32;
  bool        warm = true;
  double      start_sign = 0.0;
  int         lookahead = -1;
  int         source_width = 0, source_height = 0;
  bool        replacement_given = false;
  std::vector<double> start_degrees;
  CacheOrganization organization = request_order_organization();
  for (int i = 1; i < argc; ++i) {
    std::string option = argv[i];
    auto        value  = [&]() -> std::string {
      if (i + 1 >= argc) throw std::runtime_error("missing value after " + option);
      return argv[++i];
    };
    if (option == "--case") case_path = value();
    else if (option == "--csv") csv_path = value();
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
    Cases cases(case_path);
    FILE* csv = csv_path.empty() ? nullptr : std::fopen(csv_path.c_str(), "w");
    if (!csv_path.empty() && !csv) throw std::runtime_error("cannot write " + csv_path);
    if (csv) {
      std::fprintf(csv, "scenario,frame,line,degrees,pairs,requests");
      for (const char* name : {"touched", "new", "lru", "set", "demand"})
        for (const char* channel : {"red", "green", "blue", "shared"}) std::fprintf(csv, ",%s_%s", name, channel);
      std::fprintf(csv, ",probes,probe_fills\n");
    }
    const char* index_names[] = {"folded", "plain", "hashed", "linear", "linear-folded", "skewed"};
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
    Scenario still = make_scenario(cases, "0 degrees", false, 0, 1, lines, 0.0, {}, source_width, source_height);
    if (lookahead >= 0) still.lookahead = lookahead;
    failures += run(still, organization, warm, first_lines, {}, csv);
    for (int eye = 0; eye < eyes; ++eye) {
      Scenario moving =
          make_scenario(cases, "head path eye " + std::to_string(eye), true, eye, frames, lines, start_sign,
                        start_degrees, source_width, source_height);
      if (lookahead >= 0) moving.lookahead = lookahead;
      failures += run(moving, organization, warm, first_lines,
                      size_t(eye) < pair_limits.size() ? pair_limits[size_t(eye)] : std::map<int, int>{}, csv);
    }
    if (csv) std::fclose(csv);
    std::printf("%s cache_fill_model\n", failures ? "FAIL" : "DONE");
    return failures ? 1 : 0;
  } catch (const std::exception& error) {
    std::printf("FAIL cache_fill_model: %s\n", error.what());
    return 1;
  }
}
