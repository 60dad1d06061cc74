// =============================================================================
// tb_tests_flip.cpp : warm flips and source size at a rollover
// =============================================================================
#include <algorithm>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_deadline_run.h"

namespace tb {

namespace {

// -----------------------------------------------------------------------------
// Fill requests and footprint tiles
// -----------------------------------------------------------------------------
// Texel fill ARs of one eye by 64-byte line address, each with its cycles.
// ARID is {0, eye, read ID[6:0]} for fills (interface specification, section 6.3).
struct FillLog {
  std::map<uint64_t, std::vector<uint64_t>> cycles[2];

  void attach(Env& env) {
    env.monitors.push_back([this](const TopPins& pins, const CycleInfo& info) {
      const AxiReadPins& axi = pins.axi;
      if (info.in_reset || !axi.arvalid || !axi.arready || (axi.arid & kIdMesh)) return;
      cycles[id_eye(axi.arid)][axi.araddr >> 6].push_back(info.cycle);
    });
  }

  int count(int eye, uint64_t address, uint64_t from, uint64_t to) const {
    auto found = cycles[eye].find(address);
    if (found == cycles[eye].end()) return 0;
    int hits = 0;
    for (uint64_t cycle : found->second) hits += cycle >= from && cycle < to;
    return hits;
  }
};

// Line addresses of every tile that the footprints of one output line read,
// from the model's coordinates and the edge clamp of the frame's source size
std::set<uint64_t> line_tiles(const Predictor& predictor, const vgm::Mesh& mesh, const FrameConfig& config,
                              int eye, int frame, int line, uint64_t base) {
  std::set<uint64_t> tiles;
  vgm::LineHomography hom;
  if (!predictor.line_homography(eye, frame, line, &hom)) return tiles;
  for (int x = 0; x < config.h_active; ++x) {
    for (int channel = vgm::kRed; channel <= vgm::kBlue; ++channel) {
      vgm::Coord coord = vgm::warp_coord(mesh, hom, x, line, channel, config.w_min);
      if (!coord.valid) continue;
      for (int dy = 0; dy < 2; ++dy) {
        for (int dx = 0; dx < 2; ++dx) {
          int tx = std::min(config.src_width - 1, std::max(0, (coord.cu >> 8) + dx)) >> 2;
          int ty = std::min(config.src_height - 1, std::max(0, (coord.cv >> 8) + dy)) >> 2;
          uint64_t address = (base >> 6) + uint64_t(ty) * uint64_t(config.src_pitch) + uint64_t(tx);
          tiles.insert(address);
        }
      }
    }
  }
  return tiles;
}

// -----------------------------------------------------------------------------
// Pair count at the cache input
// -----------------------------------------------------------------------------
// Pairs taken by each eye's cache, from the statistics port of a VGM_STATS
// build. The first pair of a line is the one offered after every pair of the
// lines before it was taken.
struct PairClock {
  bool     port    = false;
  uint64_t taken[2] = {};
  struct Mark {
    int      eye;
    uint64_t pairs_before, pairs_after;
    uint64_t first_offer = 0, last_taken = 0;
  };
  std::vector<Mark> marks;

