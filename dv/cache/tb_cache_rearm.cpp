// =============================================================================
// tb_cache_rearm.cpp : buffers armed anew after replacements, starts and rollovers
// =============================================================================
// Included by tb_cache.cpp ahead of main, after tb_cache_withdraw.cpp, whose
// region layout and round buffers it shares.

// -----------------------------------------------------------------------------
// Band, flip and frame driver
// -----------------------------------------------------------------------------
class RearmDriver {
 public:
  RearmDriver(const Config& cfg, Bench& bench)
      : bench_(bench), region_x_(static_cast<int>(cfg.num("region_x", 16))) {}

  std::vector<std::pair<int, int>> tiles(const std::vector<TileRows>& rows) const {
    std::vector<std::pair<int, int>> list;
    for (const TileRows& r : rows) {
      for (int ty = r.first; ty < r.first + r.count; ty++) {
        for (int tx = kRegionX0; tx < kRegionX0 + region_x_; tx++) list.push_back({tx, ty});
      }
    }
    return list;
  }

  // Pairs of one band of a frame over the rows, repeated passes times, 32
  // pairs to a line. The first pair is offered from cycle start, and each
  // later one spacing cycles after it.
  BandIds offer_band(const Source& src, const std::vector<TileRows>& rows, int frame, int band, int passes = 1,
                     uint64_t start = 0, int spacing = 0) {
    std::vector<std::pair<int, int>> list;
    for (int k = 0; k < passes; k++) {
      for (const auto& t : tiles(rows)) list.push_back(t);
    }
    const int count = static_cast<int>(list.size());
    if (count > 16 * kPairsPerLine) bench_.fail("test error: band longer than 16 lines");
    BandIds ids;
    for (int i = 0; i < count; i++) {
      const bool last = i % kPairsPerLine == kPairsPerLine - 1 || i == count - 1;
      const int line = 16 * band + i / kPairsPerLine;
      const auto& t = list[static_cast<size_t>(i)];
      Pair p = one_tile_pair(bench_, src, t.first, t.second, index_++);
      p = at_line(p, line, 2 * (i % kPairsPerLine), last);
      p.frame_tag = static_cast<uint32_t>(frame & 3);
      p.offer_cycle = start + static_cast<uint64_t>(i) * static_cast<uint64_t>(spacing);
      const uint64_t id = bench_.offer(p);
      ids.ids.push_back(id);
      offered_.push_back(Offered{id, src.base, t.second});
      if (last) line_end_[{frame & 3, line}] = id;
    }
    return ids;
  }

  // Pairs of one band with an offer cycle of their own each
  BandIds offer_at(const Source& src, const std::vector<TileRows>& rows, int frame, int band,
                   const std::vector<uint64_t>& cycles) {
    const auto list = tiles(rows);
    if (cycles.size() != list.size()) bench_.fail("test error: offer cycles do not match the pairs");
    BandIds ids;
    const int count = static_cast<int>(list.size());
    for (int i = 0; i < count; i++) {
      const bool last = i % kPairsPerLine == kPairsPerLine - 1 || i == count - 1;
      const int line = 16 * band + i / kPairsPerLine;
      const auto& t = list[static_cast<size_t>(i)];
      Pair p = one_tile_pair(bench_, src, t.first, t.second, index_++);
      p = at_line(p, line, 2 * (i % kPairsPerLine), last);
      p.frame_tag = static_cast<uint32_t>(frame & 3);
      p.offer_cycle = cycles[static_cast<size_t>(i)];
      const uint64_t id = bench_.offer(p);
      ids.ids.push_back(id);
      offered_.push_back(Offered{id, src.base, t.second});
      if (last) line_end_[{frame & 3, line}] = id;
    }
    return ids;
  }

  void probe_tiles(const std::vector<TileRows>& rows, bool next_buffer, int frame) {
    for (const auto& t : tiles(rows)) {
      Probe p = tile_probe(t.first, t.second, next_buffer, next_buffer);
      p.frame = frame;
      bench_.probe(p);
    }
  }

  void wait_probes(int limit) {
    for (int i = 0; i < limit && bench_.probes_pending() != 0; i++) bench_.step();
    if (bench_.probes_pending() != 0) bench_.fail("test error: a probe was never taken");
  }

