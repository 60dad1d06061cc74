// =============================================================================
// tb_cache_ce.cpp : protocol counterexamples of the two lookup ports
// =============================================================================
// Included by tb_cache.cpp after tb_cache_dual.cpp, whose helpers it uses.

// -----------------------------------------------------------------------------
// Cycle records
// -----------------------------------------------------------------------------
// Cycles in which a probe was taken at the port and in which a probe line was
// allocated (cache_stats_probe_fill), both sampled before the clock edge
struct ProbeEvents {
  std::vector<uint64_t> taken;
  std::vector<uint64_t> allocated;
};

static void watched_step(Bench& bench, ProbeEvents& events) {
  const size_t waiting = bench.probes_pending();
  const uint64_t allocs = bench.probe_fills_;
  const uint64_t cycle = bench.cycle_;
  bench.step();
  if (bench.probes_pending() < waiting) events.taken.push_back(cycle);
  if (bench.probe_fills_ > allocs) events.allocated.push_back(cycle);
}

static uint64_t first_at_or_after(const std::vector<uint64_t>& cycles, uint64_t from) {
  for (uint64_t c : cycles) {
    if (c >= from) return c;
  }
  return UINT64_MAX;
}

// Position of a line's first fill request at or after a cycle in the request
// order, which is the allocation order of both ports
static long request_position(const Bench& bench, uint64_t line_addr, uint64_t from) {
  const auto& log = bench.request_log();
  for (size_t i = 0; i < log.size(); i++) {
    if (log[i].line_addr == line_addr && log[i].cycle >= from) return static_cast<long>(i);
  }
  return -1;
}

// -----------------------------------------------------------------------------
// Issue latency
// -----------------------------------------------------------------------------
// A lone probe miss with both ports idle gives the cycles from the probe
// taken to its allocation pulse, and from that pulse to the fill request.
// Pair and probe allocations share the address pipeline, so a pair's
// allocation cycle is its request cycle less the same latency.
struct IssueTiming {
  long take_to_alloc = -1;
  long alloc_to_request = -1;
};

static IssueTiming measure_issue(Bench& bench, const Source& src, int tx, int ty, int& index) {
  IssueTiming timing;
  ProbeEvents events;

  // A probe of a frame that no pair has named yet is dropped
  bench.offer(at_line(one_tile_pair(bench, src, tx ^ 2, ty, index++), 0, 0, true));
  bench.run_until_idle();

  const uint64_t start = bench.cycle_;
  const uint64_t line = tile_line(src, tx, ty);
  bench.probe(tile_probe(tx, ty, false, false));
  while (bench.probes_pending() != 0 || bench.cycle_ < start + 40) {
    if (bench.cycle_ > start + 2000) bench.fail("test error: calibration probe not taken");
    watched_step(bench, events);
  }
  bench.run_until_idle();
  const uint64_t taken = first_at_or_after(events.taken, start);
  const uint64_t alloc = first_at_or_after(events.allocated, start);
  const uint64_t request = first_request_after(bench, line, start);
  if (taken == UINT64_MAX || alloc == UINT64_MAX || request == UINT64_MAX || alloc < taken || request < alloc) {
    auto shown = [](uint64_t c) { return c == UINT64_MAX ? -1LL : static_cast<long long>(c); };
    bench.fail("test error: calibration probe taken at " + std::to_string(shown(taken)) + ", allocated at " +
               std::to_string(shown(alloc)) + ", fill requested at " + std::to_string(shown(request)));
  }
  timing.take_to_alloc = static_cast<long>(alloc - taken);
  timing.alloc_to_request = static_cast<long>(request - alloc);
  return timing;
}

static void print_timing(const std::string& name, const IssueTiming& t) {
  std::printf("%s: probe allocated %ld cycles after it was taken, fill requested %ld cycles after the allocation\n",
              name.c_str(), t.take_to_alloc, t.alloc_to_request);
}

// Fills ten tiles of a set in order, so that its pointer names the way of
// tile 2. From reset the row is empty with the pointer at way 0, so tile 2
// sits in way 2.
static void fill_set_ten(Bench& bench, const Source& src, const std::pair<int, int>* tiles, int& index) {
  for (int k = 0; k < kWays + 2; k++) {
    bench.offer(one_tile_pair(bench, src, tiles[k].first, tiles[k].second, index++));
    bench.run_until_idle();
  }
}

static bool fetched_on_read(Bench& bench, const Source& src, std::pair<int, int> tile, int line, int& index) {
  const uint64_t before = bench.fills_of(tile_line(src, tile.first, tile.second));
  offer_line(bench, {one_tile_pair(bench, src, tile.first, tile.second, index++)}, line);
  bench.run_until_idle();
  return bench.fills_of(tile_line(src, tile.first, tile.second)) != before;
}

