// =============================================================================
// tb_cache_withdraw.cpp : withdrawn buffers armed again
// =============================================================================
// Included by tb_cache.cpp ahead of main, after tb_cache_ce.cpp.

// -----------------------------------------------------------------------------
// Region layout
// -----------------------------------------------------------------------------
// Every pair reads one tile, and a band covers whole tile rows of the region,
// so the renderer can write rows that no pair in flight reads. The kept rows
// are read by the pairs of the withdrawn buffer that are still in flight, the
// fresh row by those pairs alone (so their fills can be held in memory), and
// the written rows by the band before and the band armed anew.
struct TileRows {
  int first;
  int count;
};

constexpr int kRegionX0 = 8;
constexpr TileRows kKeptRows = {6, 2};
constexpr TileRows kFreshRows = {8, 1};
constexpr TileRows kWrittenRows = {9, 2};
constexpr int kPairsPerLine = 32;

// Each round uses buffers of its own, so that a number wrongly kept in one
// round cannot decide the outcome of the next
static Source round_source(const Config& cfg, uint64_t family, int round) {
  return make_source(cfg, family + 0x100000ULL * static_cast<uint64_t>(round));
}

struct BandIds {
  std::vector<uint64_t> ids;
  uint64_t first() const { return ids.front(); }
  uint64_t last() const { return ids.back(); }
};

// -----------------------------------------------------------------------------
// Flip and band driver
// -----------------------------------------------------------------------------
class Rearm {
 public:
  Rearm(const Config& cfg, Bench& bench)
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

  // Pairs of one band over the rows, from line first_line on. The first pair
  // is offered from cycle start, and each later one spacing cycles after it.
  BandIds offer_band(const Source& src, const std::vector<TileRows>& rows, int first_line, int frame_tag,
                     uint64_t start = 0, int spacing = 0) {
    const auto list = tiles(rows);
    const int count = static_cast<int>(list.size());
    BandIds band;
    for (int i = 0; i < count; i++) {
      const bool last = i % kPairsPerLine == kPairsPerLine - 1 || i == count - 1;
      Pair p = one_tile_pair(bench_, src, list[static_cast<size_t>(i)].first, list[static_cast<size_t>(i)].second,
                             index_++);
      p = at_line(p, first_line + i / kPairsPerLine, 2 * (i % kPairsPerLine), last);
      p.frame_tag = static_cast<uint32_t>(frame_tag & 3);
      p.offer_cycle = start + static_cast<uint64_t>(i) * static_cast<uint64_t>(spacing);
      const uint64_t id = bench_.offer(p);
      band.ids.push_back(id);
      offered_.push_back(Offered{id, src.base, list[static_cast<size_t>(i)].second});
      if (last) line_end_[first_line + i / kPairsPerLine] = id;
    }
    return band;
  }

  void probe_tiles(const std::vector<TileRows>& rows, bool next_buffer, int frame) {
    for (const auto& t : tiles(rows)) {
      Probe p = tile_probe(t.first, t.second, next_buffer, next_buffer);
      p.frame = frame;
      bench_.probe(p);
    }
  }

  // Probes still waiting after the limit are withdrawn, as when the trace
  // moves on, and the one presented is awaited
  void wait_probes(int limit) {
    for (int i = 0; i < limit && bench_.probes_pending() != 0; i++) bench_.step();
    bench_.clear_probes();
    for (int i = 0; i < 3000 && bench_.probes_pending() != 0; i++) bench_.step();
    if (bench_.probes_pending() != 0) bench_.fail("test error: a probe was never taken");
  }

  void arm(const Source& src, int band) { bench_.arm_flip(src, band); }

  // The flip band's job issues. The flip signals fall and the flip trace
  // stops. A flip band whose first line is still watched loses its pins,
  // and the new band's first line is watched from here on.
  void issue(int band) {
    bench_.disarm_flip();
    bench_.clear_probes();
    if (watched_ >= 0 && !line_passed(16 * watched_)) bench_.unpin();
    bench_.unpin_after_line(16 * band);
    watched_ = band;
  }