  void arm(const Source& src, int band) { bench_.arm_flip(src, band); }

  // Job issue of a flip band in the next cycle. The flip trace stops, a first
  // line still watched loses its pins, and the new band's first line is
  // watched from here on.
  void issue(int frame, int band) {
    bench_.disarm_flip();
    bench_.clear_probes();
    if (watching_ && !line_passed(watched_)) bench_.unpin();
    bench_.unpin_after_line(16 * band);
    watched_ = {frame & 3, 16 * band};
    watching_ = true;
  }

  void steps(int count) {
    for (int i = 0; i < count; i++) bench_.step();
  }

  void step_to(uint64_t cycle) {
    if (bench_.cycle_ > cycle) bench_.fail("test error: cycle " + std::to_string(cycle) + " already passed");
    while (bench_.cycle_ < cycle) bench_.step();
  }

  template <typename Done>
  void wait_until(Done done, int limit, const std::string& what) {
    for (int i = 0; i < limit && !done(); i++) bench_.step();
    if (!done()) bench_.fail("test error: " + what);
  }

  // The renderer writes new texels into whole tile rows. No pair of the
  // buffer that reads them may be in flight and no fill of them outstanding.
  void write_rows(const Source& src, TileRows rows) {
    const uint64_t first = src.base + static_cast<uint64_t>(rows.first) * src.pitch;
    const uint64_t end = first + static_cast<uint64_t>(rows.count) * src.pitch;
    for (const Offered& o : offered_) {
      if (o.base != src.base || o.row < rows.first || o.row >= rows.first + rows.count) continue;
      if (bench_.left_at(o.id) == UINT64_MAX) bench_.fail("test error: rows written with a pair of them in flight");
    }
    for (uint64_t line = first; line < end; line++) {
      if (bench_.fill_outstanding(line)) bench_.fail("test error: rows written with a fill of them outstanding");
    }
    g_rewrites.push_back(Rewrite{first, end, g_rewrites.size() + 1});
  }

  int fetched_since(const Source& src, const std::vector<TileRows>& rows, uint64_t cycle) const {
    int count = 0;
    for (const auto& t : tiles(rows)) {
      if (first_request_after(bench_, tile_line(src, t.first, t.second), cycle) != UINT64_MAX) count++;
    }
    return count;
  }

  int outstanding(const Source& src, const std::vector<TileRows>& rows) const {
    int count = 0;
    for (const auto& t : tiles(rows)) {
      if (bench_.fill_outstanding(tile_line(src, t.first, t.second))) count++;
    }
    return count;
  }

  bool band_left(const BandIds& band) const { return bench_.left_at(band.last()) != UINT64_MAX; }
  bool band_in(const BandIds& band) const { return bench_.accepted_at(band.last()) != UINT64_MAX; }

 private:
  struct Offered {
    uint64_t id;
    uint64_t base;
    int row;
  };

  bool line_passed(std::pair<int, int> key) const {
    auto it = line_end_.find(key);
    return it != line_end_.end() && bench_.left_at(it->second) != UINT64_MAX;
  }

  Bench& bench_;
  int region_x_;
  int index_ = 0;
  bool watching_ = false;
  std::pair<int, int> watched_;
  std::vector<Offered> offered_;
  std::map<std::pair<int, int>, uint64_t> line_end_;
};

// -----------------------------------------------------------------------------
// Round result
// -----------------------------------------------------------------------------
// Every tile that the band of the buffer armed anew reads must be fetched
// after the arming, and every texel of the round must be the model's
static void check_rearm_round(Bench& bench, RearmDriver& driver, Verdict& v, const std::string& name,
                              const std::string& label, const Source& src, const std::vector<TileRows>& read,
                              uint64_t armed, uint64_t mismatches0, uint64_t texels0) {
  const int tiles = static_cast<int>(driver.tiles(read).size());
  const int fetched = driver.fetched_since(src, read, armed);
  const int written = static_cast<int>(driver.tiles({kWrittenRows}).size());
  const int written_fetched = driver.fetched_since(src, {kWrittenRows}, armed);
  const uint64_t wrong = bench.mismatches_ - mismatches0;
  std::printf("%s: %s: %d of %d tiles read (%d of %d written) fetched after the arming, %llu texels, %llu mismatches\n",
              name.c_str(), label.c_str(), fetched, tiles, written_fetched, written,
              static_cast<unsigned long long>(bench.texels_checked_ - texels0),
              static_cast<unsigned long long>(wrong));
  v.expect(fetched == tiles, label + ": a tile of the buffer armed anew was read from a line filled before the arming");
  v.expect(wrong == 0, label + ": a texel was not that of the buffer's current image");
}