// =============================================================================
// CE-2: due line passed by pairs of other sets
// =============================================================================
// A probe of tile B with a held fill while the queue is empty, so its line is
// due at once, then hits on tiles of other sets, then a pair that reads B.
// The hits must leave while B's fill is outstanding, and the pair reading B
// only after it.
static int run_ce2_other_sets(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x9800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  const int hold = static_cast<int>(cfg.num("hold_latency", 1000));
  const int others = static_cast<int>(cfg.num("other_pairs", 16));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  std::vector<std::pair<int, int>> hits;
  for (int ty = 0; ty < 4; ty++) {
    for (int tx = 0; tx < 16; tx++) hits.push_back({tx, ty});
  }
  std::vector<Pair> warm;
  for (const auto& t : hits) warm.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
  offer_line(bench, warm, 0);
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    const std::pair<int, int> b{40 + 3 * r, 30 + (r & 3)};
    const uint64_t line_b = tile_line(src, b.first, b.second);
    bench.hold_fill(line_b, hold);
    bench.probe(tile_probe(b.first, b.second, false, false));
    drain_probes(bench, 2000);

    const int out_line = 1 + 2 * r;
    std::vector<uint64_t> passing;
    for (int i = 0; i < others; i++) {
      std::pair<int, int> h;
      do {
        h = hits[static_cast<size_t>(bench.irange(0, static_cast<int>(hits.size()) - 1))];
      } while (tile_bank(h.first, h.second) == tile_bank(b.first, b.second) &&
               tile_set(h.first, h.second) == tile_set(b.first, b.second));
      const Pair hit = one_tile_pair(bench, src, h.first, h.second, index++);
      passing.push_back(bench.offer(at_line(hit, out_line, 2 * i, false)));
    }
    // Odd rounds read B with red only
    const auto& h = hits[static_cast<size_t>(r)];
    const int px[3] = {b.first, (r & 1) ? h.first : b.first, (r & 1) ? h.first : b.first};
    const int py[3] = {b.second, (r & 1) ? h.second : b.second, (r & 1) ? h.second : b.second};
    const uint64_t id = bench.offer(at_line(tile_pair(bench, src, px, py, index++), out_line, 2 * others, true));
    bench.run_until_idle();

    uint64_t passed = 0;
    for (uint64_t p : passing) passed = std::max(passed, bench.left_at(p));
    const uint64_t done = first_done(bench, line_b);
    const uint64_t fills_b = bench.fills_of(line_b);
    const bool b_fetched = fetched_on_read(bench, src, b, out_line + 1, index);
    std::printf("%s: %sB's fill back at %llu, %d hits of other sets left by %llu, the pair reading B at %llu; B "
                "fetched %llu times, again on a later read: %s\n",
                name.c_str(), label.c_str(), static_cast<unsigned long long>(done), others,
                static_cast<unsigned long long>(passed), static_cast<unsigned long long>(bench.left_at(id)),
                static_cast<unsigned long long>(fills_b), b_fetched ? "yes" : "no");
    v.expect(passed < done, label + "hits of other sets waited for B's due line");
    v.expect(bench.left_at(id) > done, label + "the pair reading B left before B's fill returned");
    v.expect(fills_b == 1 && !b_fetched, label + "tile B was not fetched exactly once");
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// CE-6: probe beside a pair that stays
// =============================================================================
// Pair P hits tile A of bank 0, set 37 (way 2, which the set's pointer
// names). In staying rounds P misses two tiles of bank 1, so it stays one
// cycle, and a probe of new tile T of the set is offered at a sweep of
// offsets around P. A probe allocated while P stays must skip A's way.
// In read-ID rounds every read ID is held by slow fills, P also misses tile M
// of the set and a tile of bank 1, M takes the last free read ID and the
// bank 1 miss waits. The probe is offered through the stay and must leave
// A's and M's ways alone.
static int run_ce6_staying_pair(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x8400000ULL);
  const int stay_rounds = static_cast<int>(cfg.num("stay_rounds", 22));
  const int rid_rounds = static_cast<int>(cfg.num("rid_rounds", 2));
  const int max_delay = static_cast<int>(cfg.num("max_delay", 10));
  const int min_during = static_cast<int>(cfg.num("min_during", 1));
  const int busy_fills = static_cast<int>(cfg.num("busy_fills", kSpecReadIds));
  const int hold = static_cast<int>(cfg.num("hold_latency", 600));
  const int hold_step = static_cast<int>(cfg.num("hold_step", 8));
  const int probe_wait = static_cast<int>(cfg.num("probe_after", 20));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  const IssueTiming timing = measure_issue(bench, src, 401, 251, index);
  print_timing(name, timing);

  // Staying for two misses in bank 1
  int ahead = 0;
  int during = 0;
  int push_or_after = 0;
  for (int r = 0; r < stay_rounds; r++) {
    const std::string label = "stay round " + std::to_string(r) + ": ";
    std::pair<int, int> tiles[kWays + 3];
    for (int k = 0; k < kWays + 3; k++) tiles[k] = set_tile(10 + 2 * (r % 8), 4 + 8 * (r / 8), k);
    const auto a = tiles[2];
    if (r == 0 && (tile_bank(a.first, a.second) != 0 || tile_set(a.first, a.second) != 37)) {
      bench.fail("test error: round 0 is not in bank 0, set 37");
    }
    fill_set_ten(bench, src, tiles, index);
    const auto t = tiles[kWays + 2];
    const std::pair<int, int> m1{301 + 4 * r, 100};
    const std::pair<int, int> m2{303 + 4 * r, 102};
    const uint64_t line_a = tile_line(src, a.first, a.second);
    const uint64_t line_t = tile_line(src, t.first, t.second);
    const uint64_t fills_a = bench.fills_of(line_a);

    const int px[3] = {a.first, m1.first, m2.first};
    const int py[3] = {a.second, m1.second, m2.second};
    const uint64_t start = bench.cycle_;
    const uint64_t at = start + 4;
    Pair p = at_line(tile_pair(bench, src, px, py, index++), 1 + 2 * r, 0, true);
    p.offer_cycle = at;
    const uint64_t id = bench.offer(p);
    const uint64_t probe_at = at + static_cast<uint64_t>(r % (max_delay + 1));
    ProbeEvents events;
    bool sent = false;
    while (!sent || bench.probes_pending() != 0 || bench.pending() != 0) {
      if (!sent && bench.cycle_ == probe_at) {
        bench.probe(tile_probe(t.first, t.second, false, false));
        sent = true;
      }
      if (bench.cycle_ > at + 4000) bench.fail("test error: pair or probe not taken");
      watched_step(bench, events);
    }
    for (int i = 0; i < 40; i++) watched_step(bench, events);
    bench.run_until_idle();

    const long pos_m1 = request_position(bench, tile_line(src, m1.first, m1.second), start);
    const long pos_m2 = request_position(bench, tile_line(src, m2.first, m2.second), start);
    const long pos_t = request_position(bench, line_t, start);
    const uint64_t own_a = requests_between(bench, line_a, bench.accepted_at(id), bench.left_at(id));
    const char* outcome;
    bool kept_expected = false;
    if (own_a != 0) {
      ahead++;
      outcome = "probe allocated ahead of the pair, which fetched A";
    } else if (pos_t > pos_m1 && pos_t < pos_m2) {
      during++;
      kept_expected = true;
      outcome = "probe allocated while the pair stayed";
    } else {
      push_or_after++;
      outcome = "probe allocated in the push cycle or later";
    }
    const uint64_t t_fills = bench.fills_of(line_t);
    const bool a_fetched = fetched_on_read(bench, src, a, 2 + 2 * r, index);
    const bool t_fetched = fetched_on_read(bench, src, t, 2 + 2 * r, index);
    std::printf("%s: %sprobe offered %+lld cycles after the pair, request order M1 %ld T %ld M2 %ld: %s; A fetched "
                "again on a later read: %s\n",
                name.c_str(), label.c_str(), static_cast<long long>(probe_at - at), pos_m1, pos_t, pos_m2, outcome,
                a_fetched ? "yes" : "no");
    v.expect(pos_m1 >= 0 && pos_m2 >= 0 && pos_m1 < pos_m2,
             label + "the two bank 1 misses were not requested in order");
    v.expect(t_fills == 1 && !t_fetched, label + "tile T was not fetched exactly once");
    if (kept_expected) {
      v.expect(!a_fetched && bench.fills_of(line_a) == fills_a,
               label + "a probe allocated while the pair stayed took A's way");
    }
  }
  std::printf("%s: %d stay rounds with the probe ahead of the pair, %d while it stayed, %d at its push or after\n",
              name.c_str(), ahead, during, push_or_after);
  v.expect(during >= min_during, "the case did not arise: no probe allocated in the set while the pair stayed");

  // Staying for a read ID
  for (int r = 0; r < rid_rounds; r++) {
    const std::string label = "read-ID round " + std::to_string(r) + ": ";
    std::pair<int, int> tiles[kWays + 4];
    for (int k = 0; k < kWays + 4; k++) tiles[k] = set_tile(10 + 2 * (r % 8), 6, k);
    fill_set_ten(bench, src, tiles, index);
    const auto a = tiles[2];
    const auto m = tiles[kWays + 2];
    const auto t = tiles[kWays + 3];
    const std::pair<int, int> n{301 + 4 * r, 110};
    const uint64_t line_a = tile_line(src, a.first, a.second);
    const uint64_t fills_a = bench.fills_of(line_a);

    // Slow fills of bank 3 tiles, returning hold_step apart
    for (int i = 0; i < busy_fills; i++) {
      const int cx = 1 + 2 * (i % 128);
      const int cy = 201 + 4 * r + 2 * (i / 128);
      bench.hold_fill(tile_line(src, cx, cy), hold + hold_step * i);
      bench.offer(one_tile_pair(bench, src, cx, cy, index++));
    }
    drain_pairs(bench);
    for (int i = 0; i < 20; i++) bench.step();
    const uint32_t busy = bench.rid_busy();

    const uint64_t start = bench.cycle_;
    const int px[3] = {a.first, m.first, n.first};
    const int py[3] = {a.second, m.second, n.second};
    const uint64_t id = bench.offer(at_line(tile_pair(bench, src, px, py, index++), 40 + 2 * r, 0, true));
    ProbeEvents events;
    for (int i = 0; i < probe_wait; i++) watched_step(bench, events);
    bench.probe(tile_probe(t.first, t.second, false, false));
    const uint64_t limit = bench.cycle_ + static_cast<uint64_t>(hold + hold_step * busy_fills) + 4000;
    while (bench.probes_pending() != 0 || bench.pending() != 0) {
      if (bench.cycle_ > limit) bench.fail("test error: pair or probe not taken");
      watched_step(bench, events);
    }
    bench.run_until_idle();

    const uint64_t taken = first_at_or_after(events.taken, start);
    const uint64_t request_n = first_request_after(bench, tile_line(src, n.first, n.second), start);
    const uint64_t push =
        request_n == UINT64_MAX ? UINT64_MAX : request_n - static_cast<uint64_t>(timing.alloc_to_request);
    const bool beside = taken != UINT64_MAX && push != UINT64_MAX && taken < push;
    const long pos_m = request_position(bench, tile_line(src, m.first, m.second), start);
    const long pos_n = request_position(bench, tile_line(src, n.first, n.second), start);
    const uint64_t own_a = requests_between(bench, line_a, bench.accepted_at(id), bench.left_at(id));
    std::vector<Pair> again;
    for (const auto& tile : {a, m, t}) again.push_back(one_tile_pair(bench, src, tile.first, tile.second, index++));
    const uint64_t before = bench.fills_requested_;
    offer_line(bench, again, 41 + 2 * r);
    bench.run_until_idle();
    const uint64_t misses = bench.fills_requested_ - before;
    std::printf("%s: %s%u read IDs busy when the pair came, probe taken %lld cycles after the pair was offered and "
                "%s its push, request order M %ld N %ld; %llu misses reading A, M and T again\n",
                name.c_str(), label.c_str(), busy, taken == UINT64_MAX ? -1LL : static_cast<long long>(taken - start),
                beside ? "before" : "not before", pos_m, pos_n, static_cast<unsigned long long>(misses));
    v.expect(busy >= static_cast<uint32_t>(busy_fills),
             label + "the case did not arise: " + std::to_string(busy) + " read IDs busy when the pair came");
    v.expect(beside, label + "the case did not arise: the probe was not taken before the pair's push");
    v.expect(own_a == 0 && bench.fills_of(line_a) == fills_a, label + "tile A, hit by the pair, was fetched again");
    v.expect(misses == 0, label + "the probe took a way that the pair hit or chose, or a tile was lost");
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// CE-11: probe looked up while a pair allocates twice in its bank
// =============================================================================
// Tiles 0 to 7 fill set S, so its pointer names tile 0's way. Pair P misses
// tile B (tile 8) in red and tile C (tile 9) in green, and hits tile A (tile
// 3) in blue, so it allocates in the bank for two cycles. A probe of B is
// offered at a sweep of offsets. When it was taken before P's allocation of C
// it must find B as a hit and make no fill. In every round the row must keep
// P's tags: A, B and C hit, and tiles 0 and 1, whose ways P took, miss.
static int run_ce11_old_row(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x8800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 22));
  const int max_delay = static_cast<int>(cfg.num("max_delay", 10));
  const int min_waited = static_cast<int>(cfg.num("min_waited", 1));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  const IssueTiming timing = measure_issue(bench, src, 401, 251, index);
  print_timing(name, timing);
  int waited = 0;
  int ahead = 0;
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    std::pair<int, int> tiles[kWays + 2];
    for (int k = 0; k < kWays + 2; k++) tiles[k] = set_tile(2 + 2 * (r % 8) + (r / 8 == 1 ? 1 : 0), 8 + 8 * (r / 8), k);
    fill_set(bench, src, tiles, index);
    const auto a = tiles[3];
    const auto b = tiles[kWays];
    const auto c = tiles[kWays + 1];
    const uint64_t line_b = tile_line(src, b.first, b.second);
    const uint64_t line_c = tile_line(src, c.first, c.second);
    const uint64_t fills_a = bench.fills_of(tile_line(src, a.first, a.second));

    const int px[3] = {b.first, c.first, a.first};
    const int py[3] = {b.second, c.second, a.second};
    const uint64_t start = bench.cycle_;
    const uint64_t at = start + 4;
    Pair p = at_line(tile_pair(bench, src, px, py, index++), 1 + 2 * r, 0, true);
    p.offer_cycle = at;
    bench.offer(p);
    const uint64_t probe_at = at + static_cast<uint64_t>(r % (max_delay + 1));
    const uint64_t allocs0 = bench.probe_fills_;
    ProbeEvents events;
    bool sent = false;
    while (!sent || bench.probes_pending() != 0 || bench.pending() != 0) {
      if (!sent && bench.cycle_ == probe_at) {
        bench.probe(tile_probe(b.first, b.second, false, false));
        sent = true;
      }
      if (bench.cycle_ > at + 4000) bench.fail("test error: pair or probe not taken");
      watched_step(bench, events);
    }
    for (int i = 0; i < 40; i++) watched_step(bench, events);
    bench.run_until_idle();
    const uint64_t probe_allocs = bench.probe_fills_ - allocs0;

    const uint64_t taken = first_at_or_after(events.taken, start);
    const uint64_t request_c = first_request_after(bench, line_c, start);
    // Cycles on the allocation pulse's time base
    const uint64_t compare = taken + static_cast<uint64_t>(timing.take_to_alloc);
    const uint64_t alloc_c = request_c - static_cast<uint64_t>(timing.alloc_to_request);
    const bool beside = probe_allocs == 0 && request_c != UINT64_MAX && compare < alloc_c;
    if (beside) waited++;
    if (probe_allocs != 0) ahead++;
    const uint64_t fills_b = bench.fills_of(line_b);
    const uint64_t fills_c = bench.fills_of(line_c);

    const uint64_t before = bench.fills_requested_;
    offer_line(bench, {one_tile_pair(bench, src, a.first, a.second, index++),
                       one_tile_pair(bench, src, b.first, b.second, index++),
                       one_tile_pair(bench, src, c.first, c.second, index++)},
               2 + 2 * r);
    bench.run_until_idle();
    const uint64_t misses = bench.fills_requested_ - before;
    const bool zero_fetched = fetched_on_read(bench, src, tiles[0], 2 + 2 * r, index);
    const bool one_fetched = fetched_on_read(bench, src, tiles[1], 2 + 2 * r, index);
    std::printf("%s: %sprobe offered %+lld cycles after the pair, first compare %lld cycles from the allocation of "
                "C, %llu probe lines; B fetched %llu times, C %llu; %llu misses reading A, B and C again, tiles 0 and "
                "1 fetched again: %s, %s\n",
                name.c_str(), label.c_str(), static_cast<long long>(probe_at - at),
                static_cast<long long>(compare) - static_cast<long long>(alloc_c),
                static_cast<unsigned long long>(probe_allocs), static_cast<unsigned long long>(fills_b),
                static_cast<unsigned long long>(fills_c), static_cast<unsigned long long>(misses),
                zero_fetched ? "yes" : "no", one_fetched ? "yes" : "no");
    v.expect(fills_b == 1 && fills_c == 1, label + "tile B or C was not fetched exactly once");
    v.expect(bench.fills_of(tile_line(src, a.first, a.second)) == fills_a,
             label + "tile A, hit by the pair, was fetched again");
    v.expect(misses == 0, label + "the row lost a tag of the pair");
    v.expect(zero_fetched && one_fetched, label + "an old tag of the row came back");
  }
  std::printf("%s: %d rounds with the probe in the port while the pair allocated, %d with the probe ahead\n",
              name.c_str(), waited, ahead);
  v.expect(waited >= min_waited, "the case did not arise: no probe was taken before the pair's allocation of C");
  return finish_case(bench, name, v);
}