  void attach(Env& env) {
    env.monitors.push_back([this](const TopPins& pins, const CycleInfo& info) {
      port = pins.stats.available;
      if (info.in_reset) return;
      for (int eye = 0; eye < 2; ++eye) {
        bool offer = pins.stats.pair_offered[eye] || pins.stats.pair_taken[eye];
        for (Mark& mark : marks) {
          if (mark.eye != eye) continue;
          if (offer && !mark.first_offer && taken[eye] == mark.pairs_before) mark.first_offer = info.cycle;
          if (pins.stats.pair_taken[eye] && taken[eye] + 1 == mark.pairs_after) mark.last_taken = info.cycle;
        }
        taken[eye] += pins.stats.pair_taken[eye];
      }
    });
  }
};

}  // namespace

// -----------------------------------------------------------------------------
// Warm flip at full-size clocks per pair
// -----------------------------------------------------------------------------
// Each eye arms a flip FLIP_LEAD ahead of its flip band and sends the new
// buffer's pose at once. The lead covers the warm-up, so every tile of the
// band's first line in the new buffer must be fetched between the arming and
// the band's issue. No tile of it may be fetched from the band's first pair at
// the cache input until the line's last pair, and no line may miss its slot.
//
// The first pair is found by counting pairs on the statistics port, so that
// check needs a VGM_STATS build and fails without one.
TB_TEST(flip_warm) {
  Bench       bench(context);
  DeadlineRun run(bench);
  Env&        env       = bench.env;
  Predictor&  predictor = bench.predictor;
  FillLog     fills;
  PairClock   pairs;

  reset_block(env, predictor);
  run.load();
  fills.attach(env);
  pairs.attach(env);
  run.start();
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = run.frames;
  feeder.make       = [&](int eye, int frame, int band) { return run.pose(eye, frame, band); };
  feeder.attach({0, 1});

  // Pair marks of each flip band's first line, set before the flips are armed
  for (int eye = 0; eye < 2; ++eye) {
    std::vector<double> at = context.cases.list("flip_band" + std::to_string(eye));
    if (at.size() != 3) continue;
    uint64_t per_line = uint64_t(bench.setup[eye].h_active / 2);
    uint64_t line     = uint64_t(at[0]) * uint64_t(bench.setup[eye].v_active) + uint64_t(at[1]) * vgm::kBandLines;
    pairs.marks.push_back({eye, line * per_line, (line + 1) * per_line});
  }
  run.schedule_flips();

  run_frames(env, predictor, {0, 1}, run.frames, bench.frame_cycles(0) * uint64_t(run.frames + 2));
  run.check("flip_warm");
  if (env.aborted()) return;
  if (run.flips.size() != pairs.marks.size() || run.flips.empty()) {
    TB_ERROR(env.cycle(), "flip_warm: %zu flips armed, the case asks for %zu", run.flips.size(), pairs.marks.size());
    return;
  }

  // Every pair of the run reached the cache, or the marks are off
  if (pairs.port) {
    for (int eye = 0; eye < 2; ++eye) {
      uint64_t expected = uint64_t(run.frames) * uint64_t(bench.setup[eye].v_active) *
                          uint64_t(bench.setup[eye].h_active / 2);
      if (pairs.taken[eye] != expected)
        TB_ERROR(env.cycle(), "flip_warm: eye %d cache took %llu pairs, %llu expected, so the first pair of a line "
                 "cannot be found", eye, (unsigned long long)pairs.taken[eye], (unsigned long long)expected);
    }
  } else {
    TB_ERROR(env.cycle(), "flip_warm: no statistics port in this build, the first-pair check cannot be made");
  }

  for (const auto& [eye, frame, band] : run.flips) {
    const PairClock::Mark* mark = nullptr;
    for (const PairClock::Mark& candidate : pairs.marks)
      if (candidate.eye == eye) mark = &candidate;
    uint64_t base       = run.buffers[eye].base[1];
    int      first_line = band * vgm::kBandLines;
    uint64_t armed      = 0;
    for (const auto& pose : run.flip_sent)
      if (pose.eye == eye) armed = pose.armed;
    uint64_t issue = predictor.issue_cycle(eye, frame, band);
    uint64_t slot  = predictor.slot_cycle(eye, frame, first_line);

    // Tiles of the first line in the new buffer
    const FrameConfig& config = predictor.frame_config(eye, frame);
    std::set<uint64_t> tiles  = line_tiles(predictor, run.mesh[eye], config, eye, frame, first_line, base);
    if (tiles.empty()) {
      TB_ERROR(env.cycle(), "flip_warm: eye %d no homography or no valid footprint for line %d of frame %d", eye,
               first_line, frame);
      continue;
    }

    // Fetched before the issue, and fetched again up to the line's slot,
    // which can be the lookahead after the issue or a demand fill
    int warm = 0, again = 0;
    for (uint64_t address : tiles) {
      warm += fills.count(eye, address, armed, issue) > 0;
      int late = fills.count(eye, address, issue, slot + 1);
      again += late;
      if (late && again <= 5)
        TB_INFO("flip_warm: eye %d tile at line address 0x%llx filled between the issue and the slot of line %d",
                eye, (unsigned long long)address, first_line);
    }

    // Fills of the new buffer by period
    uint64_t buffer_bytes = uint64_t(config.src_pitch) * 64 * uint64_t((config.src_height + 3) / 4);
    uint64_t band_end     = predictor.slot_cycle(eye, frame, first_line + vgm::kBandLines - 1);
    uint64_t before_issue = 0, to_first_slot = 0, rest_of_band = 0;
    for (const auto& [address, cycles] : fills.cycles[eye]) {
      if ((address << 6) < base || (address << 6) >= base + buffer_bytes) continue;
      for (uint64_t cycle : cycles) {
        before_issue += cycle >= armed && cycle < issue;
        to_first_slot += cycle >= issue && cycle <= slot;
        rest_of_band += cycle > slot && cycle <= band_end;
      }
    }

    // Lines of the band on time
    int band_misses = 0;
    for (const auto& [missed_frame, line] : predictor.stats(eye).copy_above)
      band_misses += missed_frame == frame && line >= first_line && line < first_line + vgm::kBandLines;

    TB_INFO("flip_warm: eye %d flip band %d of frame %d, armed at %llu, issued at %llu, %.1f full-size lines "
            "after the arming, slot of line %d at %llu", eye, band, frame, (unsigned long long)armed,
            (unsigned long long)issue, double(issue - armed) / 1665.0, first_line, (unsigned long long)slot);
    TB_INFO("flip_warm: eye %d first line reads %zu tiles, %d fetched before the issue, %d fills of them from the "
            "issue to the line's slot", eye, tiles.size(), warm, again);
    TB_INFO("flip_warm: eye %d new-buffer fills: %llu before the issue, %llu from the issue to the first line's "
            "slot, %llu in the rest of the band; %d of the band's lines missed", eye,
            (unsigned long long)before_issue, (unsigned long long)to_first_slot, (unsigned long long)rest_of_band,
            band_misses);
    if (size_t(warm) != tiles.size())
      TB_ERROR(env.cycle(), "flip_warm: eye %d %zu of %zu tiles of the flip band's first line were not fetched before "
               "the band issued", eye, tiles.size() - size_t(warm), tiles.size());
    if (band_misses != 0)
      TB_ERROR(env.cycle(), "flip_warm: eye %d %d lines of flip band %d missed their slot", eye, band_misses, band);

    // The same from the band's first pair, where the statistics port shows it
    if (!pairs.port) continue;
    if (!mark || !mark->first_offer || !mark->last_taken) {
      TB_ERROR(env.cycle(), "flip_warm: eye %d first line of flip band %d never passed the cache input", eye, band);
      continue;
    }
    int demand = 0;
    for (uint64_t address : tiles) demand += fills.count(eye, address, mark->first_offer, mark->last_taken + 1);
    TB_INFO("flip_warm: eye %d band's first pair offered at %llu, line %d taken by %llu, %d fills of its tiles "
            "meanwhile", eye, (unsigned long long)mark->first_offer, first_line,
            (unsigned long long)mark->last_taken, demand);
    if (demand != 0)
      TB_ERROR(env.cycle(), "flip_warm: eye %d line %d of frame %d filled %d new-buffer tiles while its pairs were "
               "taken", eye, first_line, frame, demand);
  }
}

// -----------------------------------------------------------------------------
// Source size committed for the next frame, band 0 warmed under the new size
// -----------------------------------------------------------------------------
// A commit taken at eye 0's rollover into frame 1 enlarges SRC_SIZE. The mesh
// spans the larger size, so frame 0 clamps its footprints at the old edge while
// frame 1 reads the columns beyond it. Lines 0 to warm_lines - 1 of frame 1 are
// traced in the blanking, after the rollover and before band 0 issues, so every
// tile they read beyond the old size must be fetched within that window.
TB_TEST(size_rollover) {
  Bench      bench(context);
  Env&       env        = bench.env;
  Predictor& predictor  = bench.predictor;
  const int  frames     = 2;
  const int  warm_lines = int(context.cases.number("warm_lines", 3));
  const int  old_width  = bench.setup[0].src_width;
  const int  old_height = bench.setup[0].src_height;
  const int  new_width  = int(context.cases.number("src_width_next", 480));
  const int  new_height = int(context.cases.number("src_height_next", 480));
  FillLog    fills;

  reset_block(env, predictor);
  EyeSetup large   = bench.setup[0];
  large.src_width  = new_width;
  large.src_height = new_height;
  load_content(context, large);
  vgm::Mesh mesh = load_mesh(context, large, bench.setup[0].mesh_base, bench.setup[0].mesh);
  fills.attach(env);

  run_eye0_with_commit(bench, frames, reg::eye(0, reg::kSrcSize), uint32_t(new_width) | uint32_t(new_height) << 16);
  if (env.aborted()) return;

  const FrameConfig& first  = predictor.frame_config(0, 0);
  const FrameConfig& second = predictor.frame_config(0, 1);
  if (first.src_width != old_width || first.src_height != old_height || second.src_width != new_width ||
      second.src_height != new_height) {
    TB_ERROR(env.cycle(), "size_rollover: frames 0 and 1 took %dx%d and %dx%d, the test needs %dx%d and %dx%d",
             first.src_width, first.src_height, second.src_width, second.src_height, old_width, old_height, new_width,
             new_height);
    return;
  }

  uint64_t base = 0;
  if (!predictor.band_buffer(0, 1, 0, &base)) {
    TB_ERROR(env.cycle(), "size_rollover: band 0 of frame 1 never issued");
    return;
  }
  std::set<uint64_t> tiles;
  const int old_columns = (old_width + 3) / 4;
  const int old_rows    = (old_height + 3) / 4;
  auto outside_old_size = [&](uint64_t address) {
    uint64_t within = address - (base >> 6);
    return int(within % uint64_t(second.src_pitch)) >= old_columns ||
           int(within / uint64_t(second.src_pitch)) >= old_rows;
  };
  for (int line = 0; line < warm_lines; ++line) {
    std::set<uint64_t> line_set = line_tiles(predictor, mesh, second, 0, 1, line, base);
    if (line_set.empty()) {
      TB_ERROR(env.cycle(), "size_rollover: no homography or no valid footprint for line %d of frame 1", line);
      return;
    }
    tiles.insert(line_set.begin(), line_set.end());
  }
  int outside_old = 0;
  for (uint64_t address : tiles) outside_old += outside_old_size(address);

  // Tiles outside the old size were never read in frame 0, so each must have
  // been fetched after the rollover and before band 0 issued. A tile inside
  // it may still be cached from frame 0 and is only counted.
  uint64_t rollover = predictor.rollover_cycle(0, 1);
  uint64_t issue    = predictor.issue_cycle(0, 1, 0);
  int      warmed = 0, warmed_inside = 0, cold = 0;
  for (uint64_t address : tiles) {
    bool early = fills.count(0, address, rollover, issue) > 0;
    if (!outside_old_size(address)) {
      warmed_inside += early;
    } else if (early) {
      ++warmed;
    } else if (++cold <= 5) {
      TB_INFO("size_rollover: tile at line address 0x%llx not fetched between the rollover and band 0",
              (unsigned long long)address);
    }
  }
  TB_INFO("size_rollover: source %dx%d then %dx%d, lines 0 to %d of frame 1 read %zu tiles, %d of them outside the "
          "old size; in the %llu cycles from the rollover at %llu to band 0, %d of those and %d of the others were "
          "fetched",
          old_width, old_height, new_width, new_height, warm_lines - 1, tiles.size(), outside_old,
          (unsigned long long)(issue - rollover), (unsigned long long)rollover, warmed, warmed_inside);
  if (outside_old == 0)
    TB_ERROR(env.cycle(), "size_rollover: the first lines read no tile outside the old size, where both sizes agree");
  if (warmed != outside_old)
    TB_ERROR(env.cycle(), "size_rollover: %d of %d tiles of the first lines of frame 1 outside the old size were not "
             "prefetched under the new size", outside_old - warmed, outside_old);
  bench.report_memory();
}

}  // namespace tb
