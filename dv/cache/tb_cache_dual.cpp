// =============================================================================
// tb_cache_dual.cpp : cases of the pair and probe lookup ports
// =============================================================================
// Included by tb_cache.cpp ahead of main, so the bench and its helpers are in
// scope.

// -----------------------------------------------------------------------------
// Sizes of the two-port cache
// -----------------------------------------------------------------------------
constexpr int kSpecReadIds = 128;
constexpr int kSpecFillSlots = 320;
constexpr int kSpecDueLines = 64;
constexpr int kScrubCycles = kSets;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// One cycle, returning whether the probe at the port was taken in it
static bool step_probe(Bench& bench) {
  const size_t before = bench.probes_pending();
  bench.step();
  return bench.probes_pending() < before;
}

// Runs until the probe queue is empty and returns the cycle in which the
// last probe was taken
static uint64_t drain_probes(Bench& bench, uint64_t limit) {
  uint64_t taken = UINT64_MAX;
  const uint64_t end = bench.cycle_ + limit;
  while (bench.probes_pending() != 0) {
    if (bench.cycle_ >= end) bench.fail("probes not taken within " + std::to_string(limit) + " cycles");
    if (step_probe(bench)) taken = bench.cycle_ - 1;
  }
  return taken;
}

static void drain_pairs(Bench& bench) {
  while (bench.pending() != 0) bench.step();
}

// Pairs taken at the input reach the tag stage a few cycles later, and a
// probe offered before that could be looked up ahead of them. Wait for the
// lookup so that probe marks fall where the case needs them.
static void settle_pairs(Bench& bench) {
  drain_pairs(bench);
  for (int i = 0; i < 8; i++) bench.step();
}

static uint64_t requests_between(const Bench& bench, uint64_t line_addr, uint64_t from, uint64_t to) {
  uint64_t count = 0;
  for (const auto& r : bench.request_log()) {
    if (r.line_addr == line_addr && r.cycle >= from && r.cycle <= to) count++;
  }
  return count;
}

static uint64_t first_request(const Bench& bench, uint64_t line_addr) {
  return first_request_after(bench, line_addr, 0);
}

// Tile k of the set of (tx, ty), in the bank of (tx, ty)
static std::pair<int, int> set_tile(int tx, int ty, int k) {
  int x;
  int y;
  same_set_tile(tx, ty, k, &x, &y);
  return {x, y};
}

// Fills the eight ways of a set in order, so the set's pointer names the
// way of tile 0 again
static void fill_set(Bench& bench, const Source& src, const std::pair<int, int>* tiles, int& index) {
  for (int k = 0; k < kWays; k++) {
    bench.offer(one_tile_pair(bench, src, tiles[k].first, tiles[k].second, index++));
    bench.run_until_idle();
  }
}

// Probe of one window: tile t and, if others is set, a cold tile in each
// other bank
static Probe window_probe(int tx, int ty, bool others) {
  Probe p = tile_probe(tx, ty, false, false);
  if (others) {
    p.tiles.push_back({tx ^ 1, ty + 64});
    p.tiles.push_back({tx + 64, ty ^ 1});
    p.tiles.push_back({(tx ^ 1) + 128, (ty ^ 1) + 64});
  }
  return p;
}

static std::vector<int> int_list(const Config& cfg, const std::string& key, const std::string& dflt) {
  std::istringstream list(cfg.str(key, dflt));
  std::vector<int> values;
  for (int v; list >> v;) values.push_back(v);
  return values;
}