// =============================================================================
// CE-12: probe allocated in the cycle of a pair's push
// =============================================================================
// Tiles 0 to 7 fill set S of bank 0, so its pointer names the way of A (tile
// 0). Pair P reads A and is held at the head by a slow fill of tile M in
// bank 1. The sweeps rotate over three forms of P:
//   pushed   P reads A in red and blue and misses M in green, so it is pushed
//            in the cycle of its lookup
//   staying  blue misses a second tile of bank 1, so P stays one cycle and is
//            pushed with its second allocation
//   hitting  P only hits A and follows pair Q, which misses M, by one cycle,
//            so P allocates nothing in its push cycle
// A probe of tile T (tile 8) with a fast fill is offered at a sweep of
// offsets. A probe line allocated in P's push cycle takes A's way and must be
// written after P is served, so P reads A although T's fill is back first.
static int run_ce12_push_cycle(const Config& cfg, Bench& bench, const std::string& name) {
  enum class Form { kPushed, kStaying, kHitting };
  static const char* const kFormName[3] = {"pushed", "staying", "hitting"};
  Source src = make_source(cfg, 0x8c00000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 24));
  const int max_delay = static_cast<int>(cfg.num("max_delay", 11));
  const int fast = static_cast<int>(cfg.num("probe_latency", 4));
  const int slow = static_cast<int>(cfg.num("miss_latency", 120));
  const int min_same = static_cast<int>(cfg.num("min_same_cycle", 1));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  const IssueTiming timing = measure_issue(bench, src, 401, 251, index);
  print_timing(name, timing);
  int same = 0;
  for (int r = 0; r < rounds; r++) {
    const Form form = static_cast<Form>((r / (max_delay + 1)) % 3);
    const std::string label = "round " + std::to_string(r) + " (" + kFormName[static_cast<int>(form)] + "): ";
    std::pair<int, int> tiles[kWays + 1];
    for (int k = 0; k <= kWays; k++) tiles[k] = set_tile(2 + 2 * (r % 8), 8 + 8 * (r / 8), k);
    fill_set(bench, src, tiles, index);
    const auto a = tiles[0];
    const auto t = tiles[kWays];

    // Slow misses of bank 1
    const std::pair<int, int> m{301 + 4 * (r % 48), 120 + 4 * (r / 48)};
    const std::pair<int, int> m2 = form == Form::kStaying ? std::pair<int, int>{303 + 4 * (r % 48), 122 + 4 * (r / 48)} : a;
    const uint64_t line_a = tile_line(src, a.first, a.second);
    const uint64_t line_t = tile_line(src, t.first, t.second);
    const uint64_t line_m = tile_line(src, m.first, m.second);
    const uint64_t line_m2 = tile_line(src, m2.first, m2.second);
    const uint64_t fills_a = bench.fills_of(line_a);
    bench.hold_fill(line_t, fast);
    bench.hold_fill(line_m, slow);
    if (form == Form::kStaying) bench.hold_fill(line_m2, slow);

    const uint64_t start = bench.cycle_;
    const uint64_t at = start + 4;
    uint64_t blocker = 0;
    if (form == Form::kHitting) {
      Pair q = at_line(one_tile_pair(bench, src, m.first, m.second, index++), 1 + 2 * r, 0, false);
      q.offer_cycle = at;
      blocker = bench.offer(q);
    }
    const int px[3] = {a.first, form == Form::kHitting ? a.first : m.first, m2.first};
    const int py[3] = {a.second, form == Form::kHitting ? a.second : m.second, m2.second};
    Pair p = at_line(tile_pair(bench, src, px, py, index++), 1 + 2 * r, form == Form::kHitting ? 2 : 0, true);
    p.offer_cycle = at;
    const uint64_t id = bench.offer(p);
    const uint64_t probe_at = at + static_cast<uint64_t>(r % (max_delay + 1));
    // Pushes are seen as a rise of the request queue's count. Nothing leaves
    // the queue in this window, because its first entry waits for M.
    ProbeEvents events;
    std::vector<uint64_t> pushes;
    auto step = [&]() {
      const int occupancy = bench.queue_occupancy();
      const uint64_t cycle = bench.cycle_;
      watched_step(bench, events);
      if (bench.queue_occupancy() > occupancy) pushes.push_back(cycle);
    };
    bool sent = false;
    while (!sent || bench.probes_pending() != 0 || bench.pending() != 0) {
      if (!sent && bench.cycle_ == probe_at) {
        bench.probe(tile_probe(t.first, t.second, false, false));
        sent = true;
      }
      if (bench.cycle_ > at + 4000) bench.fail("test error: pair or probe not taken");
      step();
    }
    for (int i = 0; i < 40; i++) step();
    bench.run_until_idle();

    // P is the last pair pushed. Its last allocation, seen from its fill
    // request, is printed beside it.
    const uint64_t alloc_t = first_at_or_after(events.allocated, start);
    const uint64_t push = pushes.empty() ? UINT64_MAX : pushes.back();
    uint64_t request_m = first_request_after(bench, form == Form::kStaying ? line_m2 : line_m, start);
    if (form == Form::kStaying) request_m = std::max(request_m, first_request_after(bench, line_m, start));
    const long long last_alloc = form == Form::kHitting || request_m == UINT64_MAX || push == UINT64_MAX
                                     ? 0LL
                                     : static_cast<long long>(request_m) - timing.alloc_to_request -
                                           static_cast<long long>(push);
    const uint64_t own_a = requests_between(bench, line_a, bench.accepted_at(id), bench.left_at(id));
    const bool in_push = alloc_t != UINT64_MAX && push != UINT64_MAX && alloc_t == push && own_a == 0;
    const bool t_first = first_done(bench, line_t) < bench.left_at(id);
    const uint64_t fills_t = bench.fills_of(line_t);
    const bool t_fetched = fetched_on_read(bench, src, t, 2 + 2 * r, index);
    const uint64_t a_before = bench.fills_of(line_a);
    const bool a_fetched = fetched_on_read(bench, src, a, 2 + 2 * r, index);
    if (in_push && t_first) same++;
    std::printf("%s: %s%zu pushes, probe offered %+lld cycles after the pair, allocated %lld cycles from the pair's "
                "push (its last allocation at %+lld), T's fill back %s the pair left, the pair fetched A %llu times; T "
                "fetched %llu times, A fetched again on a later read: %s\n",
                name.c_str(), label.c_str(), pushes.size(), static_cast<long long>(probe_at - at),
                alloc_t == UINT64_MAX || push == UINT64_MAX ? 0LL
                                                            : static_cast<long long>(alloc_t) - static_cast<long long>(push),
                last_alloc,
                t_first ? "before" : "after", static_cast<unsigned long long>(own_a),
                static_cast<unsigned long long>(fills_t), a_fetched ? "yes" : "no");
    v.expect(pushes.size() == (form == Form::kHitting ? 2u : 1u), label + "test error: pushes not seen");
    v.expect(fills_t == 1 && !t_fetched, label + "tile T was not fetched exactly once");
    if (in_push) {
      v.expect(a_fetched && a_before == fills_a, label + "the probe allocated in the push cycle did not take A's way");
    }
  }
  std::printf("%s: %d of %d rounds allocated the probe line in the pair's push cycle with T's fill back first\n",
              name.c_str(), same, rounds);
  v.expect(same >= min_same, "the case did not arise: no probe line was allocated in the cycle of the pair's push");
  return finish_case(bench, name, v);
}