  void steps(int count) {
    for (int i = 0; i < count; i++) bench_.step();
  }

  template <typename Done>
  void wait_until(Done done, int limit, const std::string& what) {
    for (int i = 0; i < limit && !done(); i++) bench_.step();
    if (!done()) bench_.fail("test error: " + what);
  }

  // The renderer writes new texels into whole tile rows of a buffer. No pair
  // in flight may read them and no fill of them may be outstanding, so every
  // pair's expected texels are those of the image current at its band.
  uint64_t write_rows(const Source& src, TileRows rows) {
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
    return bench_.cycle_;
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

  void hold_fills(const Source& src, const std::vector<TileRows>& rows, int latency) {
    for (const auto& t : tiles(rows)) bench_.hold_fill(tile_line(src, t.first, t.second), latency);
  }

  bool band_left(const BandIds& band) const { return bench_.left_at(band.last()) != UINT64_MAX; }
  bool band_in(const BandIds& band) const { return bench_.accepted_at(band.last()) != UINT64_MAX; }

 private:
  struct Offered {
    uint64_t id;
    uint64_t base;
    int row;
  };

  bool line_passed(int line) const {
    auto it = line_end_.find(line);
    return it != line_end_.end() && bench_.left_at(it->second) != UINT64_MAX;
  }

  Bench& bench_;
  int region_x_;
  int index_ = 0;
  int watched_ = -1;
  std::vector<Offered> offered_;
  std::map<int, uint64_t> line_end_;
};

// -----------------------------------------------------------------------------
// Round result
// -----------------------------------------------------------------------------
// Every written tile that the band armed anew reads must be fetched after the
// arming, and every texel of the round must be that of the current image
static void check_round(Bench& bench, Rearm& rearm, Verdict& v, const std::string& name, int round,
                        const char* way, const Source& src, uint64_t armed, uint64_t mismatches0,
                        uint64_t texels0) {
  const int written = static_cast<int>(rearm.tiles({kWrittenRows}).size());
  const int fetched = rearm.fetched_since(src, {kWrittenRows}, armed);
  const uint64_t wrong = bench.mismatches_ - mismatches0;
  std::printf("%s: round %d (%s): %d of %d written tiles fetched again, %llu texels, %llu mismatches\n",
              name.c_str(), round, way, fetched, written,
              static_cast<unsigned long long>(bench.texels_checked_ - texels0),
              static_cast<unsigned long long>(wrong));
  const std::string label = "round " + std::to_string(round) + " (" + way + "): ";
  v.expect(fetched == written, label + "a written tile was read from a line filled before the write");
  v.expect(wrong == 0, label + "a texel was not that of the buffer's current image");
}

// =============================================================================
// Armed again with pairs of the old band still in the cache
// =============================================================================
// Buffer A's last band is kept in the request queue by a held filter, with
// the fills of its fresh row held in memory. A flip to B issues and B's first
// pair is loaded behind A's pairs. The renderer writes rows of A that the
// held pairs do not read, and A is armed again. A's flip band issues before
// or after the filter is released. In the third way no pair of A is left,
// only probe fills of its fresh row, and B's first pair has left the cache.
static int run_withdraw_held(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int hold = static_cast<int>(cfg.num("hold_latency", 1500));
  const int hold_cycles = static_cast<int>(cfg.num("hold_cycles", 400));
  const char* const ways[] = {"band issued with A held", "band issued after the release", "fills of A only"};
  Rearm rearm(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  int band = 0;

  for (int r = 0; r < rounds; r++) {
    const int way = r % 3;
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x10000000ULL, r);
    const Source b = round_source(cfg, 0x11000000ULL, r);

    // A's band over the rows to be written
    rearm.offer_band(a, {kKeptRows, kWrittenRows}, 16 * band++, 0);
    bench.run_until_idle();

    // Pairs or probe fills of A left in the cache
    const uint64_t fresh0 = bench.cycle_;
    rearm.hold_fills(a, {kFreshRows}, hold);
    BandIds held;
    if (way < 2) {
      bench.set_filter_mode(2);
      held = rearm.offer_band(a, {kKeptRows, kFreshRows}, 16 * band++, 0);
      rearm.wait_until([&] { return rearm.band_in(held); }, 3000, "A's pairs not taken");
    } else {
      rearm.probe_tiles({kFreshRows}, false, -1);
      rearm.wait_probes(3000);
    }
    const int fresh = static_cast<int>(rearm.tiles({kFreshRows}).size());
    rearm.wait_until([&] { return rearm.fetched_since(a, {kFreshRows}, fresh0) == fresh; }, 3000,
                     "fills of A's fresh row not requested");

    // Flip to B, whose band's first pair is loaded
    rearm.arm(b, band);
    rearm.steps(4);
    rearm.issue(band);
    const BandIds b_band = rearm.offer_band(b, {kKeptRows, kWrittenRows}, 16 * band++, 0);
    // B's first pair is loaded once it has passed the window stage, where it
    // can wait for the scrub of B's number. Behind the held filter that shows
    // as the queue growing past A's pairs.
    if (way < 2) {
      const int queued = static_cast<int>(held.ids.size());
      rearm.wait_until([&] { return bench.queue_occupancy() > queued; }, 3000, "B's pair not queued");
    } else {
      rearm.wait_until([&] { return bench.left_at(b_band.first()) != UINT64_MAX; }, 3000, "B's pair did not leave");
    }
    if (way < 2 && rearm.band_left(held)) bench.fail("test error: A's held pairs left before the arming");
    if (rearm.outstanding(a, {kFreshRows}) == 0) bench.fail("test error: no fill of A outstanding at the arming");

    // The renderer writes A, and A is armed again
    rearm.write_rows(a, kWrittenRows);
    const uint64_t armed = bench.cycle_;
    rearm.arm(a, band);
    rearm.steps(4);
    rearm.probe_tiles({kKeptRows, kFreshRows, kWrittenRows}, true, -1);
    if (way < 2) rearm.steps(hold_cycles);
    if (way == 0) {
      rearm.issue(band);
      rearm.offer_band(a, {kKeptRows, kFreshRows, kWrittenRows}, 16 * band++, 0);
      bench.set_filter_mode(0);
    } else {
      bench.set_filter_mode(0);
      rearm.wait_probes(3000);
      rearm.issue(band);
      rearm.offer_band(a, {kKeptRows, kFreshRows, kWrittenRows}, 16 * band++, 0);
    }
    bench.run_until_idle();
    check_round(bench, rearm, v, name, r, ways[way], a, armed, mismatches0, texels0);
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// Raster start with pairs from before the stop
// =============================================================================
// A frame on buffer A ends with its last band kept in the cache by a held
// filter, its fresh row's fills held in memory. The eye stops, the renderer
// writes rows of A that those pairs do not read, and the eye starts again on
// A. The new frame's pairs come after the release, queue behind the held
// pairs, or in the third way only probe fills of A are left at the start.
static int run_withdraw_raster(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int hold = static_cast<int>(cfg.num("hold_latency", 1500));
  const int hold_cycles = static_cast<int>(cfg.num("hold_cycles", 400));
  const int stop_cycles = static_cast<int>(cfg.num("stop_cycles", 100));
  const char* const ways[] = {"new frame after the release", "new frame behind the held pairs", "fills of A only"};
  Rearm rearm(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  int frame = 0;

  for (int r = 0; r < rounds; r++) {
    const int way = r % 3;
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x12000000ULL, r);

    // Raster start on A and the frame's first band
    bench.raster_start(a, frame);
    rearm.steps(4);
    rearm.probe_tiles({kKeptRows, kWrittenRows}, false, frame);
    rearm.wait_probes(3000);
    rearm.offer_band(a, {kKeptRows, kWrittenRows}, 0, frame);
    bench.run_until_idle();

    // The frame's last band, left in the cache
    const uint64_t fresh0 = bench.cycle_;
    rearm.hold_fills(a, {kFreshRows}, hold);
    BandIds held;
    if (way < 2) {
      bench.set_filter_mode(2);
      held = rearm.offer_band(a, {kKeptRows, kFreshRows}, 16, frame);
      rearm.wait_until([&] { return rearm.band_in(held); }, 3000, "A's pairs not taken");
    } else {
      rearm.probe_tiles({kFreshRows}, false, frame);
      rearm.wait_probes(3000);
    }
    const int fresh = static_cast<int>(rearm.tiles({kFreshRows}).size());
    rearm.wait_until([&] { return rearm.fetched_since(a, {kFreshRows}, fresh0) == fresh; }, 3000,
                     "fills of A's fresh row not requested");

    // The eye stops and the renderer writes A
    rearm.steps(stop_cycles);
    rearm.write_rows(a, kWrittenRows);

    // The eye starts again on A
    frame++;
    const uint64_t armed = bench.cycle_;
    bench.raster_start(a, frame);
    rearm.steps(4);
    if (way < 2 && rearm.band_left(held)) bench.fail("test error: A's held pairs left before the start");
    if (rearm.outstanding(a, {kFreshRows}) == 0) bench.fail("test error: no fill of A outstanding at the start");
    if (way == 0) {
      rearm.probe_tiles({kKeptRows, kFreshRows, kWrittenRows}, false, frame);
      rearm.steps(hold_cycles);
      bench.set_filter_mode(0);
      rearm.wait_probes(3000);
      rearm.offer_band(a, {kKeptRows, kFreshRows, kWrittenRows}, 0, frame);
    } else if (way == 1) {
      rearm.offer_band(a, {kKeptRows, kFreshRows, kWrittenRows}, 0, frame);
      rearm.probe_tiles({kKeptRows, kFreshRows, kWrittenRows}, false, frame);
      rearm.steps(hold_cycles);
      bench.set_filter_mode(0);
    } else {
      rearm.probe_tiles({kKeptRows, kFreshRows, kWrittenRows}, false, frame);
      rearm.wait_probes(3000);
      rearm.offer_band(a, {kKeptRows, kFreshRows, kWrittenRows}, 0, frame);
    }
    bench.run_until_idle();
    check_round(bench, rearm, v, name, r, ways[way], a, armed, mismatches0, texels0);

    // The eye stops
    rearm.steps(stop_cycles);
    frame++;
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// Replaced flip armed again
// =============================================================================
// A flip to C warms C's fresh and written rows, with the fresh row's fills
// held in memory, and is replaced by a flip to B before C's band issues. The
// renderer writes C's written rows, and C is armed again while its old fills
// are outstanding: in place of B, after B's band has issued and its first
// pair has left the cache, or after B's band has issued and before its first
// pair. C's band then reads both rows. With old_fills cleared, every fill of
// C has returned before the arming.
static int run_withdraw_replaced(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const bool old_fills = cfg.num("old_fills", 1) != 0;
  const int hold = old_fills ? static_cast<int>(cfg.num("hold_latency", 2000)) : 0;
  const int b_delay = static_cast<int>(cfg.num("b_delay", 400));
  const int replace_gap = static_cast<int>(cfg.num("replace_gap", 200));
  const char* const ways[] = {"C in place of B", "C after B's first pair", "C before B's first pair"};
  Rearm rearm(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  int band = 0;

  for (int r = 0; r < rounds; r++) {
    const int way = r % 3;
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x13000000ULL, r);
    const Source b = round_source(cfg, 0x14000000ULL, r);
    const Source c = round_source(cfg, 0x15000000ULL, r);

    // A is the current buffer
    rearm.arm(a, band);
    rearm.steps(4);
    rearm.issue(band);
    rearm.offer_band(a, {kKeptRows, kFreshRows, kWrittenRows}, 16 * band++, 0);
    bench.run_until_idle();

    // Flip to C warms its rows, the fresh row's fills held in memory
    const uint64_t warm0 = bench.cycle_;
    if (old_fills) rearm.hold_fills(c, {kFreshRows}, hold);
    rearm.arm(c, band);
    rearm.steps(4);
    const int written = static_cast<int>(rearm.tiles({kWrittenRows}).size());
    const int fresh = static_cast<int>(rearm.tiles({kFreshRows}).size());
    for (int attempt = 0; attempt < 4; attempt++) {
      rearm.probe_tiles({kFreshRows, kWrittenRows}, true, -1);
      rearm.wait_probes(3000);
      rearm.steps(40);
      if (rearm.fetched_since(c, {kFreshRows}, warm0) == fresh &&
          rearm.fetched_since(c, {kWrittenRows}, warm0) == written) {
        break;
      }
    }
    if (rearm.fetched_since(c, {kFreshRows}, warm0) != fresh ||
        rearm.fetched_since(c, {kWrittenRows}, warm0) != written) {
      bench.fail("test error: the flip probes did not fetch C's rows");
    }
    rearm.wait_until([&] { return rearm.outstanding(c, {kWrittenRows}) == 0; }, 3000,
                     "fills of C's written rows not returned");
    if (!old_fills) {
      rearm.wait_until([&] { return rearm.outstanding(c, {kFreshRows}) == 0; }, 3000,
                       "fills of C's fresh row not returned");
    }

    // Replaced by B, and C written
    rearm.arm(b, band);
    rearm.steps(replace_gap);
    rearm.write_rows(c, kWrittenRows);

    // C armed again
    if (way == 0) {
      rearm.arm(c, band);
    } else {
      rearm.issue(band);
      const uint64_t start = way == 2 ? bench.cycle_ + static_cast<uint64_t>(b_delay) : 0;
      const BandIds b_band = rearm.offer_band(b, {kKeptRows, kFreshRows, kWrittenRows}, 16 * band++, 0, start);
      if (way == 1) {
        rearm.wait_until([&] { return bench.left_at(b_band.first()) != UINT64_MAX; }, 3000,
                         "B's pair did not leave");
      }
      rearm.arm(c, band);
      if (way == 2 && bench.accepted_at(b_band.first()) != UINT64_MAX) {
        bench.fail("test error: B's first pair taken before C was armed again");
      }
    }
    const uint64_t armed = bench.cycle_;
    if (old_fills && rearm.outstanding(c, {kFreshRows}) == 0) {
      bench.fail("test error: no fill of C outstanding at the arming");
    }
    rearm.steps(4);
    rearm.probe_tiles({kFreshRows, kWrittenRows}, true, -1);
    rearm.wait_probes(3000);
    rearm.issue(band);
    rearm.offer_band(c, {kFreshRows, kWrittenRows}, 16 * band++, 0);
    bench.run_until_idle();
    check_round(bench, rearm, v, name, r, ways[way], c, armed, mismatches0, texels0);
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// Armed again with the old band's pairs still to come
// =============================================================================
// A's band over the kept rows arrives one pair in many cycles. The flip band
// to B issues before the first of them, the renderer writes rows of A that
// they do not read, and A is armed again while they are still to come. A's
// flip band issues while they arrive, after they have left and before B's
// first pair, or after B's first pair.
static int run_withdraw_long_lead(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 6));
  const int spacing = static_cast<int>(cfg.num("pair_spacing", 30));
  const int b_gap = static_cast<int>(cfg.num("b_gap", 600));
  const char* const ways[] = {"band issued while A arrives", "band issued before B's first pair",
                              "band issued after B's first pair"};
  Rearm rearm(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  int band = 0;

  for (int r = 0; r < rounds; r++) {
    const int way = r % 3;
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x16000000ULL, r);
    const Source b = round_source(cfg, 0x17000000ULL, r);

    // A's band over the rows to be written
    rearm.offer_band(a, {kKeptRows, kWrittenRows}, 16 * band++, 0);
    bench.run_until_idle();

    // A's next band trickles in, and B's flip band issues ahead of it
    const uint64_t start = bench.cycle_ + 40;
    const BandIds late = rearm.offer_band(a, {kKeptRows}, 16 * band++, 0, start, spacing);
    const uint64_t late_end = start + static_cast<uint64_t>(spacing) * (late.ids.size() - 1);
    rearm.arm(b, band);
    rearm.steps(4);
    rearm.issue(band);
    const BandIds b_band = rearm.offer_band(b, {kKeptRows, kWrittenRows}, 16 * band++, 0,
                                            late_end + static_cast<uint64_t>(way == 1 ? b_gap : 0));

    // The renderer writes A, and A is armed again
    rearm.write_rows(a, kWrittenRows);
    const uint64_t armed = bench.cycle_;
    if (bench.accepted_at(late.first()) != UINT64_MAX) bench.fail("test error: A's late pairs began before the arming");
    rearm.arm(a, band);
    rearm.steps(4);
    rearm.probe_tiles({kKeptRows, kWrittenRows}, true, -1);
    if (way == 0) {
      const uint64_t middle = late.ids[late.ids.size() / 2];
      rearm.wait_until([&] { return bench.accepted_at(middle) != UINT64_MAX; }, 5000, "A's late pairs not taken");
    } else if (way == 1) {
      rearm.wait_until([&] { return rearm.band_left(late); }, 5000, "A's late pairs did not leave");
      if (bench.accepted_at(b_band.first()) != UINT64_MAX) bench.fail("test error: B's first pair taken too early");
    } else {
      rearm.wait_until([&] { return bench.left_at(b_band.first()) != UINT64_MAX; }, 5000, "B's pair did not leave");
    }
    rearm.issue(band);
    rearm.offer_band(a, {kKeptRows, kWrittenRows}, 16 * band++, 0);
    bench.run_until_idle();
    check_round(bench, rearm, v, name, r, ways[way], a, armed, mismatches0, texels0);
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// Armed again in the issue cycle of the flip band
// =============================================================================
// A flip to B warms B's rows. The renderer writes A once A's last band has
// left, and A is armed in the issue cycle of B's flip band, so the flip
// signals stay up and only change buffer. A's band issues after B's first
// pair has left, or before B's band sends any pair.
static int run_withdraw_issue_arm(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const char* const ways[] = {"A's band after B's first pair", "A's band before B's first pair"};
  Rearm rearm(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  int band = 0;

  for (int r = 0; r < rounds; r++) {
    const int way = r % 2;
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x18000000ULL, r);
    const Source b = round_source(cfg, 0x19000000ULL, r);

    // A's band over the rows to be written
    rearm.offer_band(a, {kKeptRows, kWrittenRows}, 16 * band++, 0);
    bench.run_until_idle();

    // Flip to B, warmed by its probes
    const int b_band = band++;
    rearm.arm(b, b_band);
    rearm.steps(4);
    rearm.probe_tiles({kKeptRows, kWrittenRows}, true, -1);
    rearm.wait_probes(3000);

    // The renderer writes A, and A is armed in the issue cycle of B's band
    rearm.write_rows(a, kWrittenRows);
    const uint64_t armed = bench.cycle_;
    rearm.issue(b_band);
    rearm.arm(a, band);
    rearm.steps(4);
    rearm.probe_tiles({kKeptRows, kWrittenRows}, true, -1);
    rearm.wait_probes(3000);
    if (way == 0) {
      const BandIds b_pairs = rearm.offer_band(b, {kKeptRows, kWrittenRows}, 16 * b_band, 0);
      rearm.wait_until([&] { return bench.left_at(b_pairs.first()) != UINT64_MAX; }, 3000, "B's pair did not leave");
      rearm.issue(band);
    } else {
      rearm.issue(band);
      rearm.offer_band(b, {kKeptRows, kWrittenRows}, 16 * b_band, 0);
    }
    rearm.offer_band(a, {kKeptRows, kWrittenRows}, 16 * band++, 0);
    bench.run_until_idle();
    check_round(bench, rearm, v, name, r, ways[way], a, armed, mismatches0, texels0);
  }
  return finish_case(bench, name, v);
}

// =============================================================================
// Armed again after a withdrawing band without pairs
// =============================================================================
// The flip band to B issues and sends no pair, as when all its lines are
// aborted. The renderer writes A, and A is armed again for the next band of
// the frame, or for band 0 of the next frame after a rollover at B's band.
// No pair of the withdrawing band passes the cache, so A's new band must
// still read A's new image.
static int run_withdraw_aborted(const Config& cfg, Bench& bench, const std::string& name) {
  const int rounds = static_cast<int>(cfg.num("rounds", 4));
  const char* const ways[] = {"next band", "band 0 of the next frame"};
  Rearm rearm(cfg, bench);
  Verdict v;
  bench.set_filter_mode(0);
  int frame = 0;
  int band = 0;

  for (int r = 0; r < rounds; r++) {
    const int way = r % 2;
    const uint64_t mismatches0 = bench.mismatches_;
    const uint64_t texels0 = bench.texels_checked_;
    const Source a = round_source(cfg, 0x1a000000ULL, r);
    const Source b = round_source(cfg, 0x1b000000ULL, r);

    // A's band over the rows to be written
    rearm.offer_band(a, {kKeptRows, kWrittenRows}, 16 * band++, frame);
    bench.run_until_idle();

    // B's flip band issues and sends nothing. In the second way it is the
    // frame's last band, whose issue is the rollover.
    const int b_band = band++;
    rearm.arm(b, b_band);
    rearm.steps(4);
    rearm.probe_tiles({kKeptRows, kWrittenRows}, true, -1);
    rearm.wait_probes(3000);
    rearm.issue(b_band);
    if (way == 1) {
      frame++;
      band = 0;
      bench.rollover(b, frame);
    }
    rearm.steps(40);

    // The renderer writes A, and A is armed again
    rearm.write_rows(a, kWrittenRows);
    const uint64_t armed = bench.cycle_;
    rearm.arm(a, band);
    rearm.steps(4);
    rearm.probe_tiles({kKeptRows, kWrittenRows}, true, -1);
    rearm.wait_probes(3000);
    rearm.issue(band);
    rearm.offer_band(a, {kKeptRows, kWrittenRows}, 16 * band++, frame);
    bench.run_until_idle();
    check_round(bench, rearm, v, name, r, ways[way], a, armed, mismatches0, texels0);
  }
  return finish_case(bench, name, v);
}

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
static bool run_withdraw_case(const std::string& test, const Config& cfg, Bench& bench, const std::string& name,
                              int& rc) {
  static const std::map<std::string, int (*)(const Config&, Bench&, const std::string&)> routines = {
      {"withdraw_held", run_withdraw_held},
      {"withdraw_raster", run_withdraw_raster},
      {"withdraw_replaced", run_withdraw_replaced},
      {"withdraw_long_lead", run_withdraw_long_lead},
      {"withdraw_issue_arm", run_withdraw_issue_arm},
      {"withdraw_aborted", run_withdraw_aborted},
  };
  auto it = routines.find(test);
  if (it == routines.end()) return false;
  rc = it->second(cfg, bench, name);
  return true;
}