// -----------------------------------------------------------------------------
// Pair and probe missing in one set
// -----------------------------------------------------------------------------
// A pair misses tile A while the probe port misses A itself or tile B of the
// same set, in the same cycle or a few cycles apart. Neither tile may be
// allocated twice, and every later read hits.
static int run_pair_probe_set(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x5000000ULL);
  const std::vector<int> offsets = int_list(cfg, "offsets", "-2 -1 0 1 2");
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  bench.offer(at_line(one_tile_pair(bench, src, 0, 0, index++), 0, 0, true));
  bench.run_until_idle();

  int round = 0;
  for (int offset : offsets) {
    for (int same = 0; same < 2; same++, round++) {
      const std::string label = "round " + std::to_string(round) + " (offset " + std::to_string(offset) +
                                (same ? ", same tile" : ", same set") + "): ";
      const int bx = 2 + 2 * (round % 12);
      const int by = 6 + 2 * (round / 12);
      const auto a = set_tile(bx, by, 1);
      const auto b = same ? a : set_tile(bx, by, 2);
      const uint64_t line_a = tile_line(src, a.first, a.second);
      const uint64_t line_b = tile_line(src, b.first, b.second);
      const Probe probe = window_probe(b.first, b.second, (round & 2) != 0);

      const uint64_t pair_at = bench.cycle_ + 8;
      const uint64_t probe_at = pair_at + static_cast<uint64_t>(offset);
      Pair p = at_line(one_tile_pair(bench, src, a.first, a.second, index++), 1 + round, 0, true);
      p.offer_cycle = pair_at;
      const uint64_t id = bench.offer(p);
      uint64_t taken = UINT64_MAX;
      bool sent = false;
      while (bench.pending() != 0 || !sent || bench.probes_pending() != 0) {
        if (!sent && bench.cycle_ == probe_at) {
          bench.probe(probe);
          sent = true;
        }
        if (step_probe(bench)) taken = bench.cycle_ - 1;
        if (bench.cycle_ > pair_at + 2000) bench.fail("test error: pair or probe not taken");
      }
      bench.run_until_idle();
      const uint64_t accepted = bench.accepted_at(id);

      // Every tile read again hits
      std::vector<Pair> again;
      again.push_back(one_tile_pair(bench, src, a.first, a.second, index++));
      again.push_back(one_tile_pair(bench, src, b.first, b.second, index++));
      offer_line(bench, again, 100 + round);
      bench.run_until_idle();

      std::printf("%s: %spair taken at %+lld, probe at %+lld, A fetched %llu times, B %llu times\n", name.c_str(),
                  label.c_str(), static_cast<long long>(accepted - pair_at), static_cast<long long>(taken - pair_at),
                  static_cast<unsigned long long>(bench.fills_of(line_a)),
                  static_cast<unsigned long long>(bench.fills_of(line_b)));
      v.expect(accepted == pair_at, label + "the pair was not taken in the cycle it was offered");
      v.expect(taken == probe_at, label + "the probe was not taken in the cycle it was offered");
      v.expect(bench.fills_of(line_a) == 1, label + "tile A fetched " + std::to_string(bench.fills_of(line_a)) + " times");
      v.expect(bench.fills_of(line_b) == 1, label + "tile B fetched " + std::to_string(bench.fills_of(line_b)) + " times");
    }
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Probe taking the way of a pair pushed in the same cycle
// -----------------------------------------------------------------------------
// Tiles 0 to 7 fill a set, so its pointer names tile 0's way. Pair P hits
// tile 0 and the probe misses tile 8 of the set in the same cycle. The probe
// takes tile 0's way and its line is marked behind P, so P reads tile 0.
static int run_probe_same_cycle_way(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x5400000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 8));
  const int fast = static_cast<int>(cfg.num("probe_latency", 4));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    std::pair<int, int> tiles[kWays + 1];
    for (int k = 0; k <= kWays; k++) tiles[k] = set_tile(3 + 2 * (r % 8), 5 + 2 * (r / 8), k);
    fill_set(bench, src, tiles, index);
    const uint64_t line0 = tile_line(src, tiles[0].first, tiles[0].second);
    const uint64_t line8 = tile_line(src, tiles[kWays].first, tiles[kWays].second);
    const uint64_t fills0 = bench.fills_of(line0);

    // A fast probe fill makes a line written ahead of P visible as tile 8
    bench.hold_fill(line8, fast);
    const int px[3] = {tiles[0].first, (r & 1) ? tiles[1].first : tiles[0].first, tiles[0].first};
    const int py[3] = {tiles[0].second, (r & 1) ? tiles[1].second : tiles[0].second, tiles[0].second};
    const uint64_t at = bench.cycle_ + 8;
    Pair p = at_line(tile_pair(bench, src, px, py, index++), 1 + 2 * r, 0, true);
    p.offer_cycle = at;
    const uint64_t id = bench.offer(p);
    while (bench.cycle_ < at) bench.step();
    bench.probe(window_probe(tiles[kWays].first, tiles[kWays].second, (r & 2) != 0));
    uint64_t taken = UINT64_MAX;
    while (bench.probes_pending() != 0 || bench.pending() != 0) {
      if (step_probe(bench)) taken = bench.cycle_ - 1;
      if (bench.cycle_ > at + 2000) bench.fail("test error: pair or probe not taken");
    }
    bench.run_until_idle();
    const uint64_t accepted = bench.accepted_at(id);

    // Tile 8 hits, and tile 0 is fetched again because the probe took its way
    offer_line(bench, {one_tile_pair(bench, src, tiles[kWays].first, tiles[kWays].second, index++)}, 2 + 2 * r);
    bench.run_until_idle();
    const uint64_t line8_fills = bench.fills_of(line8);
    offer_line(bench, {one_tile_pair(bench, src, tiles[0].first, tiles[0].second, index++)}, 2 + 2 * r);
    bench.run_until_idle();
    const uint64_t refetched = bench.fills_of(line0) - fills0;
    std::printf("%s: %spair taken at %llu, probe at %llu, tile 8 fetched %llu times, tile 0 fetched again %llu times\n",
                name.c_str(), label.c_str(), static_cast<unsigned long long>(accepted),
                static_cast<unsigned long long>(taken), static_cast<unsigned long long>(line8_fills),
                static_cast<unsigned long long>(refetched));
    v.expect(accepted == at && taken == at, label + "the case did not arise: pair and probe not taken in one cycle");
    v.expect(line8_fills == 1, label + "tile 8 fetched " + std::to_string(line8_fills) + " times");
    v.expect(refetched == 1, label + "the probe did not take the way that the pointer names (tile 0 fetched again " +
                                 std::to_string(refetched) + " times)");
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Two probe lines on one way
// -----------------------------------------------------------------------------
// Tiles 0 to 7 fill a set. Probe tile 8 takes way w0, pairs read tile 8,
// probes of tiles 9 to 15 take the other ways, probe tile 16 takes w0 again,
// and pairs read tile 16. The two lines of w0 are due in allocation order
// whichever fill is late, and each pair reads its own tile.
static int run_probe_lines_one_way(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x5800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int late = static_cast<int>(cfg.num("late_latency", 900));
  const int fast = static_cast<int>(cfg.num("fast_latency", 30));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    std::pair<int, int> tiles[17];
    for (int k = 0; k < 17; k++) tiles[k] = set_tile(2 + 2 * (r % 8), 9 + 2 * (r / 8), k);
    fill_set(bench, src, tiles, index);
    auto line = [&](int k) { return tile_line(src, tiles[k].first, tiles[k].second); };
    auto pair_of = [&](int red, int green, int blue) {
      const int px[3] = {tiles[red].first, tiles[green].first, tiles[blue].first};
      const int py[3] = {tiles[red].second, tiles[green].second, tiles[blue].second};
      return tile_pair(bench, src, px, py, index++);
    };
    // Variant: first line late, both late, or second line late
    const int variant = r % 3;
    bench.hold_fill(line(8), variant == 2 ? fast : late);
    bench.hold_fill(line(16), variant == 0 ? fast : late + 100);

    const int out_line = 1 + 2 * r;
    int x = 0;
    bench.probe(tile_probe(tiles[8].first, tiles[8].second, false, false));
    drain_probes(bench, 2000);
    bench.offer(at_line(pair_of(8, 8, 8), out_line, 2 * x++, false));
    bench.offer(at_line(pair_of(8, 3, 8), out_line, 2 * x++, false));
    settle_pairs(bench);
    for (int k = 9; k < 16; k++) {
      bench.probe(tile_probe(tiles[k].first, tiles[k].second, false, false));
      drain_probes(bench, 2000);
    }
    bench.offer(at_line(pair_of(8, 8, 8), out_line, 2 * x++, false));
    settle_pairs(bench);
    bench.probe(tile_probe(tiles[16].first, tiles[16].second, false, false));
    drain_probes(bench, 2000);
    bench.offer(at_line(pair_of(16, 16, 16), out_line, 2 * x++, false));
    bench.offer(at_line(pair_of(16, 9, 16), out_line, 2 * x++, true));
    bench.run_until_idle();
    const uint64_t fills8 = bench.fills_of(line(8));
    const uint64_t fills16 = bench.fills_of(line(16));

    // Tiles 9 to 16 hit, tile 8 lost its way to tile 16
    std::vector<Pair> again;
    for (int k = 9; k <= 16; k++) again.push_back(one_tile_pair(bench, src, tiles[k].first, tiles[k].second, index++));
    const uint64_t before = bench.fills_requested_;
    offer_line(bench, again, out_line + 1);
    bench.run_until_idle();
    const uint64_t hits_missed = bench.fills_requested_ - before;
    offer_line(bench, {one_tile_pair(bench, src, tiles[8].first, tiles[8].second, index++)}, out_line + 1);
    bench.run_until_idle();
    std::printf("%s: %svariant %d: tile 8 fetched %llu then %llu times, tile 16 %llu times, %llu fills reading 9 to 16 "
                "again\n",
                name.c_str(), label.c_str(), variant, static_cast<unsigned long long>(fills8),
                static_cast<unsigned long long>(bench.fills_of(line(8))), static_cast<unsigned long long>(fills16),
                static_cast<unsigned long long>(hits_missed));
    v.expect(fills8 == 1 && fills16 == 1, label + "a probed tile was not fetched exactly once");
    v.expect(hits_missed == 0, label + "a probed line was lost");
    v.expect(bench.fills_of(line(8)) == 2, label + "the case did not arise: tile 16 did not take tile 8's way");
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Due line with a late fill while 64 due lines wait
// -----------------------------------------------------------------------------
// Hits and probes alternate, each probe marked at the next hit, with every
// probe fill late. The first 64 lines wait as due lines and the hits pass
// them. At the 65th mark the table is full, so the queue stops there until a
// waiting line is written.
static int run_due_lines_full(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x5c00000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 2));
  const int hold_min = static_cast<int>(cfg.num("hold_min", 1000));
  const int hold_max = static_cast<int>(cfg.num("hold_max", 1200));
  const int last_hold = static_cast<int>(cfg.num("last_hold", 2000));
  const int after = static_cast<int>(cfg.num("pairs_after", 8));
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
    const int count = kSpecDueLines + 1;
    std::vector<std::pair<int, int>> probed;
    for (int i = 0; i < count; i++) probed.push_back({16 + i % 32, 16 + 8 * r + i / 32});
    const int out_line = 1 + 2 * r;
    int x = 0;
    std::vector<uint64_t> before_mark;
    for (int i = 0; i < count; i++) {
      const auto& h = hits[static_cast<size_t>(bench.irange(0, static_cast<int>(hits.size()) - 1))];
      before_mark.push_back(bench.offer(at_line(one_tile_pair(bench, src, h.first, h.second, index++), out_line, 2 * x++, false)));
      settle_pairs(bench);
      const int hold = i + 1 == count ? last_hold : bench.irange(hold_min, hold_max);
      bench.hold_fill(tile_line(src, probed[i].first, probed[i].second), hold);
      bench.probe(tile_probe(probed[i].first, probed[i].second, false, false));
      drain_probes(bench, 4000);
    }
    std::vector<uint64_t> behind;
    for (int i = 0; i < after; i++) {
      const auto& h = hits[static_cast<size_t>(bench.irange(0, static_cast<int>(hits.size()) - 1))];
      behind.push_back(bench.offer(at_line(one_tile_pair(bench, src, h.first, h.second, index++), out_line, 2 * x++,
                                           i + 1 == after)));
    }
    bench.run_until_idle();

    uint64_t first_back = UINT64_MAX;
    uint64_t last_requested = first_request(bench, tile_line(src, probed.back().first, probed.back().second));
    int fetched_once = 0;
    for (int i = 0; i < count; i++) {
      const uint64_t line = tile_line(src, probed[i].first, probed[i].second);
      if (i + 1 < count) first_back = std::min(first_back, first_done(bench, line));
      fetched_once += bench.fills_of(line) == 1 ? 1 : 0;
    }
    // The 65th mark is the hit offered after the 65th probe, the first of behind
    uint64_t passed_last = 0;
    for (size_t i = 1; i < before_mark.size(); i++) passed_last = std::max(passed_last, bench.left_at(before_mark[i]));
    const uint64_t stopped = bench.left_at(behind.front());
    std::printf("%s: %s65th probe line requested at %llu, first of the 64 back at %llu; hits before the 65th mark "
                "left by %llu, the hit at it at %llu; %d of %d probed tiles fetched once\n",
                name.c_str(), label.c_str(), static_cast<unsigned long long>(last_requested),
                static_cast<unsigned long long>(first_back), static_cast<unsigned long long>(passed_last),
                static_cast<unsigned long long>(stopped), fetched_once, count);
    v.expect(last_requested < first_back,
             label + "the case did not arise: the 65th probe line was requested after a waiting line's fill returned");
    v.expect(passed_last < first_back, label + "hits that name no due line waited for the probe fills");
    v.expect(stopped >= first_back, label + "the entry at the 65th mark was served with 64 due lines waiting");
    v.expect(fetched_once == count, label + "a probed tile was not fetched exactly once");

    const uint64_t fills0 = bench.fills_requested_;
    std::vector<Pair> again;
    for (const auto& t : probed) again.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
    offer_line(bench, again, out_line + 1);
    bench.run_until_idle();
    v.expect(bench.fills_requested_ == fills0, label + "a probed tile missed when read");
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Probe waiting for read IDs
// -----------------------------------------------------------------------------
// Demand misses with slow fills take every read ID, with more pairs waiting
// to enter, while probes of four tiles each wait at the probe port. No probed
// tile may be dropped: each is fetched once and hits when read.
static int run_probe_rid_wait(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x6000000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 2));
  const int demand = static_cast<int>(cfg.num("demand_misses", 180));
  const int probes = static_cast<int>(cfg.num("probes", 40));
  const int hold_min = static_cast<int>(cfg.num("hold_min", 1200));
  const int hold_max = static_cast<int>(cfg.num("hold_max", 1600));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  bench.offer(at_line(one_tile_pair(bench, src, 0, 0, index++), 0, 0, true));
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    const int row0 = 4 + 64 * r;
    std::vector<std::pair<int, int>> demand_tiles;
    for (int i = 0; i < demand; i++) demand_tiles.push_back({i % 200, row0 + i / 200});
    std::vector<Probe> probe_list;
    std::vector<std::pair<int, int>> probe_tiles;
    for (int i = 0; i < probes; i++) {
      // Aligned 2x2 block: one tile per bank
      const int tx = 2 * (i % 100);
      const int ty = row0 + 20 + 2 * (i / 100);
      Probe p;
      for (int b = 0; b < 4; b++) {
        p.tiles.push_back({tx + (b & 1), ty + (b >> 1)});
        probe_tiles.push_back({tx + (b & 1), ty + (b >> 1)});
      }
      probe_list.push_back(p);
    }
    const uint64_t fills0 = bench.fills_requested_;
    for (size_t i = 0; i < demand_tiles.size(); i++) {
      const auto& t = demand_tiles[i];
      bench.hold_fill(tile_line(src, t.first, t.second), bench.irange(hold_min, hold_max));
      bench.offer(at_line(one_tile_pair(bench, src, t.first, t.second, index++), 1 + 2 * r,
                          static_cast<int>(2 * i), i + 1 == demand_tiles.size()));
    }
    // Probes go in once the demand has had time to take the read IDs
    for (int i = 0; i < 200; i++) bench.step();
    for (const Probe& p : probe_list) bench.probe(p);
    uint32_t peak_waiting = 0;
    uint64_t full_cycles = 0;
    uint64_t pairs_waiting_cycles = 0;
    const uint64_t end = bench.cycle_ + 4ULL * static_cast<uint64_t>(hold_max) * static_cast<uint64_t>(probes);
    while (bench.probes_pending() != 0) {
      if (bench.cycle_ >= end) bench.fail("probes still waiting at the port");
      const uint32_t busy = bench.rid_busy();
      peak_waiting = std::max(peak_waiting, busy);
      if (busy >= static_cast<uint32_t>(kSpecReadIds)) {
        full_cycles++;
        if (bench.pending() != 0) pairs_waiting_cycles++;
      }
      bench.step();
    }
    bench.run_until_idle();
    int once = 0;
    for (const auto& t : probe_tiles) once += bench.fills_of(tile_line(src, t.first, t.second)) == 1 ? 1 : 0;
    const uint64_t fills = bench.fills_requested_ - fills0;

    const uint64_t fills1 = bench.fills_requested_;
    std::vector<Pair> again;
    for (const auto& t : probe_tiles) again.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
    offer_line(bench, again, 2 + 2 * r);
    bench.run_until_idle();
    const uint64_t missed = bench.fills_requested_ - fills1;
    std::printf("%s: %s%d demand misses, %zu probed tiles; while probes waited at most %u read IDs busy, %llu cycles "
                "with all %d busy (%llu of them with pairs waiting to enter); %d probed tiles fetched once, %llu fills "
                "in all (%zu expected), %llu misses when the probed tiles were read\n",
                name.c_str(), label.c_str(), demand, probe_tiles.size(), peak_waiting,
                static_cast<unsigned long long>(full_cycles), kSpecReadIds,
                static_cast<unsigned long long>(pairs_waiting_cycles), once, static_cast<unsigned long long>(fills),
                demand_tiles.size() + probe_tiles.size(), static_cast<unsigned long long>(missed));
    v.expect(full_cycles > 0, label + "the case did not arise: read IDs never all " + std::to_string(kSpecReadIds) +
                                  " busy while a probe waited");
    v.expect(pairs_waiting_cycles > 0, label + "the case did not arise: no pair waited to enter with the read IDs busy");
    v.expect(once == static_cast<int>(probe_tiles.size()), label + "a probed tile was dropped or fetched twice");
    v.expect(fills == demand_tiles.size() + probe_tiles.size(), label + "fill count differs from the tiles named");
    v.expect(missed == 0, label + "a probed tile missed when read");
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Error response on a probe fill
// -----------------------------------------------------------------------------
// Tiles are picked by the memory model's error rule. A probe fetches error
// tile E; a later pair reads E with one channel and clean tiles with the
// others, and another reads E with every channel. Only the footprints on E
// are poisoned, each pair counts its pixels with a poisoned footprint, and E
// is not fetched again.
static int run_probe_fill_error(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x6400000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 12));
  const double rate = cfg.num("error_lines", 0.0);
  Verdict v;
  if (rate <= 0.0) bench.fail("test error: error_lines must be set");
  bench.set_filter_mode(1);
  int index = 0;
  std::vector<std::pair<int, int>> bad;
  std::vector<std::pair<int, int>> good;
  for (int ty = 8; ty < 200 && (bad.size() < static_cast<size_t>(rounds) || good.size() < 2 * static_cast<size_t>(rounds)); ty += 3) {
    for (int tx = 4; tx < 200; tx += 5) {
      if (error_line(tile_line(src, tx, ty), rate)) {
        if (bad.size() < static_cast<size_t>(rounds)) bad.push_back({tx, ty});
      } else if (good.size() < 2 * static_cast<size_t>(rounds)) {
        good.push_back({tx, ty});
      }
    }
  }
  if (bad.size() < static_cast<size_t>(rounds)) bench.fail("test error: too few error tiles");
  bench.offer(at_line(one_tile_pair(bench, src, good[0].first, good[0].second, index++), 0, 0, true));
  bench.run_until_idle();
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    const auto e = bad[static_cast<size_t>(r)];
    const auto c1 = good[static_cast<size_t>(2 * r)];
    const auto c2 = good[static_cast<size_t>(2 * r + 1)];
    offer_line(bench, {one_tile_pair(bench, src, c1.first, c1.second, index++),
                       one_tile_pair(bench, src, c2.first, c2.second, index++)}, 1 + 3 * r);
    bench.run_until_idle();
    const uint64_t line_e = tile_line(src, e.first, e.second);
    const uint64_t pixels0 = bench.poisoned_pixels_;
    const uint64_t errors0 = bench.error_pulses_;
    bench.probe(tile_probe(e.first, e.second, false, false));
    drain_probes(bench, 2000);
    // Even rounds read E once its fill is back, odd rounds at once
    if ((r & 1) == 0) {
      while (bench.fill_outstanding(line_e) || bench.fills_of(line_e) == 0) bench.step();
    }
    const int channel = r % 3;
    int px[3];
    int py[3];
    for (int c = 0; c < 3; c++) {
      const auto& t = c == channel ? e : (c == (channel + 1) % 3 ? c1 : c2);
      px[c] = t.first;
      py[c] = t.second;
    }
    std::vector<Pair> pairs;
    pairs.push_back(tile_pair(bench, src, px, py, index++));
    pairs.push_back(one_tile_pair(bench, src, e.first, e.second, index++));
    offer_line(bench, pairs, 2 + 3 * r);
    bench.run_until_idle();
    const uint64_t pixels = bench.poisoned_pixels_ - pixels0;
    const uint64_t errors = bench.error_pulses_ - errors0;
    std::printf("%s: %serror tile (%d,%d) read by channel %d, %llu poisoned pixels counted, %llu error pulses, "
                "fetched %llu times\n",
                name.c_str(), label.c_str(), e.first, e.second, channel, static_cast<unsigned long long>(pixels),
                static_cast<unsigned long long>(errors), static_cast<unsigned long long>(bench.fills_of(line_e)));
    // Both pixels of each pair read E in one channel at least
    v.expect(pixels == 4, label + "poisoned pixels " + std::to_string(pixels) + ", expected 4");
    v.expect(errors == 1, label + "error pulses " + std::to_string(errors) + ", expected 1");
    v.expect(bench.fills_of(line_e) == 1, label + "the error tile was fetched again");
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Reset with due lines waiting
// -----------------------------------------------------------------------------
// Probe lines with slow fills wait as due lines behind hits that have left,
// and demand misses wait in the queue, when the block is reset. A pair and a
// probe are offered in the first cycle after the reset. The buffer contents
// change at the reset, so any line or fill kept across it reads wrong texels.
static int run_reset_due_lines(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x6800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const int probes = static_cast<int>(cfg.num("probes", 24));
  const int hold = static_cast<int>(cfg.num("hold_latency", 2000));
  Verdict v;
  bench.set_rewrite_at_reset(true);
  bench.set_filter_mode(1);
  int index = 0;
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    std::vector<std::pair<int, int>> hits;
    for (int i = 0; i < 32; i++) hits.push_back({i % 16, i / 16});
    std::vector<Pair> warm;
    for (const auto& t : hits) warm.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
    offer_line(bench, warm, 0);
    bench.run_until_idle();

    std::vector<std::pair<int, int>> probed;
    for (int i = 0; i < probes; i++) probed.push_back({20 + i, 20 + r});
    int x = 0;
    for (const auto& t : probed) {
      const auto& h = hits[static_cast<size_t>(bench.irange(0, 31))];
      bench.offer(at_line(one_tile_pair(bench, src, h.first, h.second, index++), 1, 2 * x++, false));
      settle_pairs(bench);
      bench.hold_fill(tile_line(src, t.first, t.second), hold);
      bench.probe(tile_probe(t.first, t.second, false, false));
      drain_probes(bench, 2000);
    }
    std::vector<uint64_t> behind;
    for (int i = 0; i < 4; i++) {
      const auto& h = hits[static_cast<size_t>(i)];
      behind.push_back(bench.offer(at_line(one_tile_pair(bench, src, h.first, h.second, index++), 1, 2 * x++, false)));
    }
    // Demand misses queued behind
    for (int i = 0; i < 8; i++) {
      bench.hold_fill(tile_line(src, 60 + i, 40 + r), hold);
      bench.offer(at_line(one_tile_pair(bench, src, 60 + i, 40 + r, index++), 1, 2 * x++, i == 7));
    }
    const uint64_t limit = bench.cycle_ + static_cast<uint64_t>(hold) / 2;
    while (bench.left_at(behind.back()) == UINT64_MAX && bench.cycle_ < limit) bench.step();
    const int extra = bench.irange(0, 40);
    for (int i = 0; i < extra; i++) bench.step();
    int waiting = 0;
    for (const auto& t : probed) waiting += bench.fill_outstanding(tile_line(src, t.first, t.second)) ? 1 : 0;
    const bool passed = bench.left_at(behind.back()) != UINT64_MAX;
    const uint64_t queued = bench.outstanding_pairs();

    std::vector<uint64_t> fills_before;
    for (const auto& t : probed) fills_before.push_back(bench.fills_of(tile_line(src, t.first, t.second)));
    bench.reset_in_traffic(bench.irange(1, 4));
    const uint64_t reset_end = bench.cycle_;

    // First cycle after reset: a pair that reads probed tile 0, a probe of tile 1
    Pair first = at_line(one_tile_pair(bench, src, probed[0].first, probed[0].second, index++), 2, 0, false);
    first.offer_cycle = bench.cycle_;
    const uint64_t first_id = bench.offer(first);
    bench.probe(tile_probe(probed[1].first, probed[1].second, false, false));
    std::vector<Pair> rest;
    for (size_t i = 2; i < probed.size(); i++) rest.push_back(one_tile_pair(bench, src, probed[i].first, probed[i].second, index++));
    rest.push_back(one_tile_pair(bench, src, probed[1].first, probed[1].second, index++));
    for (size_t i = 0; i < rest.size(); i++) bench.offer(at_line(rest[i], 2, static_cast<int>(2 * i + 2), i + 1 == rest.size()));
    bench.run_until_idle();
    int refetched = 0;
    for (size_t i = 0; i < probed.size(); i++) {
      refetched += bench.fills_of(tile_line(src, probed[i].first, probed[i].second)) == fills_before[i] + 1 ? 1 : 0;
    }
    std::printf("%s: %sreset with %d probe lines waiting for fills, hits past their marks %s, %llu pairs in the cache; "
                "the first pair after reset taken %llu cycles after it; %d of %zu probed tiles fetched once after it\n",
                name.c_str(), label.c_str(), waiting, passed ? "yes" : "no", static_cast<unsigned long long>(queued),
                static_cast<unsigned long long>(bench.accepted_at(first_id) - reset_end), refetched, probed.size());
    v.expect(waiting > 0 && passed, label + "the case did not arise: no due line waiting at the reset");
    v.expect(refetched == static_cast<int>(probed.size()), label + "a tile probed before the reset was not fetched "
                                                                   "exactly once after it");
  }
  std::printf("%s: %llu read IDs of discarded fills reused after a reset\n", name.c_str(),
              static_cast<unsigned long long>(bench.rid_reuse_after_reset_));
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Scrub with probes waiting
// -----------------------------------------------------------------------------
// Flips through new buffers that read the same 1,024 tiles. Once a number is
// recycled its claim starts a scrub, and the flip probes presented right after
// the arming must wait at the port until the scrub is done, then allocate.
// The flip band then reads the region: probed tiles hit, and every tile is
// fetched once for the new buffer.
static int run_scrub_probe_wait(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 7));
  const int flip_probes = static_cast<int>(cfg.num("flip_probes", 32));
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
  offer_region(make_source(cfg, 0x7000000ULL), 0);
  bench.run_until_idle();
  int recycled_rounds = 0;
  for (int r = 1; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    const Source next = make_source(cfg, 0x7000000ULL + span * static_cast<uint64_t>(r));
    bench.arm_flip(next, r);
    const uint64_t armed = bench.cycle_;
    for (int i = 0; i < 4; i++) bench.step();
    std::vector<std::pair<int, int>> order = region;
    std::shuffle(order.begin(), order.end(), bench.rng());
    order.resize(static_cast<size_t>(flip_probes));
    for (const auto& t : order) bench.probe(tile_probe(t.first, t.second, true, true));
    uint64_t first_taken = UINT64_MAX;
    const uint64_t end = bench.cycle_ + 4000;
    while (bench.probes_pending() != 0 && bench.cycle_ < end) {
      if (step_probe(bench) && first_taken == UINT64_MAX) first_taken = bench.cycle_ - 1;
    }
    const bool all_taken = bench.probes_pending() == 0;
    bench.run_until_idle();
    std::vector<uint64_t> probe_fills;
    for (const auto& t : order) probe_fills.push_back(bench.fills_of(tile_line(next, t.first, t.second)));
    bench.disarm_flip();
    bench.unpin_after_line(16 * r);
    offer_region(next, r);
    bench.run_until_idle();
    uint64_t first_fill = UINT64_MAX;
    for (const auto& q : bench.request_log()) {
      if (q.cycle >= armed && q.line_addr >= next.base && q.line_addr < next.base + span) first_fill = std::min(first_fill, q.cycle);
    }
    int probed_once = 0;
    for (uint64_t f : probe_fills) probed_once += f == 1 ? 1 : 0;
    int fetched = 0;
    for (const auto& t : region) fetched += bench.fills_of(tile_line(next, t.first, t.second)) == 1 ? 1 : 0;
    const bool recycled = r + 1 > numbers;
    std::printf("%s: %sfirst flip probe taken %lld cycles after the arming, first fill of the new buffer %lld after it, "
                "%d of %d probed tiles fetched by their probe, %d of %zu tiles fetched once%s\n",
                name.c_str(), label.c_str(),
                first_taken == UINT64_MAX ? -1LL : static_cast<long long>(first_taken - armed),
                first_fill == UINT64_MAX ? -1LL : static_cast<long long>(first_fill - armed), probed_once, flip_probes,
                fetched, region.size(), recycled ? " (recycled number)" : "");
    v.expect(all_taken, label + "flip probes still waiting 4,000 cycles after the arming");
    if (recycled) {
      recycled_rounds++;
      v.expect(first_taken != UINT64_MAX && first_taken >= armed + static_cast<uint64_t>(kScrubCycles),
               label + "a flip probe was taken before the scrub could end");
      v.expect(first_fill >= armed + static_cast<uint64_t>(kScrubCycles),
               label + "a fill of the new buffer was requested before the scrub could end");
    }
    v.expect(probed_once == flip_probes, label + "a flip probe below the pin limit did not fetch its tile");
    v.expect(fetched == static_cast<int>(region.size()), label + "a tile of the new buffer was not fetched exactly once");
  }
  v.expect(recycled_rounds > 0, "no round recycled a number");
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// DR-31: probes allocating in the set that a staying pair hits
// -----------------------------------------------------------------------------
// Tiles 0 to 7 fill set S of bank 0, so its pointer names tile 0's way. Pair
// P reads tile 0 in red and misses twice in bank 1, so it stays in the pair
// port for a second cycle. A probe of tile 8 of S is offered zero to
// max_delay cycles after P. A probe looked up while P stays must skip tile
// 0's way, and P must read tile 0 whatever the probe did.
static int run_dr31_staying_pair(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x7800000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 16));
  const int max_delay = static_cast<int>(cfg.num("max_delay", 8));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  int before = 0;
  int skipped = 0;
  int after = 0;
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    std::pair<int, int> tiles[kWays + 1];
    for (int k = 0; k <= kWays; k++) tiles[k] = set_tile(2 + 2 * (r % 8), 4 + 2 * (r / 8), k);
    fill_set(bench, src, tiles, index);
    const uint64_t line0 = tile_line(src, tiles[0].first, tiles[0].second);
    const uint64_t line8 = tile_line(src, tiles[kWays].first, tiles[kWays].second);
    const uint64_t fills0 = bench.fills_of(line0);

    // Two cold tiles of bank 1 (odd column, even row)
    const int px[3] = {tiles[0].first, 101 + 4 * r, 201 + 4 * r};
    const int py[3] = {tiles[0].second, 60 + 2 * (r % 4), 62 + 2 * (r % 4)};
    const uint64_t at = bench.cycle_ + 4;
    Pair p = at_line(tile_pair(bench, src, px, py, index++), 1 + 2 * r, 0, true);
    p.offer_cycle = at;
    const uint64_t id = bench.offer(p);
    const uint64_t probe_at = at + static_cast<uint64_t>(r % (max_delay + 1));
    while (bench.cycle_ < probe_at) bench.step();
    bench.probe(tile_probe(tiles[kWays].first, tiles[kWays].second, false, false));
    const uint64_t taken = drain_probes(bench, 20000);
    bench.run_until_idle();
    const uint64_t accepted = bench.accepted_at(id);
    const uint64_t left = bench.left_at(id);
    const uint64_t own = requests_between(bench, line0, accepted, left);

    // Tile 8 hits; tile 0 is fetched again only if the probe took its way
    offer_line(bench, {one_tile_pair(bench, src, tiles[kWays].first, tiles[kWays].second, index++)}, 2 + 2 * r);
    bench.run_until_idle();
    const uint64_t fills8 = bench.fills_of(line8);
    offer_line(bench, {one_tile_pair(bench, src, tiles[0].first, tiles[0].second, index++)}, 2 + 2 * r);
    bench.run_until_idle();
    const uint64_t again = bench.fills_of(line0) - fills0 - own;
    const char* outcome;
    if (own != 0) {
      before++;
      outcome = "probe looked up ahead of the pair";
    } else if (again == 0) {
      skipped++;
      outcome = "probe skipped the pair's way";
    } else {
      after++;
      outcome = "probe took the way after the pair left";
    }
    std::printf("%s: %spair taken at %llu and left at %llu, probe offered at %llu and taken at %llu: %s\n",
                name.c_str(), label.c_str(), static_cast<unsigned long long>(accepted),
                static_cast<unsigned long long>(left), static_cast<unsigned long long>(probe_at),
                static_cast<unsigned long long>(taken), outcome);
    v.expect(fills8 == 1, label + "tile 8 fetched " + std::to_string(fills8) + " times");
  }
  std::printf("%s: %d rounds with the probe ahead of the pair, %d with the pair's way skipped, %d after the pair\n",
              name.c_str(), before, skipped, after);
  v.expect(skipped >= static_cast<int>(cfg.num("min_skipped", 1)),
           "the case did not arise: no probe allocated in the set while the pair stayed");
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// DR-31: probe waiting for a read ID while a pair allocates in its set
// -----------------------------------------------------------------------------
// Slow demand fills in other sets hold every read ID. A probe of tile 8 of
// set S waits at the probe port, then pair P hits tile 0 in S (the pointer's
// way) with red and misses tile 9 of S with green and blue, and waits for a
// read ID too. Whichever allocates first, neither may write back an old row:
// tiles 0, 8 and 9 all stay resident, each fetched once, and P reads tiles 0
// and 9. The port takes a probe at once and holds it until it allocates, so
// the probe counts as waiting until its allocation pulse.
static int run_dr31_waiting_probe(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x7a00000ULL);
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int busy_pairs = static_cast<int>(cfg.num("busy_pairs", kSpecReadIds));
  const int hold = static_cast<int>(cfg.num("hold_latency", 600));
  const int gap = static_cast<int>(cfg.num("pair_gap", 20));
  Verdict v;
  bench.set_filter_mode(1);
  int index = 0;
  int arose = 0;
  for (int r = 0; r < rounds; r++) {
    const std::string label = "round " + std::to_string(r) + ": ";
    std::pair<int, int> tiles[kWays + 2];
    for (int k = 0; k <= kWays + 1; k++) tiles[k] = set_tile(2 + 2 * (r % 8), 4 + 2 * (r / 8), k);
    fill_set(bench, src, tiles, index);
    auto line = [&](int k) { return tile_line(src, tiles[k].first, tiles[k].second); };
    const uint64_t fills0 = bench.fills_of(line(0));

    // Read IDs held by slow fills of bank 3 tiles
    for (int i = 0; i < busy_pairs; i++) {
      const int cx = 300 + 2 * (i % 64) + 1;
      const int cy = 200 + 8 * r + 2 * (i / 64) + 1;
      bench.hold_fill(tile_line(src, cx, cy), hold + i);
      bench.offer(one_tile_pair(bench, src, cx, cy, index++));
    }
    drain_pairs(bench);
    for (int i = 0; i < gap; i++) bench.step();
    const uint32_t busy = bench.rid_busy();
    const uint64_t probe_fills0 = bench.probe_fills_;
    uint64_t taken = UINT64_MAX;
    uint64_t allocated = UINT64_MAX;
    uint64_t id = 0;
    uint32_t busy_at_accept = 0;
    auto watch = [&]() {
      const uint64_t cycle = bench.cycle_;
      if (step_probe(bench)) taken = cycle;
      if (allocated == UINT64_MAX && bench.probe_fills_ > probe_fills0) allocated = cycle;
      if (id != 0 && bench.accepted_at(id) == cycle) busy_at_accept = bench.rid_busy();
    };
    bench.probe(tile_probe(tiles[kWays].first, tiles[kWays].second, false, false));
    for (int i = 0; i < gap; i++) watch();
    const bool probe_waiting = allocated == UINT64_MAX;
    const int px[3] = {tiles[0].first, tiles[kWays + 1].first, tiles[kWays + 1].first};
    const int py[3] = {tiles[0].second, tiles[kWays + 1].second, tiles[kWays + 1].second};
    id = bench.offer(at_line(tile_pair(bench, src, px, py, index++), 1 + 2 * r, 0, true));
    const uint64_t limit = bench.cycle_ + 20000;
    while (allocated == UINT64_MAX) {
      if (bench.cycle_ >= limit) bench.fail("probe not allocated within 20000 cycles");
      watch();
    }
    bench.run_until_idle();
    const uint64_t accepted = bench.accepted_at(id);
    const bool waited_together = probe_waiting && taken != UINT64_MAX && accepted != UINT64_MAX &&
                                 allocated > accepted && busy_at_accept >= static_cast<uint32_t>(kSpecReadIds);
    if (waited_together) arose++;
    const uint64_t fills8 = bench.fills_of(line(kWays));
    const uint64_t fills9 = bench.fills_of(line(kWays + 1));
    const uint64_t fills_zero = bench.fills_of(line(0)) - fills0;

    const uint64_t before = bench.fills_requested_;
    offer_line(bench, {one_tile_pair(bench, src, tiles[0].first, tiles[0].second, index++),
                       one_tile_pair(bench, src, tiles[kWays].first, tiles[kWays].second, index++),
                       one_tile_pair(bench, src, tiles[kWays + 1].first, tiles[kWays + 1].second, index++)},
               2 + 2 * r);
    bench.run_until_idle();
    const uint64_t misses = bench.fills_requested_ - before;
    std::printf("%s: %s%u read IDs busy when the probe was offered, probe %s when the pair came, pair taken at %llu, "
                "%u read IDs busy then, probe taken at %llu and allocated at %llu; tile 0 fetched %llu more times, tile 8 %llu, tile 9 %llu, "
                "%llu misses reading them again\n",
                name.c_str(), label.c_str(), busy, probe_waiting ? "waiting" : "allocated",
                static_cast<unsigned long long>(accepted), busy_at_accept, static_cast<unsigned long long>(taken),
                static_cast<unsigned long long>(allocated),
                static_cast<unsigned long long>(fills_zero), static_cast<unsigned long long>(fills8),
                static_cast<unsigned long long>(fills9), static_cast<unsigned long long>(misses));
    v.expect(busy >= static_cast<uint32_t>(kSpecReadIds),
             label + "the case did not arise: " + std::to_string(busy) + " read IDs busy");
    v.expect(fills_zero == 0, label + "tile 0, hit by the pair, was fetched again");
    v.expect(fills8 == 1 && fills9 == 1, label + "tile 8 or 9 was not fetched exactly once");
    v.expect(misses == 0, label + "a tile of the set was lost");
  }
  v.expect(arose > 0, "the case did not arise: the probe never waited at the port while the pair was taken");
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// DR-34: fill slots beyond the read IDs
// -----------------------------------------------------------------------------
// The filter holds the output while one-tile misses fill the queue. Fills
// return quickly, so read IDs recycle while the slots stay held until the data
// stage writes their lines. Slots must reach 320 and allocation may wait for a
// slot only with all 320 held.
static int run_slot_hold(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x7c00000ULL);
  const std::vector<int> miss_counts = int_list(cfg, "misses", "250 300 420");
  const int hold_cycles = static_cast<int>(cfg.num("hold_cycles", 3000));
  const int margin = static_cast<int>(cfg.num("peak_margin", 8));
  Verdict v;
  int index = 0;
  bench.set_filter_mode(1);
  bench.offer(at_line(one_tile_pair(bench, src, 0, 0, index++), 0, 0, true));
  bench.run_until_idle();
  for (size_t r = 0; r < miss_counts.size(); r++) {
    const int misses = miss_counts[r];
    const std::string label = "round " + std::to_string(r) + " (" + std::to_string(misses) + " misses): ";
    std::vector<std::pair<int, int>> tiles;
    for (int i = 0; i < misses; i++) tiles.push_back({i % 240, 4 + 16 * static_cast<int>(r) + 2 * (i / 240)});
    bench.set_filter_mode(2);
    const uint64_t fills0 = bench.fills_requested_;
    bench.slot_wait_min_busy_ = UINT32_MAX;
    const uint64_t wait0 = bench.slot_wait_cycles_;
    uint32_t peak = 0;
    uint32_t peak_rid = 0;
    for (size_t i = 0; i < tiles.size(); i++) {
      bench.offer(at_line(one_tile_pair(bench, src, tiles[i].first, tiles[i].second, index++), 1 + 2 * static_cast<int>(r),
                          static_cast<int>(2 * i), false));
    }
    for (int i = 0; i < hold_cycles; i++) {
      bench.step();
      peak = std::max(peak, bench.slot_busy());
      peak_rid = std::max(peak_rid, bench.rid_busy());
    }
    const uint64_t hold_fills = bench.fills_requested_ - fills0;
    const uint64_t waits = bench.slot_wait_cycles_ - wait0;
    const uint32_t min_busy = bench.slot_wait_min_busy_;
    bench.set_filter_mode(1);
    bench.offer(at_line(one_tile_pair(bench, src, 0, 0, index++), 1 + 2 * static_cast<int>(r), 2000, true));
    bench.run_until_idle();
    const uint64_t fills1 = bench.fills_requested_;
    std::vector<Pair> again;
    for (const auto& t : tiles) again.push_back(one_tile_pair(bench, src, t.first, t.second, index++));
    for (size_t i = 0; i < again.size(); i++) {
      bench.offer(at_line(again[i], 2 + 2 * static_cast<int>(r), static_cast<int>(2 * i), i + 1 == again.size()));
    }
    bench.run_until_idle();
    const uint64_t refills = bench.fills_requested_ - fills1;
    std::printf("%s: %s%llu fills in the hold, peak slots %u, peak read IDs %u, %llu cycles of slot wait, fewest "
                "slots held in one %u, %llu fills when read again\n",
                name.c_str(), label.c_str(), static_cast<unsigned long long>(hold_fills), peak, peak_rid,
                static_cast<unsigned long long>(waits), min_busy == UINT32_MAX ? 0 : min_busy,
                static_cast<unsigned long long>(refills));
    const int want = std::min(misses, kSpecFillSlots);
    v.expect(static_cast<int>(peak) >= want - margin,
             label + "fill slots held peaked at " + std::to_string(peak) + ", below " + std::to_string(want - margin));
    if (misses > kSpecFillSlots) v.expect(waits > 0, label + "allocation never waited for a slot");
    v.expect(waits == 0 || min_busy >= static_cast<uint32_t>(kSpecFillSlots),
             label + "allocation waited for a slot with " + std::to_string(min_busy) + " of " +
                 std::to_string(kSpecFillSlots) + " held");
    v.expect(refills == 0, label + "a line allocated in the hold was lost");
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Hit stream with probes at the full rate
// -----------------------------------------------------------------------------
// A walk region is warmed, then streamed again at one pair per clock while a
// probe of four tiles, one per bank, is offered in every cycle. The probe port
// has its own tag copy, so the stream stays at one clock per pair. The first
// pass probes tiles of the region, which hit; the second probes cold tiles,
// which allocate.
static int run_probe_rate(const Config& cfg, Bench& bench, const std::string& name) {
  Source src = make_source(cfg, 0x8000000ULL);
  const int lines = static_cast<int>(cfg.num("lines", 6));
  const double tolerance = cfg.num("tolerance", 0.005);
  const int slack = static_cast<int>(cfg.num("probe_slack", 8));
  const int cold_probes = static_cast<int>(cfg.num("cold_probes", 96));
  Walk walk;
  walk.angle = cfg.num("angle", 0.0);
  walk.scale = cfg.num("scale", 1.25);
  walk.out_width = static_cast<int>(cfg.num("out_width", 512));
  walk.cx = cfg.num("cx", 500.0);
  walk.cy = cfg.num("cy", 300.0);
  walk.chroma = 0.0;
  walk.invalid_prob = 0.0;
  const int per_line = walk.out_width / 2;
  Verdict v;
  bench.set_filter_mode(1);
  std::vector<Pair> region;
  for (int i = 0; i < lines * per_line; i++) region.push_back(walk_pair(bench, walk, src, i / per_line, 2 * (i % per_line)));
  for (const Pair& p : region) bench.offer(p);
  bench.run_until_idle();

  // Region tiles by bank, packed four to a probe
  std::set<std::pair<int, int>> seen;
  std::vector<std::pair<int, int>> by_bank[4];
  for (const Pair& p : region) {
    for (int f = 0; f < 6; f++) {
      const Footprint fp = reference_footprint(p, f);
      for (int t = 0; t < 4; t++) {
        const std::pair<int, int> tile{fp.x[t & 1] >> 2, fp.y[t >> 1] >> 2};
        if (seen.insert(tile).second) by_bank[tile_bank(tile.first, tile.second)].push_back(tile);
      }
    }
  }
  auto hit_probe = [&](int k) {
    Probe probe;
    for (int b = 0; b < 4; b++) {
      if (!by_bank[b].empty()) probe.tiles.push_back(by_bank[b][static_cast<size_t>(k) % by_bank[b].size()]);
    }
    return probe;
  };

  for (int pass = 0; pass < 2; pass++) {
    const bool cold = pass == 1;
    const int count = cold ? cold_probes : static_cast<int>(region.size()) + 64;
    for (int k = 0; k < count; k++) {
      if (cold) {
        Probe probe;
        const int tx = 2 * (k % 64) + 300;
        const int ty = 2 * (k / 64) + 200;
        for (int b = 0; b < 4; b++) probe.tiles.push_back({tx + (b & 1), ty + (b >> 1)});
        bench.probe(probe);
      } else {
        bench.probe(hit_probe(k));
      }
    }
    const uint64_t offered0 = bench.offered_cycles_;
    const uint64_t accepted0 = bench.accepted_;
    const uint64_t windows0 = bench.expected_windows_;
    const uint64_t probes0 = bench.probes_accepted_;
    const uint64_t fills0 = bench.fills_requested_;
    std::set<uint64_t> region_lines;
    for (const auto& t : seen) region_lines.insert(tile_line(src, t.first, t.second));
    std::map<uint64_t, uint64_t> region_fills;
    for (uint64_t l : region_lines) region_fills[l] = bench.fills_of(l);
    for (Pair p : region) bench.offer(p);
    drain_pairs(bench);
    const uint64_t stream_cycles = bench.offered_cycles_ - offered0;
    const uint64_t probes_in_stream = bench.probes_accepted_ - probes0;
    bench.clear_probes();
    bench.run_until_idle();
    const double pairs = static_cast<double>(bench.accepted_ - accepted0);
    const double cpp = static_cast<double>(stream_cycles) / pairs;
    const double expect = static_cast<double>(bench.expected_windows_ - windows0) / pairs;
    uint64_t region_refills = 0;
    for (uint64_t l : region_lines) region_refills += bench.fills_of(l) - region_fills[l];
    std::printf("%s: %s probes, angle %.0f: %.0f pairs in %llu cycles, clocks per pair %.3f (one request per pair "
                "gives %.3f), %llu probes taken in the stream, %llu fills, %llu of them for the stream's tiles\n",
                name.c_str(), cold ? "cold" : "hitting", walk.angle, pairs, static_cast<unsigned long long>(stream_cycles),
                cpp, expect, static_cast<unsigned long long>(probes_in_stream),
                static_cast<unsigned long long>(bench.fills_requested_ - fills0),
                static_cast<unsigned long long>(region_refills));
    const std::string label = cold ? "cold probes: " : "hitting probes: ";
    v.expect(std::fabs(expect - 1.0) < 1e-9, label + "test error: the walk needs more than one request per pair");
    v.expect(region_refills == 0, label + "test error: probes evicted tiles of the stream");
    v.expect(cpp <= 1.0 + tolerance, label + "clocks per pair " + std::to_string(cpp) + " above " +
                                         std::to_string(1.0 + tolerance));
    if (!cold) {
      v.expect(probes_in_stream + static_cast<uint64_t>(slack) >= stream_cycles,
               label + "probes taken in " + std::to_string(probes_in_stream) + " of " + std::to_string(stream_cycles) +
                   " stream cycles");
    }
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
static bool run_dual_case(const std::string& test, const Config& cfg, Bench& bench, const std::string& name, int& rc) {
  static const std::map<std::string, int (*)(const Config&, Bench&, const std::string&)> routines = {
      {"pair_probe_set", run_pair_probe_set},
      {"probe_same_cycle_way", run_probe_same_cycle_way},
      {"probe_lines_one_way", run_probe_lines_one_way},
      {"due_lines_full", run_due_lines_full},
      {"probe_rid_wait", run_probe_rid_wait},
      {"probe_fill_error", run_probe_fill_error},
      {"reset_due_lines", run_reset_due_lines},
      {"scrub_probe_wait", run_scrub_probe_wait},
      {"dr31_staying_pair", run_dr31_staying_pair},
      {"dr31_waiting_probe", run_dr31_waiting_probe},
      {"slot_hold", run_slot_hold},
      {"probe_rate", run_probe_rate},
  };
  auto it = routines.find(test);
  if (it == routines.end()) return false;
  rc = it->second(cfg, bench, name);
  return true;
}