// =============================================================================
// CE-13: two due lines of one way, the younger fill first
// =============================================================================
// Tiles 0 to 7 fill set S. Probe A (tile 8) takes tile 0's way with a late
// fill, seven allocations of tiles 9 to 15 bring the pointer back to that way
// (pairs in even rounds, which pass A's due line, probes in odd ones), and
// probe C (tile 16) takes it again with a fast fill. Pair P reads C. Both
// lines are due when C's fill returns, and A must be written first, so P
// leaves after A's fill and reads C, and C still hits afterwards.
static int run_ce13_due_order(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x9000000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int late = static_cast<int>(cfg.num("late_latency", 1500));
  const int fast = static_cast<int>(cfg.num("fast_latency", 30));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    const bool by_pairs = (r & 1) == 0;
    const std::string label = "round " + std::to_string(r) + (by_pairs ? " (pairs)" : " (probes)") + ": ";
    std::pair<int, int> tiles[17];
    for (int k = 0; k < 17; k++) tiles[k] = set_tile(3 + 2 * (r % 8), 7 + 2 * (r / 8), k);
    fill_set(bench, src, tiles, index);
    auto line = [&](int k) { return tile_line(src, tiles[k].first, tiles[k].second); };
    bench.hold_fill(line(8), late);
    bench.hold_fill(line(16), fast);

    bench.probe(tile_probe(tiles[8].first, tiles[8].second, false, false));
    drain_probes(bench, 2000);
    const int out_line = 1 + 2 * r;
    std::vector<uint64_t> passing;
    for (int k = 9; k < 16; k++) {
      if (by_pairs) {
        passing.push_back(bench.offer(at_line(one_tile_pair(bench, src, tiles[k].first, tiles[k].second, index++),
                                              out_line, 2 * (k - 9), false)));
        settle_pairs(bench);
      } else {
        bench.probe(tile_probe(tiles[k].first, tiles[k].second, false, false));
        drain_probes(bench, 2000);
      }
    }
    uint64_t passed = 0;
    const uint64_t limit = bench.cycle_ + static_cast<uint64_t>(late);
    // Pairs held by A's due line are caught by the check on their leaving cycles
    while ((bench.outstanding_pairs() != 0 || bench.pending() != 0) && bench.cycle_ < limit) bench.step();
    for (uint64_t id : passing) passed = std::max(passed, bench.left_at(id));
    const bool a_waiting = bench.fill_outstanding(line(8));
    for (int i = 0; i < 60; i++) bench.step();

    bench.probe(tile_probe(tiles[16].first, tiles[16].second, false, false));
    drain_probes(bench, 2000);
    const int cx[3] = {tiles[16].first, (r % 3 == 1) ? tiles[10].first : tiles[16].first, tiles[16].first};
    const int cy[3] = {tiles[16].second, (r % 3 == 1) ? tiles[10].second : tiles[16].second, tiles[16].second};
    const uint64_t id = bench.offer(at_line(tile_pair(bench, src, cx, cy, index++), out_line, 40, true));
    bench.run_until_idle();

    const uint64_t done_a = first_done(bench, line(8));
    const uint64_t done_c = first_done(bench, line(16));
    int once = 0;
    for (int k = 8; k <= 16; k++) once += bench.fills_of(line(k)) == 1 ? 1 : 0;
    const bool c_fetched = fetched_on_read(bench, src, tiles[16], out_line + 1, index);
    const bool a_fetched = fetched_on_read(bench, src, tiles[8], out_line + 1, index);
    std::printf("%s: %sC's fill back at %llu, A's at %llu, the pair reading C left at %llu; tiles 8 to 16 fetched "
                "once: %d of 9; C fetched again: %s, A fetched again: %s\n",
                name.c_str(), label.c_str(), static_cast<unsigned long long>(done_c),
                static_cast<unsigned long long>(done_a), static_cast<unsigned long long>(bench.left_at(id)), once,
                c_fetched ? "yes" : "no", a_fetched ? "yes" : "no");
    v.expect(a_waiting, label + "the case did not arise: A's fill returned before C was probed");
    v.expect(done_c < done_a, label + "the case did not arise: C's fill did not return before A's");
    if (by_pairs) v.expect(passed < done_a, label + "pairs that name other ways waited for A's due line");
    v.expect(bench.left_at(id) > done_a, label + "the pair reading C left before A's line could be written");
    v.expect(once == 9, label + "a tile of the set was not fetched exactly once");
    v.expect(!c_fetched, label + "tile C missed when read again");
    v.expect(a_fetched, label + "the case did not arise: C did not take A's way");
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// CE-14: a line at the head's mark with the due table full
// =============================================================================
// 64 probe lines in distinct places wait as due lines for held fills, and a
// few hits pass them. Probe C then allocates with a fast fill while the table
// is full, and pair P, the next pair, reads C. P must wait until a held fill
// returns and its line is written, then read C.
static int run_ce14_due_table_full(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x9400000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 2));
  const int hold_min = static_cast<int>(cfg.num("hold_min", 1800));
  const int hold_max = static_cast<int>(cfg.num("hold_max", 2200));
  const int fast = static_cast<int>(cfg.num("fast_latency", 10));
  const int before_count = static_cast<int>(cfg.num("pairs_before", 8));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  std::vector<std::pair<int, int>> hits;
  for (int ty = 0; ty < 8; ty++) {
    for (int tx = 0; tx < 16; tx++) hits.push_back({tx, ty});
  }
  std::vector<Pair> warm;
  for (const auto& t : hits) warm.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
  offer_line(bench, warm, 0);
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    std::vector<std::pair<int, int>> held;
    for (int i = 0; i < kSpecDueLines; i++) held.push_back({16 + i % 32, 16 + 8 * r + i / 32});
    const std::pair<int, int> c{60 + 2 * r, 40 + 8 * r};
    for (const auto& t : held) {
      bench.hold_fill(tile_line(src, t.first, t.second), bench.irange(hold_min, hold_max));
      bench.probe(tile_probe(t.first, t.second, false, false));
    }
    drain_probes(bench, 4000);
    const int out_line = 1 + 2 * r;
    std::vector<uint64_t> passing;
    for (int i = 0; i < before_count; i++) {
      const auto& h = hits[static_cast<size_t>(bench.irange(0, static_cast<int>(hits.size()) - 1))];
      const Pair hit = one_tile_pair(bench, src, h.first, h.second, index++);
      passing.push_back(bench.offer(at_line(hit, out_line, 2 * i, false)));
    }
    settle_pairs(bench);
    const uint64_t limit = bench.cycle_ + static_cast<uint64_t>(hold_min);
    while (bench.outstanding_pairs() != 0 && bench.cycle_ < limit) bench.step();
    const uint64_t line_c = tile_line(src, c.first, c.second);
    bench.hold_fill(line_c, fast);
    bench.probe(tile_probe(c.first, c.second, false, false));
    drain_probes(bench, 4000);
    const uint64_t id = bench.offer(at_line(one_tile_pair(bench, src, c.first, c.second, index++), out_line,
                                            2 * before_count, true));
    bench.run_until_idle();

    uint64_t first_back = UINT64_MAX;
    int once = 0;
    for (const auto& t : held) {
      const uint64_t line = tile_line(src, t.first, t.second);
      first_back = std::min(first_back, first_done(bench, line));
      once += bench.fills_of(line) == 1 ? 1 : 0;
    }
    uint64_t passed = 0;
    for (uint64_t p : passing) passed = std::max(passed, bench.left_at(p));
    const uint64_t requested_c = first_request(bench, line_c);
    const uint64_t fills_c = bench.fills_of(line_c);
    for (const auto& t : held) {
      const uint64_t fills = bench.fills_of(tile_line(src, t.first, t.second));
      if (fills != 1) {
        std::printf("%s: %sheld tile (%d,%d) fetched %llu times\n", name.c_str(), label.c_str(), t.first, t.second,
                    static_cast<unsigned long long>(fills));
      }
    }
    const bool c_fetched = fetched_on_read(bench, src, c, out_line + 1, index);
    std::printf("%s: %sC requested at %llu with its fill back at %llu, first held fill back at %llu, hits before C "
                "left by %llu, the pair reading C at %llu; %d of %d held tiles fetched once, C fetched %llu times\n",
                name.c_str(), label.c_str(), static_cast<unsigned long long>(requested_c),
                static_cast<unsigned long long>(first_done(bench, line_c)), static_cast<unsigned long long>(first_back),
                static_cast<unsigned long long>(passed), static_cast<unsigned long long>(bench.left_at(id)), once,
                kSpecDueLines, static_cast<unsigned long long>(fills_c));
    v.expect(requested_c < first_back,
             label + "the case did not arise: C was requested after a held fill returned");
    v.expect(first_done(bench, line_c) < first_back, label + "the case did not arise: C's fill was not back first");
    v.expect(passed < first_back, label + "hits that name no due line waited for the held fills");
    v.expect(bench.left_at(id) > first_back, label + "the pair reading C left with the due table full");
    v.expect(once == kSpecDueLines, label + "a held tile was not fetched exactly once");
    v.expect(fills_c == 1 && !c_fetched, label + "tile C was not fetched exactly once");
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
static bool run_ce_case(const std::string& test, const Config& cfg, Bench& bench, const std::string& name, int& rc) {
  static const std::map<std::string, int (*)(const Config&, Bench&, const std::string&)> routines = {
      {"ce2_other_sets", run_ce2_other_sets},
      {"ce6_staying_pair", run_ce6_staying_pair},
      {"ce11_old_row", run_ce11_old_row},
      {"ce12_push_cycle", run_ce12_push_cycle},
      {"ce13_due_order", run_ce13_due_order},
      {"ce14_due_table_full", run_ce14_due_table_full},
  };
  auto it = routines.find(test);
  if (it == routines.end()) return false;
  rc = it->second(cfg, bench, name);
  return true;
}