static std::vector<int> config_list(const Config& cfg, const std::string& key, const std::string& dflt) {
  std::istringstream in(cfg.str(key, dflt));
  std::vector<int> values;
  int value;
  while (in >> value) values.push_back(value);
  if (!in.eof()) {
    std::printf("FAIL: key '%s' is not a list of numbers\n", key.c_str());
    std::exit(1);
  }
  return values;
}

// =============================================================================
// Replaced flip armed again
// =============================================================================
// The eye reads C. A is armed and its flip probes warm the written rows. The
// flip is replaced by B before A's band issues, the renderer writes A, and A
// is armed again the given number of cycles after the replacement. A's band
// then issues and reads the kept and written rows.
static int run_rearm_replaced(const Config& cfg, Bench& bench, const std::string& name) {
  const std::vector<int> delays = config_list(cfg, "delays", "1 2 3 4 8");
  RearmDriver driver(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  const int frame = 0;
  int band = 0;
  const std::vector<TileRows> read = {kKeptRows, kWrittenRows};

  for (size_t r = 0; r < delays.size(); r++) {
    const int delay = delays[r];
    const int round = static_cast<int>(r);
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x20000000ULL, round);
    const Source b = round_source(cfg, 0x21000000ULL, round);
    const Source c = round_source(cfg, 0x22000000ULL, round);

    // C is the current buffer
    if (r == 0) {
      bench.raster_start(c, frame);
      driver.steps(4);
    } else {
      driver.arm(c, band);
      driver.steps(4);
      driver.issue(frame, band);
    }
    driver.offer_band(c, read, frame, band++);
    bench.run_until_idle();

    // A armed and warmed
    const int a_band = band;
    const uint64_t warm0 = bench.cycle_;
    driver.arm(a, a_band);
    driver.steps(4);
    driver.probe_tiles({kWrittenRows}, true, -1);
    driver.wait_probes(3000);
    const int written = static_cast<int>(driver.tiles({kWrittenRows}).size());
    driver.wait_until([&] { return driver.fetched_since(a, {kWrittenRows}, warm0) == written; }, 3000,
                      "the flip probes did not fetch A's written rows");
    driver.wait_until([&] { return driver.outstanding(a, read) == 0; }, 3000, "fills of A not returned");

    // Replaced by B, A written and armed again
    driver.arm(b, a_band);
    driver.write_rows(a, kWrittenRows);
    driver.steps(delay);
    const uint64_t armed = bench.cycle_;
    driver.arm(a, a_band);
    driver.steps(4);
    driver.probe_tiles(read, true, -1);
    driver.wait_probes(3000);

    // A's band
    driver.issue(frame, a_band);
    driver.offer_band(a, read, frame, band++);
    bench.run_until_idle();
    check_rearm_round(bench, driver, v, name,
                      "round " + std::to_string(round) + " (armed again " + std::to_string(delay) +
                          " cycles after the replacement)",
                      a, read, armed, mismatches0, texels0);
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// Pairs from before a raster start
// =============================================================================
// A frame on A ends with a last band whose pairs come late. Its issue is the
// rollover, and the eye stops and starts again on S while those pairs are
// still offered, so the start's tag is two ahead of theirs. One late pair is
// taken in the start cycle. Once every late pair has left, the renderer
// writes A, and A is armed before the first pair of the new run, for the
// run's band 1 after S's band 0.
static int run_rearm_raster_start(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int spacing = static_cast<int>(cfg.num("pair_spacing", 12));
  const int early = static_cast<int>(cfg.num("early_pairs", 6));
  const int start_lead = static_cast<int>(cfg.num("start_lead", 120));
  const int stop_cycles = static_cast<int>(cfg.num("stop_cycles", 100));
  const char* const ways[] = {"first late pair in the start cycle, the rest back to back",
                              "first late pair in the start cycle, the rest spaced",
                              "late pairs before, in and after the start cycle"};
  RearmDriver driver(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  int frame = 0;
  const std::vector<TileRows> read = {kKeptRows, kWrittenRows};

  for (int r = 0; r < rounds; r++) {
    const int way = r % 3;
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x23000000ULL, r);
    const Source s = round_source(cfg, 0x24000000ULL, r);
    const std::string label = "round " + std::to_string(r) + " (" + ways[way] + ")";

    // Raster start on A and band 0
    bench.raster_start(a, frame);
    driver.steps(4);
    driver.probe_tiles(read, false, frame);
    driver.wait_probes(3000);
    driver.offer_band(a, read, frame, 0);
    bench.run_until_idle();

    // The last band issues with the rollover, and its pairs come late
    bench.rollover(a, frame + 1);
    const uint64_t issued = bench.cycle_;
    const int late_count = static_cast<int>(driver.tiles(read).size());
    const int before = way == 2 ? early : 0;
    const uint64_t start = issued + static_cast<uint64_t>(start_lead);
    std::vector<uint64_t> cycles;
    for (int i = 0; i < late_count; i++) {
      if (i < before) {
        cycles.push_back(start - static_cast<uint64_t>((before - i) * spacing));
      } else if (way == 0) {
        cycles.push_back(start);
      } else {
        cycles.push_back(start + static_cast<uint64_t>((i - before) * spacing));
      }
    }
    if (cycles.front() < issued + 2) bench.fail("test error: a late pair offered before its band's issue");
    const BandIds late = driver.offer_at(a, read, frame, 1, cycles);

    // The eye stops and starts again on S
    driver.step_to(start);
    bench.raster_start(s, frame + 2);
    driver.steps(1);
    const uint64_t in_start = late.ids[static_cast<size_t>(before)];
    if (bench.accepted_at(in_start) != start) {
      bench.fail("test error: the late pair was not taken in the start cycle");
    }
    if (before > 0 && bench.accepted_at(late.ids[static_cast<size_t>(before - 1)]) >= start) {
      bench.fail("test error: a late pair meant for before the start was taken after it");
    }

    // Every late pair leaves, and the renderer writes A
    driver.wait_until([&] { return driver.band_left(late); }, 5000, "A's late pairs did not leave");
    driver.wait_until([&] { return driver.outstanding(a, read) == 0; }, 3000, "fills of A not returned");
    driver.write_rows(a, kWrittenRows);

    // A armed for band 1, then S's band 0 and A's band 1
    const uint64_t armed = bench.cycle_;
    driver.arm(a, 1);
    driver.steps(4);
    driver.probe_tiles(read, true, -1);
    driver.wait_probes(3000);
    const BandIds s_band = driver.offer_band(s, {kKeptRows}, frame + 2, 0);
    driver.wait_until([&] { return driver.band_in(s_band); }, 3000, "S's pairs not taken");
    driver.issue(frame + 2, 1);
    driver.offer_band(a, read, frame + 2, 1);
    bench.run_until_idle();
    check_rearm_round(bench, driver, v, name, label, a, read, armed, mismatches0, texels0);

    // The run's last band issues, and the eye stops
    bench.rollover(a, frame + 3);
    driver.steps(stop_cycles);
    frame += 4;
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// Rollover take delayed past a flip band
// =============================================================================
// A stream of hits on A loads a pair in every cycle. The frame's last band
// issues in it with the rollover, which names A, so the next frame's buffer
// is not taken while the stream lasts. A flip to B is armed after the
// rollover, and the next frame's band 0 issues as B's flip band while the
// stream goes on. Lookahead probes of the next frame name A's written rows
// during the stream and after it. Once every pair of A has left, the
// renderer writes A and A is armed again for band 1, whose pairs read the
// kept and written rows.
static int run_rearm_rollover_take(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const int lead_pairs = static_cast<int>(cfg.num("lead_pairs", 64));
  const int stop_cycles = static_cast<int>(cfg.num("stop_cycles", 100));
  const char* const ways[] = {"B's pairs before A's band issues", "A's band issued before B's pairs"};
  RearmDriver driver(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  int frame = 0;
  const std::vector<TileRows> read = {kKeptRows, kWrittenRows};

  for (int r = 0; r < rounds; r++) {
    const int way = r % 2;
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x25000000ULL, r);
    const Source b = round_source(cfg, 0x26000000ULL, r);
    const std::string label = "round " + std::to_string(r) + " (" + ways[way] + ")";

    // Raster start on A, and band 0 warms A's rows
    bench.raster_start(a, frame);
    driver.steps(4);
    driver.offer_band(a, read, frame, 0);
    bench.run_until_idle();

    // Band 1 streams hits on the kept rows
    bench.set_filter_mode(1);
    const BandIds stream = driver.offer_band(a, {kKeptRows}, frame, 1, 16);
    const uint64_t lead_id = stream.ids[static_cast<size_t>(lead_pairs)];
    driver.wait_until([&] { return bench.accepted_at(lead_id) != UINT64_MAX; }, 3000, "A's stream not taken");

    // The last band issues with the rollover, then B's flip band
    const uint64_t rollover = bench.cycle_;
    bench.rollover(a, frame + 1);
    const BandIds tail = driver.offer_band(a, {kKeptRows}, frame, 2, 8);
    driver.steps(3);
    driver.arm(b, 0);
    driver.steps(4);
    const uint64_t issued = bench.cycle_;
    driver.issue(frame + 1, 0);
    driver.steps(2);
    driver.probe_tiles({kWrittenRows}, false, frame + 1);

    // A pair must be taken in every cycle up to the flip band's issue
    std::set<uint64_t> taken;
    for (uint64_t id : stream.ids) taken.insert(bench.accepted_at(id));
    for (uint64_t id : tail.ids) taken.insert(bench.accepted_at(id));
    for (uint64_t cycle = rollover; cycle <= issued; cycle++) {
      if (taken.count(cycle) == 0) {
        bench.fail("test error: no pair taken in cycle " + std::to_string(cycle) + " before the flip band's issue");
      }
    }

    // The stream ends, and more lookahead probes follow
    driver.wait_until([&] { return driver.band_left(tail); }, 5000, "A's stream did not leave");
    driver.wait_probes(3000);
    bench.set_filter_mode(0);
    driver.probe_tiles({kWrittenRows}, false, frame + 1);
    driver.wait_probes(3000);
    driver.wait_until([&] { return driver.outstanding(a, read) == 0; }, 3000, "fills of A not returned");

    // A written and armed again for band 1
    driver.write_rows(a, kWrittenRows);
    const uint64_t armed = bench.cycle_;
    driver.arm(a, 1);
    driver.steps(4);
    driver.probe_tiles(read, true, -1);
    driver.wait_probes(3000);
    if (way == 0) {
      const BandIds b_band = driver.offer_band(b, {kKeptRows}, frame + 1, 0);
      driver.wait_until([&] { return driver.band_in(b_band); }, 3000, "B's pairs not taken");
      driver.issue(frame + 1, 1);
    } else {
      driver.issue(frame + 1, 1);
      driver.offer_band(b, {kKeptRows}, frame + 1, 0);
    }
    driver.offer_band(a, read, frame + 1, 1);
    bench.run_until_idle();
    check_rearm_round(bench, driver, v, name, label, a, read, armed, mismatches0, texels0);

    // The frame's last band issues, and the eye stops
    bench.rollover(a, frame + 2);
    driver.steps(stop_cycles);
    frame += 3;
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
static bool run_rearm_case(const std::string& test, const Config& cfg, Bench& bench, const std::string& name,
                           int& rc) {
  static const std::map<std::string, int (*)(const Config&, Bench&, const std::string&)> routines = {
      {"rearm_replaced", run_rearm_replaced},
      {"rearm_raster_start", run_rearm_raster_start},
      {"rearm_rollover_take", run_rearm_rollover_take},
  };
  auto it = routines.find(test);
  if (it == routines.end()) return false;
  rc = it->second(cfg, bench, name);
  return true;
}
