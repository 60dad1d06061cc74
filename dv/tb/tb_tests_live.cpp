// =============================================================================
// tb_tests_live.cpp : top-level tests of changes in operation
// =============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <list>
#include <map>
#include <random>

#include "tb_bench.h"

namespace tb {

namespace {

// Arms a flip and checks FLIP_STATUS against the predicted flip band. The
// status read's completion is the cycle in which software has the flip band.
std::pair<int, int> arm_flip(Bench& bench, int eye, uint64_t address, uint64_t* accepted = nullptr,
                             uint64_t* status_read = nullptr) {
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  env.write(reg::eye(eye, reg::kBufBaseLo), uint32_t(address));
  AxiLiteOpPtr op;
  env.write(reg::eye(eye, reg::kBufBaseHi), uint32_t(address >> 32), 0, &op);
  if (env.aborted()) return {-1, -1};
  if (accepted) *accepted = op->accept_cycle;
  auto target = predictor.flip_band(eye, op->accept_cycle);

  AxiLiteOpPtr read = env.axil.queue_read(reg::eye(eye, reg::kFlipStatus));
  env.run_until([&] { return read->done; }, 2000, "FLIP_STATUS read");
  if (env.aborted()) return {-1, -1};
  if (status_read) *status_read = read->complete_cycle;
  uint32_t status = read->read_data;
  if ((status & 0xFF) != uint32_t(target.second) || !(status & 0x100))
    TB_ERROR(env.cycle(), "flip: eye %d FLIP_STATUS 0x%03x after arming at %llu, expected band %d with FLIP_PENDING",
             eye, status, (unsigned long long)op->accept_cycle, target.second);
  return target;
}

}  // namespace

// -----------------------------------------------------------------------------
// One flip per frame per eye at a random time, distinct poses per buffer
// -----------------------------------------------------------------------------
TB_TEST(flip_random) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 4));
  double     spread    = context.cases.real("buffer_degrees", 3.0);

  reset_block(env, predictor);
  Buffers buffers[2];
  for (int eye = 0; eye < 2; ++eye) {
    load_mesh(context, bench.setup[eye], bench.setup[eye].mesh_base, bench.setup[eye].mesh);
    buffers[eye] = load_buffers(bench, eye, {context.cases.text("content_a", "ramp"), context.cases.text("content_b", "zoneplate")},
                                spread);
  }
  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 1100)));
  bench.calibrate(both_eyes());

  // Each band's pose is rendered for the buffer that band will read
  int current[2] = {0, 0};
  std::map<std::pair<int, int>, int> flip_at[2];  // flip band to buffer index
  auto buffer_of = [&](int eye, int frame, int band) {
    int index = 0;
    for (const auto& [at, buffer] : flip_at[eye])
      if (at <= std::make_pair(frame, band)) index = buffer;
    return index;
  };
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = frames;
  feeder.make = [&](int eye, int frame, int band) {
    double jitter = std::uniform_real_distribution<double>(-0.5, 0.5)(bench.random);
    return vgm::rotation_homography(buffers[eye].degrees[buffer_of(eye, frame, band)] + jitter,
                                    bench.setup[eye].src_width / 2.0, bench.setup[eye].src_height / 2.0);
  };
  feeder.attach(both_eyes());

  // One arming per frame and eye, anywhere in the frame
  std::vector<std::tuple<uint64_t, int>> arms;
  for (int frame = 0; frame < frames - 1; ++frame)
    for (int eye = 0; eye < 2; ++eye) {
      uint64_t low  = std::max(env.cycle() + 100, predictor.rollover_cycle(eye, frame) + 50);
      uint64_t high = predictor.rollover_cycle(eye, frame + 1) - 50;
      arms.push_back({low + bench.random() % (high - low), eye});
    }
  std::sort(arms.begin(), arms.end());
  std::vector<std::tuple<int, int, int>> flips;  // eye, frame, band
  for (const auto& [cycle, eye] : arms) {
    env.run_until([&] { return env.cycle() >= cycle; }, bench.frame_cycles(0) * 3, "flip time");
    predictor.advance(eye, env.cycle());
    if (predictor.flip_pending(eye)) {
      // This arming replaces a flip not yet taken
      for (auto it = flips.rbegin(); it != flips.rend(); ++it)
        if (std::get<0>(*it) == eye) {
          flip_at[eye].erase({std::get<1>(*it), std::get<2>(*it)});
          flips.erase(std::next(it).base());
          break;
        }
    }
    current[eye] = 1 - current[eye];
    auto target  = arm_flip(bench, eye, buffers[eye].base[current[eye]]);
    flip_at[eye][target] = current[eye];
    flips.push_back({eye, target.first, target.second});
    TB_INFO("flip_random: eye %d to buffer %d, flip band %d of frame %d", eye, current[eye], target.second,
            target.first);
  }

  bench.run_checked(frames);
  if (env.aborted()) return;

  // Every flip band restarted its interpolation between different homographies
  int checked = 0;
  for (const auto& [eye, frame, band] : flips) {
    vgm::Homography before, after;
    if (frame >= frames || band == 0) continue;
    bool restart = predictor.restarts(eye, frame, band);
    bool differ  = predictor.selected(eye, frame, band - 1, &before) && predictor.selected(eye, frame, band, &after) &&
                  !(before == after);
    if (!restart || !differ)
      TB_ERROR(env.cycle(), "flip_random: eye %d flip band %d of frame %d: restart %d, homographies differ %d", eye,
               band, frame, restart, differ);
    else
      ++checked;
  }
  TB_INFO("flip_random: %zu flips, %d flip bands compared with a restarted interpolation", flips.size(), checked);
  if (checked == 0) TB_ERROR(env.cycle(), "flip_random: no flip band inside the frames compared");
}

// -----------------------------------------------------------------------------
// Flips armed across the window after a rollover, FLIP_LEAD + JOB_LEAD above
// the blanking time on one eye and below it on the other
// -----------------------------------------------------------------------------
TB_TEST(flip_window) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  double     spread    = context.cases.real("buffer_degrees", 3.0);
  int        per_frame = int(context.cases.number("arms_per_frame", 2));

  // Offsets from each rollover, consecutive groups of per_frame per window
  std::vector<double> offsets[2] = {context.cases.list("offsets0"), context.cases.list("offsets1")};
  size_t windows = 0;
  for (int eye = 0; eye < 2; ++eye) {
    if (offsets[eye].empty() || offsets[eye].size() % size_t(per_frame))
      TB_ERROR(0, "flip_window: offsets%d holds %zu values, not whole groups of %d", eye, offsets[eye].size(),
               per_frame);
    windows = std::max(windows, offsets[eye].size() / size_t(per_frame));
  }
  if (env.aborted()) return;
  int frames = int(windows) + 2;

  reset_block(env, predictor);
  Buffers buffers[2];
  for (int eye = 0; eye < 2; ++eye) {
    load_mesh(context, bench.setup[eye], bench.setup[eye].mesh_base, bench.setup[eye].mesh);
    buffers[eye] = load_buffers(bench, eye, {context.cases.text("content_a", "ramp"), context.cases.text("content_b", "zoneplate")},
                                spread);
  }
  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 1100)));
  bench.calibrate(both_eyes());

  // Each band's pose is rendered for the buffer that band will read
  std::map<std::pair<int, int>, int> flip_at[2];
  auto buffer_of = [&](int eye, int frame, int band) {
    int index = 0;
    for (const auto& [at, buffer] : flip_at[eye])
      if (at <= std::make_pair(frame, band)) index = buffer;
    return index;
  };
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = frames;
  feeder.make = [&](int eye, int frame, int band) {
    double jitter = std::uniform_real_distribution<double>(-0.5, 0.5)(bench.random);
    return vgm::rotation_homography(buffers[eye].degrees[buffer_of(eye, frame, band)] + jitter,
                                    bench.setup[eye].src_width / 2.0, bench.setup[eye].src_height / 2.0);
  };
  feeder.attach(both_eyes());

  // Window k follows the rollover that prepares frame k + 1
  struct Arm {
    uint64_t cycle;
    int      eye, window, offset;
  };
  std::vector<Arm> arms;
  for (int eye = 0; eye < 2; ++eye)
    for (size_t k = 0; k < offsets[eye].size(); ++k) {
      int window = int(k) / per_frame;
      int offset = int(offsets[eye][k]);
      arms.push_back({predictor.rollover_cycle(eye, window + 1) + uint64_t(offset), eye, window, offset});
    }
  std::sort(arms.begin(), arms.end(), [](const Arm& a, const Arm& b) { return a.cycle < b.cycle; });

  // Sweep points on each side of the blanking start
  int before_blanking[2] = {}, after_blanking[2] = {}, later_band[2] = {}, first_band[2] = {};
  int current[2] = {0, 0};
  std::vector<std::tuple<int, int, int>> flips;  // eye, frame, band
  for (const Arm& arm : arms) {
    int eye = arm.eye;
    env.run_until([&] { return env.cycle() >= arm.cycle; }, bench.frame_cycles(0) * 3, "flip time");
    if (env.aborted()) return;
    predictor.advance(eye, env.cycle());
    if (predictor.flip_pending(eye)) {
      for (auto it = flips.rbegin(); it != flips.rend(); ++it)
        if (std::get<0>(*it) == eye) {
          flip_at[eye].erase({std::get<1>(*it), std::get<2>(*it)});
          flips.erase(std::next(it).base());
          break;
        }
    }
    current[eye] = 1 - current[eye];
    uint64_t armed  = 0;
    auto     target = arm_flip(bench, eye, buffers[eye].base[current[eye]], &armed);
    if (target.first < 0) return;
    flip_at[eye][target] = current[eye];
    flips.push_back({eye, target.first, target.second});

    int      next      = arm.window + 1;
    uint64_t rollover  = predictor.rollover_cycle(eye, next);
    uint64_t blanking  = predictor.slot_cycle(eye, next - 1, bench.setup[eye].v_active);
    bool     early     = armed < blanking;
    bool     past_zero = target > std::make_pair(next, 0);
    before_blanking[eye] += early;
    after_blanking[eye] += !early;
    later_band[eye] += early && past_zero;
    first_band[eye] += !past_zero;
    TB_INFO("flip_window: eye %d window %d offset %d, armed %llu cycles after the rollover (%s blanking), "
            "flip band %d of frame %d, band issue %llu cycles after arming",
            eye, arm.window, arm.offset, (unsigned long long)(armed - rollover), early ? "before" : "after",
            target.second, target.first,
            (unsigned long long)(predictor.issue_cycle(eye, target.first, target.second) - armed));
  }

  bench.run_checked(frames);
  if (env.aborted()) return;

  for (int eye = 0; eye < 2; ++eye) {
    uint32_t replaced = env.read(reg::eye(eye, reg::kFlipReplaced));
    if (replaced != predictor.flips_replaced(eye))
      TB_ERROR(env.cycle(), "flip_window: eye %d FLIP_REPLACED %u, expected %llu", eye, replaced,
               (unsigned long long)predictor.flips_replaced(eye));

    // The sweep must reach both sides of the blanking start, and the eye whose
    // FLIP_LEAD + JOB_LEAD exceeds the blanking must see a band past band 0
    const EyeSetup& setup   = bench.setup[eye];
    uint64_t        blank   = uint64_t(setup.v_total_90 - setup.v_active) * uint64_t(setup.h_total);
    bool            beyond  = uint64_t(setup.flip_lead) + uint64_t(setup.job_lead) > blank;
    TB_INFO("flip_window: eye %d FLIP_LEAD + JOB_LEAD %s the blanking time, %d arms before the blanking start "
            "(%d of them past band 0), %d after, %d given band 0",
            eye, beyond ? "above" : "below", before_blanking[eye], later_band[eye], after_blanking[eye], first_band[eye]);
    if (!before_blanking[eye] || !after_blanking[eye] || !first_band[eye] || (beyond && !later_band[eye]))
      TB_ERROR(env.cycle(), "flip_window: eye %d sweep misses a side of the window", eye);
  }

  // Every flip band restarted its interpolation between different homographies
  int checked = 0;
  for (const auto& [eye, frame, band] : flips) {
    vgm::Homography before, after;
    if (frame >= frames || band == 0) continue;
    bool restart = predictor.restarts(eye, frame, band);
    bool differ  = predictor.selected(eye, frame, band - 1, &before) && predictor.selected(eye, frame, band, &after) &&
                  !(before == after);
    if (!restart || !differ)
      TB_ERROR(env.cycle(), "flip_window: eye %d flip band %d of frame %d: restart %d, homographies differ %d", eye,
               band, frame, restart, differ);
    else
      ++checked;
  }
  TB_INFO("flip_window: %zu arms, %zu flips taken, %d flip bands past band 0 compared with a restarted interpolation",
          arms.size(), flips.size(), checked);
  if (checked == 0) TB_ERROR(env.cycle(), "flip_window: no flip band past band 0 inside the frames compared");
}

// -----------------------------------------------------------------------------
// Fill errors over whole tile rows: poisoned tiles read as the border color
// -----------------------------------------------------------------------------
TB_TEST(poison) {
  Bench bench(context);
  Env&  env    = bench.env;
  int   frames = int(context.cases.number("frames", 2));
  bench.irq_allowed = false;

  reset_block(env, bench.predictor);
  bench.load(0);
  bench.load(1);

  // Every fill of tile rows [first, last) answers with an error, so the
  // result does not depend on when a poisoned tile is evicted
  for (int eye = 0; eye < 2; ++eye) {
    std::vector<double> rows = context.cases.list("error_rows" + std::to_string(eye));
    if (rows.size() != 3) continue;
    uint64_t row_bytes = 64ull * uint64_t(bench.setup[eye].src_pitch);
    env.axi.errors().push_back({bench.setup[eye].buffer_base + uint64_t(rows[0]) * row_bytes,
                                bench.setup[eye].buffer_base + uint64_t(rows[1]) * row_bytes, uint8_t(rows[2])});
  }
  bench.start(both_eyes(), 700);
  bench.queue_poses(frames);

  bench.run_checked(frames);
  bench.check_poisoned(both_eyes());
  if (env.aborted()) return;

  uint32_t status = env.read(reg::kIrqStatus);
  for (int eye = 0; eye < 2; ++eye) {
    uint64_t bursts  = env.axi.stats().error_fills[eye];
    uint32_t counted = env.read(reg::eye(eye, reg::kFillErrors));
    TB_INFO("poison eye %d: %llu fill bursts with an error, FILL_ERRORS %u, %llu poisoned pixels predicted", eye,
            (unsigned long long)bursts, counted, (unsigned long long)bench.predictor.stats(eye).poisoned_pixels);
    if (bench.predictor.stats(eye).poisoned_pixels == 0)
      TB_ERROR(env.cycle(), "poison: eye %d has no poisoned pixel in the model, the test proves nothing", eye);
    if (counted != bursts)
      TB_ERROR(env.cycle(), "eye %d FILL_ERRORS %u, fill bursts answered with an error %llu", eye, counted,
               (unsigned long long)bursts);
    if (!(status & (0x10u << eye))) TB_ERROR(env.cycle(), "IRQ_STATUS 0x%03x, eye %d fill-error bit not set", status, eye);
  }
}

// -----------------------------------------------------------------------------
// Near-90-degree column walk: misses allowed, no hang, decoder in step
// -----------------------------------------------------------------------------
TB_TEST(column_walk) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 2));
  predictor.allow_copy_above = true;
  bench.irq_allowed          = true;

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  env.write(reg::kIrqEnable, 0x3);
  bench.start(both_eyes(), 900);

  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = frames;
  feeder.make = [&](int eye, int, int) {
    double degrees = context.cases.real("degrees", 89.0) + std::uniform_real_distribution<double>(-1.5, 1.5)(bench.random);
    return vgm::rotation_homography(degrees, bench.setup[eye].src_width / 2.0, bench.setup[eye].src_height / 2.0);
  };
  feeder.attach(both_eyes());

  bench.run_checked(frames);
  bench.report_memory();
  for (int eye = 0; eye < 2; ++eye)
    TB_INFO("column_walk eye %d: %llu lines missed of %d", eye,
            (unsigned long long)predictor.stats(eye).copy_above_lines, frames * bench.setup[eye].v_active);
}

// -----------------------------------------------------------------------------
// Bit rate and border color changed at a rollover while the old frame is coded
// -----------------------------------------------------------------------------
TB_TEST(live_rate) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 4));

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start(both_eyes(), 1700);
  bench.calibrate(both_eyes());
  PoseFeeder feeder(bench);
  feeder.last_frame = frames;
  feeder.attach(both_eyes());

  // Writes land one cycle before, in and one cycle after a rollover
  struct Change {
    int     eye, frame, offset;
    uint32_t offset_register;
  };
  const Change changes[] = {
      {0, 1, -1, reg::kLiveCtrl}, {1, 1, 0, reg::kLiveCtrl},  {0, 2, 0, reg::kBorderColor},
      {1, 2, 1, reg::kLiveCtrl},  {0, 3, -1, reg::kBorderColor}, {1, 3, -1, reg::kBorderColor},
  };
  bool     bpp10[2]  = {bench.setup[0].bpp10, bench.setup[1].bpp10};
  int      on_time   = 0;
  uint64_t written[2][8] = {};
  for (const Change& change : changes) {
    uint64_t rollover = predictor.rollover_cycle(change.eye, change.frame);
    uint64_t when     = uint64_t(int64_t(rollover) + change.offset);
    uint32_t value;
    if (change.offset_register == reg::kLiveCtrl) {
      bpp10[change.eye] = !bpp10[change.eye];
      value             = bpp10[change.eye] ? 1u : 0u;
    } else {
      value = uint32_t(bench.random()) & 0x3FFFFFFF;
    }
    bool hit = false;
    bench.write_at(reg::eye(change.eye, change.offset_register), value, when, &hit);
    on_time += hit;
    written[change.eye][change.frame] = when;
    if (!hit) TB_ERROR(env.cycle(), "live_rate: write meant for cycle %llu missed it", (unsigned long long)when);
  }

  bench.run_checked(frames);
  if (env.aborted()) return;

  // The frame before each change was still being coded when it was written
  for (int eye = 0; eye < 2; ++eye)
    for (int frame = 1; frame < frames; ++frame) {
      if (!written[eye][frame]) continue;
      auto done = predictor.stats(eye).line_done.find({frame - 1, bench.setup[eye].v_active - 1});
      if (done == predictor.stats(eye).line_done.end() || done->second <= written[eye][frame])
        TB_ERROR(env.cycle(), "live_rate: eye %d frame %d was not still coded when the change at %llu landed", eye,
                 frame - 1, (unsigned long long)written[eye][frame]);
      TB_INFO("live_rate: eye %d frame %d %s, frame %d %s", eye, frame - 1,
              predictor.frame_config(eye, frame - 1).bpp10 ? "10 bpp" : "8 bpp", frame,
              predictor.frame_config(eye, frame).bpp10 ? "10 bpp" : "8 bpp");
    }
  TB_INFO("live_rate: %d of %zu writes landed on their planned cycle", on_time, sizeof(changes) / sizeof(changes[0]));
}

// -----------------------------------------------------------------------------
// Poses for a disabled eye with the other eye running
// -----------------------------------------------------------------------------
TB_TEST(disabled_pose) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 2));

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  program_eye(env, predictor, 1, bench.setup[1]);
  bench.start({0}, 0);
  bench.calibrate({0});

  // Bursts for eye 1, longer than its table, between eye 0's poses
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = frames - 1;
  feeder.attach({0});
  std::vector<PoseXferPtr> disabled, running;
  uint64_t stride = uint64_t(context.cases.number("burst_spacing", 1500));
  uint64_t end    = predictor.rollover_cycle(0, frames - 1);
  uint16_t other  = uint16_t(context.cases.number("disabled_seq", 0x7000));
  for (uint64_t at = env.cycle() + 100; at < end; at += stride) {
    env.run_until([&] { return env.cycle() >= at; }, stride * 4, "burst time");
    for (int k = 0; k < 12; ++k)
      disabled.push_back(env.pose.queue(make_pose(1, int(bench.random() % 16), other--, vgm::Homography::identity(), at)));
  }

  // Eye 1 then starts, and its first pose is taken whatever its number
  run_frames(env, predictor, {0}, frames - 1, bench.frame_cycles(0) * uint64_t(frames + 1));
  auto at_once = [](const PoseXferPtr& xfer) { return xfer->done && xfer->accept_cycle == xfer->present_cycle; };
  uint64_t taken_before = uint64_t(std::count_if(disabled.begin(), disabled.end(), at_once));
  enable_eye(env, predictor, 1, bench.setup[1]);
  bench.seq[1] = uint16_t(other + 5);
  PoseXferPtr first = env.pose.queue(make_pose(1, 0, bench.seq[1], vgm::rotation_homography(5.0, 160.0, 160.0), env.cycle()));
  env.run_until([&] { return predictor.stats(1).frames_done >= 1 && predictor.stats(0).frames_done >= frames; },
                bench.frame_cycles(0) * uint64_t(frames + 3), "frames of both eyes");
  predictor.final_checks(1);
  bench.check_counters(both_eyes());
  bench.check_integrity(both_eyes());
  if (env.aborted()) return;

  TB_INFO("disabled_pose: %zu transfers for the disabled eye, %llu taken in the cycle presented, %llu dropped by the model",
          disabled.size(),
          (unsigned long long)taken_before, (unsigned long long)predictor.poses_dropped(1));
  if (taken_before != disabled.size())
    TB_ERROR(env.cycle(), "disabled_pose: only %llu of %zu transfers for the disabled eye were taken at once",
             (unsigned long long)taken_before,
             disabled.size());
  vgm::Homography hom;
  if (!first->done || !predictor.selected(1, 0, 0, &hom) || !(hom == vgm::rotation_homography(5.0, 160.0, 160.0)))
    TB_ERROR(env.cycle(), "disabled_pose: eye 1's first pose after enable was not used by its band 0");
  if (predictor.pose_rejects(1) != 0) TB_ERROR(env.cycle(), "disabled_pose: predictor rejected an eye 1 pose");
}

// -----------------------------------------------------------------------------
// Band-0 poses all through blanking at 72 Hz
// -----------------------------------------------------------------------------
TB_TEST(blanking72) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 3));
  uint64_t   spacing   = uint64_t(context.cases.number("spacing", 400));

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start(both_eyes(), 2300);
  bench.calibrate(both_eyes());

  // From each rollover to just past band 0's issue, a band-0 pose every spacing cycles
  std::vector<PoseXfer> poses;
  std::uniform_real_distribution<double> angle(-15.0, 15.0);
  for (int eye = 0; eye < 2; ++eye)
    for (int frame = 1; frame < frames; ++frame) {
      uint64_t open  = predictor.rollover_cycle(eye, frame);
      uint64_t close = predictor.issue_cycle(eye, frame, 0) + 3 * spacing;
      for (uint64_t at = open; at < close; at += spacing)
        poses.push_back(make_pose(eye, 0, ++bench.seq[eye], vgm::rotation_homography(angle(bench.random), 160.0, 160.0), at));
    }
  queue_sorted(env, poses);

  run_frames(env, predictor, both_eyes(), frames, bench.frame_cycles(0) * uint64_t(frames + 3));
  predictor.final_checks(frames);
  bench.check_counters(both_eyes());
  bench.check_integrity(both_eyes());
  if (env.aborted()) return;
  for (int eye = 0; eye < 2; ++eye) {
    uint64_t slot0 = predictor.slot_cycle(eye, 1, 0), slot1 = predictor.slot_cycle(eye, 2, 0);
    TB_INFO("blanking72: eye %d frame time %llu cycles, %llu late band-0 poses rejected", eye,
            (unsigned long long)(slot1 - slot0), (unsigned long long)predictor.pose_rejects(eye));
    if (slot1 - slot0 != uint64_t(bench.setup[eye].h_total) * uint64_t(bench.setup[eye].v_total_72))
      TB_ERROR(env.cycle(), "blanking72: eye %d does not run at the 72 Hz frame length", eye);
    if (predictor.pose_rejects(eye) == 0) TB_ERROR(env.cycle(), "blanking72: no pose reached band 0's issue");
  }
}

// -----------------------------------------------------------------------------
// Rollover between the two words of a mesh-base write
// -----------------------------------------------------------------------------
TB_TEST(mesh_tear) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = 4;

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  uint64_t meshes[2][2];
  for (int eye = 0; eye < 2; ++eye) {
    meshes[eye][0] = bench.setup[eye].mesh_base;
    meshes[eye][1] = bench.setup[eye].mesh_base + 0x100000000ull + 0x8000;  // other upper word
    load_mesh(context, bench.setup[eye], meshes[eye][1], context.cases.text("swap_mesh", "barrel_strong"));
  }
  bench.start(both_eyes(), 1300);
  bench.calibrate(both_eyes());
  PoseFeeder feeder(bench);
  feeder.last_frame = frames;
  feeder.attach(both_eyes());

  // Eye 0: low word before the rollover of frame 1, upper word after it.
  // Eye 1: low word before the rollover of frame 1, upper word in its cycle. Both then take the new mesh at frame 2. In frame 3 eye 0 writes
  // only a low word, which must change nothing.
  uint64_t r0 = predictor.rollover_cycle(0, 1), r1 = predictor.rollover_cycle(1, 1);
  bool     hits[4] = {};
  bench.write_at(reg::eye(0, reg::kMeshBaseLo), uint32_t(meshes[0][1]), r0 - 300, &hits[0]);
  bench.write_at(reg::eye(0, reg::kMeshBaseHi), uint32_t(meshes[0][1] >> 32), r0 + 300, &hits[1]);
  if (r1 < r0 + 700) TB_ERROR(env.cycle(), "mesh_tear: eye rollovers too close for the planned writes");
  bench.write_at(reg::eye(1, reg::kMeshBaseLo), uint32_t(meshes[1][1]), r1 - 200, &hits[2]);
  bench.write_at(reg::eye(1, reg::kMeshBaseHi), uint32_t(meshes[1][1] >> 32), r1, &hits[3]);
  uint64_t r3 = predictor.rollover_cycle(0, 3);
  env.axil.queue_write(reg::eye(0, reg::kMeshBaseLo), uint32_t(meshes[0][0]), 0xF, 0, r3 - 2000);
  for (bool hit : hits)
    if (!hit) TB_ERROR(env.cycle(), "mesh_tear: a write missed its planned cycle");

  bench.run_checked(frames);
  if (env.aborted()) return;

  const int expected[4] = {0, 0, 1, 1};
  for (int eye = 0; eye < 2; ++eye)
    for (int frame = 0; frame < frames; ++frame) {
      uint64_t base = predictor.frame_config(eye, frame).mesh_base;
      if (base != meshes[eye][expected[frame]])
        TB_ERROR(env.cycle(), "mesh_tear: predictor put eye %d frame %d on mesh 0x%llx, planned 0x%llx", eye, frame,
                 (unsigned long long)base, (unsigned long long)meshes[eye][expected[frame]]);
    }
}

// -----------------------------------------------------------------------------
// Reset while the pose source is at sequence 0x9000
// -----------------------------------------------------------------------------
TB_TEST(reset_seq) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 2));
  uint16_t   at_reset  = uint16_t(context.cases.number("reset_seq", 0x9000));

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start(both_eyes(), 800);
  for (int eye = 0; eye < 2; ++eye) bench.seq[eye] = uint16_t(at_reset - 8);
  bench.queue_poses(1);
  uint64_t stop = predictor.slot_cycle(0, 0, int(context.cases.number("reset_line", 120)));
  env.run_until([&] { return env.cycle() >= stop; }, bench.frame_cycles(0) * 2, "reset point");

  env.assert_reset();
  predictor.reset();
  env.run(10);
  env.release_reset();
  env.run(4);

  // The source carries on from where it stood
  for (int eye = 0; eye < 2; ++eye) bench.seq[eye] = uint16_t(at_reset - 1);
  bench.start(both_eyes(), 1500);
  std::vector<vgm::Homography> homs[2];
  for (int eye = 0; eye < 2; ++eye)
    for (int band = 0; band < 9; ++band) homs[eye].push_back(vgm::rotation_homography(2.0 * band - 7.0, 160.0, 160.0));
  calibrate(env, predictor, both_eyes(), homs, bench.seq);
  bench.queue_poses(frames);

  bench.run_checked(frames);
  if (env.aborted()) return;
  for (int eye = 0; eye < 2; ++eye) {
    vgm::Homography hom;
    if (!predictor.selected(eye, 0, 0, &hom) || !(hom == homs[eye][0]))
      TB_ERROR(env.cycle(), "reset_seq: eye %d band 0 did not take the first pose after reset, sequence 0x%04x", eye,
               at_reset);
    if (predictor.pose_rejects(eye) != 0)
      TB_ERROR(env.cycle(), "reset_seq: eye %d had %llu poses rejected after reset", eye,
               (unsigned long long)predictor.pose_rejects(eye));
  }
}

// -----------------------------------------------------------------------------
// TREADY low longer than the packer's queue, across a rate-changing rollover
// -----------------------------------------------------------------------------
TB_TEST(stall_queue) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 3));
  int        lines     = int(context.cases.number("stall_lines", 80));
  predictor.allow_copy_above = true;
  bench.irq_allowed          = true;

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start(both_eyes(), 1000);
  bench.calibrate(both_eyes());
  PoseFeeder feeder(bench);
  feeder.last_frame = frames;
  feeder.attach(both_eyes());

  // Rate change taken at the rollover of frame 2, stall from 24 lines before frame 1 ends
  int      active = bench.setup[0].v_active;
  uint64_t rate   = predictor.rollover_cycle(0, 2) - 3000;
  env.axil.queue_write(reg::eye(0, reg::kLiveCtrl), bench.setup[0].bpp10 ? 0u : 1u, 0xF, 0, rate);
  uint64_t begin = predictor.slot_cycle(0, 1, active - 24);
  uint64_t end   = begin + uint64_t(lines) * uint64_t(bench.setup[0].h_total);
  env.run_until([&] { return env.cycle() >= begin; }, bench.frame_cycles(0) * 3, "stall start");
  double ready = env.sink0.ready_chance;
  env.sink0.ready_chance = 0.0;
  env.run_until([&] { return env.cycle() >= end; }, uint64_t(lines + 2) * uint64_t(bench.setup[0].h_total), "stall end");
  env.sink0.ready_chance = ready;
  TB_INFO("stall_queue: TREADY of eye 0 low from %llu to %llu, %d line times", (unsigned long long)begin,
          (unsigned long long)end, lines);

  bench.run_checked(frames);
  bench.check_dropped(both_eyes());
  if (env.aborted()) return;

  // Misses only while the stream was held, and none on the other eye
  uint64_t window_end = end + 16ull * uint64_t(bench.setup[0].h_total);
  for (const auto& [frame, line] : predictor.stats(0).copy_above) {
    uint64_t slot = predictor.slot_cycle(0, frame, line);
    if (slot + 8 < begin || slot > window_end)
      TB_ERROR(env.cycle(), "stall_queue: eye 0 frame %d line %d missed outside the stall", frame, line);
  }
  if (predictor.stats(1).copy_above_lines)
    TB_ERROR(env.cycle(), "stall_queue: eye 1 missed %llu lines while only eye 0 was stalled",
             (unsigned long long)predictor.stats(1).copy_above_lines);
  if (predictor.frame_config(0, 1).bpp10 == predictor.frame_config(0, 2).bpp10)
    TB_ERROR(env.cycle(), "stall_queue: the rollover in the stall did not change the bit rate");
  TB_INFO("stall_queue: eye 0 %llu lines missed, none dropped", (unsigned long long)predictor.stats(0).copy_above_lines);
}

// -----------------------------------------------------------------------------
// TREADY low past the stall bound: whole frames dropped, stream resumes
// -----------------------------------------------------------------------------
TB_TEST(stall_bound) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        after     = int(context.cases.number("frames_after", 2));
  double     length    = context.cases.real("stall_frames", 3.5);
  predictor.allow_copy_above  = true;
  predictor.allow_frame_drops = true;
  bench.irq_allowed           = true;

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start(both_eyes(), 1000);
  bench.calibrate(both_eyes());
  int total = 1 + int(std::ceil(length)) + after + 1;
  PoseFeeder feeder(bench);
  feeder.last_frame = total;
  feeder.attach(both_eyes());

  // A commit per frame from frame 1 on gives every frame its own epoch on the stream
  auto commit_each_frame = [&](int frame) {
    uint64_t later = std::max(predictor.rollover_cycle(0, frame), predictor.rollover_cycle(1, frame)) + 200;
    env.run_until([&] { return env.cycle() >= later; }, bench.frame_cycles(0) * 3, "commit time");
    commit(env, predictor);
  };

  // Stall from the end of eye 0's frame 0
  env.run_until([&] { return predictor.stats(0).frames_done >= 1; }, bench.frame_cycles(0) * 3, "frame 0");
  uint64_t begin = env.cycle();
  uint64_t end   = begin + uint64_t(length * double(bench.frame_cycles(0)));
  double   ready = env.sink0.ready_chance;
  bool     held  = true;
  env.sink0.ready_chance = 0.0;
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    if (held && info.cycle >= end) {
      held = false;
      env.sink0.ready_chance = ready;
    }
  });
  for (int frame = 1; frame < total && !env.aborted(); ++frame) commit_each_frame(frame);
  TB_INFO("stall_bound: TREADY of eye 0 low from %llu to %llu", (unsigned long long)begin, (unsigned long long)end);

  int frames_seen = predictor.stats(0).frames_done;
  env.run_until([&] { return predictor.stats(0).frames_done >= frames_seen + after; },
                bench.frame_cycles(0) * uint64_t(after + 6), "frames after the stall");
  predictor.final_checks(1);
  bench.check_counters(both_eyes());
  bench.check_integrity(both_eyes());
  bench.check_dropped(both_eyes());
  bench.check_commits();
  if (env.aborted()) return;

  uint64_t dropped = predictor.stats(0).dropped_frames;
  TB_INFO("stall_bound: %.1f frame times stalled, %llu frames dropped, %d delivered, bound taken as %d frames", length,
          (unsigned long long)dropped, predictor.stats(0).frames_done, predictor.rules.stall_bound_frames);
  // Every frame start takes one of the packer's eight runs (interface
  // specification, section 7.5), so a stall across more starts must drop.
  const double packer_runs = 8.0;
  if (length > packer_runs + 1.0 && dropped == 0)
    TB_ERROR(env.cycle(), "stall_bound: a stall of %.1f frame times dropped no frame", length);
  if (predictor.stats(0).cut_frames) TB_ERROR(env.cycle(), "stall_bound: a frame was cut instead of dropped whole");
  if (predictor.stats(1).copy_above_lines || predictor.stats(1).dropped_frames)
    TB_ERROR(env.cycle(), "stall_bound: eye 1 lost lines or frames while only eye 0 was stalled");
}

// -----------------------------------------------------------------------------
// Homography commit on the last band in the cycles of a blanking commit
// -----------------------------------------------------------------------------
TB_TEST(corner_commit) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = 6;
  double     cx        = 160.0;

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start_together();
  bench.calibrate(both_eyes());
  if (predictor.commit_pending()) TB_ERROR(env.cycle(), "corner_commit: the enabling commit is still pending");

  // At each rollover of eye 0: a pose for the last band and a COMMIT of a
  // border-mode change, both one cycle before, both in the cycle, and the
  // pose two cycles before with the COMMIT one cycle after
  struct Corner {
    int frame, pose_offset, commit_offset;
  };
  const Corner corners[] = {{1, -1, -1}, {2, 0, 0}, {4, -2, 1}};
  int last = predictor.bands(0) - 1;
  int hits = 0;
  bool border = bench.setup[0].border_mode;
  PoseFeeder feeder(bench);
  feeder.fraction   = 0.5;
  feeder.point      = 0.3;
  feeder.last_frame = frames;
  feeder.attach(both_eyes());
  for (const Corner& corner : corners) {
    uint64_t rollover = predictor.rollover_cycle(0, corner.frame);
    wait_commit_clear(env, predictor, bench.frame_cycles(0) * 2);
    border = !border;
    env.write(reg::eye(0, reg::kEyeCtrl), 1u | (border ? 2u : 0u));
    env.run_until([&] { return env.cycle() + 400 >= rollover && env.pose.idle(); }, bench.frame_cycles(0), "corner");
    PoseXferPtr pose = env.pose.queue(make_pose(0, last, ++bench.seq[0],
                                                vgm::rotation_homography(9.0 * corner.frame, cx, cx),
                                                uint64_t(int64_t(rollover) + corner.pose_offset)));
    bool on_time = false;
    AxiLiteOpPtr op = bench.write_at(reg::kCtrl, 1, uint64_t(int64_t(rollover) + corner.commit_offset), &on_time);
    env.run_until([&] { return pose->done; }, 1000, "corner pose");
    bool pose_on_time = pose->accept_cycle == uint64_t(int64_t(rollover) + corner.pose_offset);
    hits += on_time && pose_on_time;
    int expected = predictor.commit_response(op->accept_cycle);
    if (op->resp != expected)
      TB_ERROR(env.cycle(), "corner_commit: COMMIT at %llu answered %u, expected %d", (unsigned long long)op->accept_cycle,
               op->resp, expected);
    TB_INFO("corner_commit: rollover %llu, pose taken at %+lld, COMMIT at %+lld", (unsigned long long)rollover,
            (long long)(int64_t(pose->accept_cycle) - int64_t(rollover)),
            (long long)(int64_t(op->accept_cycle) - int64_t(rollover)));
    if (!on_time || !pose_on_time) TB_ERROR(env.cycle(), "corner_commit: the corner at frame %d was not hit", corner.frame);
  }

  bench.run_checked(frames);
  bench.check_commits();
  if (env.aborted()) return;

  // Epochs as the rules give them: commit before the rollover taken there, in or after it taken one frame later
  for (int frame = 0; frame < frames; ++frame)
    TB_INFO("corner_commit: eye 0 frame %d epoch %u border mode %d", frame, predictor.frame_config(0, frame).epoch,
            predictor.frame_config(0, frame).border_mode);
  uint32_t epoch[6];
  for (int frame = 0; frame < frames; ++frame) epoch[frame] = predictor.frame_config(0, frame).epoch;
  bool rules = epoch[1] == epoch[0] + 1 && epoch[2] == epoch[1] && epoch[3] == epoch[2] + 1 &&
               epoch[4] == epoch[3] && epoch[5] == epoch[4] + 1;
  if (!rules)
    TB_ERROR(env.cycle(), "corner_commit: predicted epochs %u %u %u %u %u %u for frames 0 to 5 break the commit rules",
             epoch[0], epoch[1], epoch[2], epoch[3], epoch[4], epoch[5]);
  vgm::Homography hom;
  if (!predictor.selected(0, 0, last, &hom) || !(hom == vgm::rotation_homography(9.0, cx, cx)))
    TB_ERROR(env.cycle(), "corner_commit: the pose one cycle before the rollover was not used by the last band");
  TB_INFO("corner_commit: %d of 3 corners hit on their cycles", hits);
}

// -----------------------------------------------------------------------------
// Random reconfigurations in operation
// -----------------------------------------------------------------------------
TB_TEST(reconfig) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        count     = context.count > 0 ? context.count : int(context.cases.number("reconfigs", 60));
  predictor.allow_copy_above = false;

  reset_block(env, predictor);
  Buffers buffers[2];
  uint64_t meshes[2][2];
  for (int eye = 0; eye < 2; ++eye) {
    buffers[eye] = load_buffers(bench, eye, {"ramp", "zoneplate", "testsrc2"}, 2.0);
    meshes[eye][0] = bench.setup[eye].mesh_base;
    meshes[eye][1] = bench.setup[eye].mesh_base + 0x100000000ull + 0x10000;
    load_mesh(context, bench.setup[eye], meshes[eye][0], "barrel");
    load_mesh(context, bench.setup[eye], meshes[eye][1], "barrel_strong");
  }
  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 2100)));
  bench.calibrate(both_eyes());
  PoseFeeder feeder(bench);
  feeder.fraction = 0.6;
  feeder.attach(both_eyes());

  std::uniform_int_distribution<int> pick(0, 99);
  auto commit_at = [&](uint64_t when) {
    AxiLiteOpPtr op = bench.write_at(reg::kCtrl, 1, std::max(when, env.cycle() + 2));
    int expected    = predictor.commit_response(op->accept_cycle);
    if (op->done && op->resp != expected)
      TB_ERROR(env.cycle(), "reconfig: COMMIT at %llu answered %u, expected %d", (unsigned long long)op->accept_cycle,
               op->resp, expected);
  };
  uint64_t gap_min = uint64_t(context.cases.number("gap_min", 1500));
  uint64_t gap_max = uint64_t(context.cases.number("gap_max", 14000));
  int      kinds[7] = {};
  int      exact    = 0;
  bool     bpp10[2] = {bench.setup[0].bpp10, bench.setup[1].bpp10}, refresh[2] = {false, false};
  int      buffer[2] = {0, 0}, mesh[2] = {0, 0};
  for (int k = 0; k < count && !env.aborted(); ++k) {
    int eye  = int(bench.random() % 2);
    int kind = pick(bench.random) % 7;

    // Time: one of the next band issues of either eye, the rollover among
    // them, to the cycle or one off, or anywhere in the next band times
    uint64_t when = env.cycle() + gap_min + bench.random() % (gap_max - gap_min);
    if (pick(bench.random) < 35) {
      predictor.advance(eye, env.cycle());
      auto [frame, band] = predictor.next_band(eye);
      band += 1 + int(bench.random() % 3);
      int last = predictor.bands(eye) - 1;
      if (band >= last && pick(bench.random) < 70) band = last;
      if (band > last) {
        band -= predictor.bands(eye);
        ++frame;
      }
      uint64_t target = predictor.issue_cycle(eye, frame, band);
      when = uint64_t(int64_t(target) + int64_t(bench.random() % 3) - 1);
      if (when < env.cycle() + 100)
        when = env.cycle() + gap_min;
      else
        ++exact;
    }
    ++kinds[kind];
    uint32_t base = reg::eye(eye, 0);
    switch (kind) {
      case 0: {  // commit of random shadow registers
        // W_MIN near 1 turns part of a perspective warp to the border color
        uint32_t wmin = pick(bench.random) < 50 ? 0x1000u : 0xFF80u + uint32_t(bench.random() % 0x100);
        env.write(reg::kWMin, wmin);
        env.write(base + reg::kEyeCtrl, 1u | (pick(bench.random) < 50 ? 2u : 0u));
        env.write(base + reg::kLookahead, uint32_t(1 + bench.random() % 4));
        env.write(base + reg::kFlipLead, uint32_t(6400 + bench.random() % 20000));
        commit_at(when);
        break;
      }
      case 1: {  // flip, the low word well ahead
        buffer[eye] = (buffer[eye] + 1 + int(bench.random() % 2)) % 3;
        env.write(base + reg::kBufBaseLo, uint32_t(buffers[eye].base[buffer[eye]]));
        bench.write_at(base + reg::kBufBaseHi, uint32_t(buffers[eye].base[buffer[eye]] >> 32), std::max(when, env.cycle() + 2));
        break;
      }
      case 2: {  // mesh swap, the upper word at the chosen time
        mesh[eye] = 1 - mesh[eye];
        env.write(base + reg::kMeshBaseLo, uint32_t(meshes[eye][mesh[eye]]));
        bench.write_at(base + reg::kMeshBaseHi, uint32_t(meshes[eye][mesh[eye]] >> 32), std::max(when, env.cycle() + 2));
        break;
      }
      case 3:  // bit rate
      case 5: {  // refresh select
        if (kind == 3) bpp10[eye] = !bpp10[eye];
        else refresh[eye] = !refresh[eye];
        bench.write_at(base + reg::kLiveCtrl, (bpp10[eye] ? 1u : 0u) | (refresh[eye] ? 2u : 0u), when);
        break;
      }
      case 4:  // border color
        bench.write_at(base + reg::kBorderColor, uint32_t(bench.random()) & 0x3FFFFFFF, when);
        break;
      default: {  // border mode, committed at once
        env.write(base + reg::kEyeCtrl, 1u | (pick(bench.random) < 50 ? 2u : 0u));
        commit_at(when);
        break;
      }
    }
  }
  int frames_now[2] = {predictor.stats(0).frames_done, predictor.stats(1).frames_done};
  run_frames(env, predictor, both_eyes(), std::max(frames_now[0], frames_now[1]) + 2, bench.frame_cycles(0) * 6);
  predictor.final_checks(1);
  bench.check_counters(both_eyes());
  bench.check_integrity(both_eyes());
  bench.check_commits();
  if (env.aborted()) return;
  for (int eye = 0; eye < 2; ++eye) {
    uint32_t replaced = env.read(reg::eye(eye, reg::kFlipReplaced));
    if (replaced != predictor.flips_replaced(eye))
      TB_ERROR(env.cycle(), "reconfig: eye %d FLIP_REPLACED %u, predicted %llu", eye, replaced,
               (unsigned long long)predictor.flips_replaced(eye));
  }
  TB_INFO("reconfig: %d reconfigurations (%d commits of shadow registers, %d flips, %d mesh swaps, %d bit-rate, "
          "%d border-color, %d refresh, %d border-mode commits), %d at a rollover or band-issue cycle, "
          "%d and %d frames checked, %llu commits refused while pending",
          count, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5], kinds[6], exact,
          predictor.stats(0).frames_done, predictor.stats(1).frames_done,
          (unsigned long long)predictor.commit_errors());
}

// -----------------------------------------------------------------------------
// Full-size run for the performance targets
// -----------------------------------------------------------------------------
// Head motion for the full-size run. Each eye's warp starts between three
// quarters of max_degrees and max_degrees and turns by at most per_band from
// one band's pose to the next, staying within max_degrees. Shift and
// perspective drift by up to drift of their ranges per band. The path is drawn
// band by band in raster order, whichever band is asked for first, so a flip's
// early pose does not reorder it. A late pose is a newer sample of its band and
// a flip's first pose an earlier prediction of it, and each differs from the
// band's own pose by up to per_band.
struct HeadPath {
  double per_band = 0.0, drift = 0.0;
  int    bands_per_frame = 1;
  std::pair<int, int>   last{0, -1};
  std::array<double, 5> at{};  // degrees, shift x, shift y, p20, p21
  std::map<std::pair<int, int>, std::array<double, 5>> bands;

  vgm::Homography pose(const PosePlan& plan, const EyeSetup& setup, std::mt19937_64& random, int frame, int band,
                       bool resample) {
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    auto step = [&](double value, double limit, double size) {
      return std::clamp(value + size * unit(random), -limit, limit);
    };
    while (last < std::make_pair(frame, band)) {
      last = last.second + 1 == bands_per_frame ? std::make_pair(last.first + 1, 0)
                                                : std::make_pair(last.first, last.second + 1);
      if (bands.empty())
        at[0] = (unit(random) < 0.0 ? -1.0 : 1.0) * plan.max_degrees * (0.875 + 0.125 * unit(random));
      else
        at[0] = step(at[0], plan.max_degrees, per_band);
      at[1] = step(at[1], plan.max_shift, plan.max_shift * drift);
      at[2] = step(at[2], plan.max_shift, plan.max_shift * drift);
      at[3] = step(at[3], plan.max_perspective, plan.max_perspective * drift);
      at[4] = step(at[4], plan.max_perspective, plan.max_perspective * drift);
      bands[last] = at;
    }
    std::array<double, 5> sample = bands.at({frame, band});
    if (resample) sample[0] = step(sample[0], plan.max_degrees, per_band);

    return vgm::shifted_homography(sample[0], setup.src_width / 2.0, setup.src_height / 2.0, sample[3], sample[4],
                                   sample[1], sample[2]);
  }
};

TB_TEST(perf) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 2));
  int        lines     = context.lines > 0 ? context.lines : frames * bench.setup[0].v_active;
  int        late      = int(context.cases.number("late_every", 8));
  predictor.allow_copy_above = true;  // misses are counted against the target below

  reset_block(env, predictor);
  Buffers buffers[2];
  uint64_t buffer_bytes[2];
  for (int eye = 0; eye < 2; ++eye) {
    const EyeSetup& setup = bench.setup[eye];
    load_mesh(context, setup, setup.mesh_base, setup.mesh);
    std::string suffix = std::to_string(eye);
    buffers[eye] = load_buffers(bench, eye, {context.cases.text("content_a" + suffix, "zoneplate"),
                                             context.cases.text("content_b" + suffix, "ramp")}, 2.0);
    buffer_bytes[eye] = uint64_t(setup.src_pitch) * uint64_t((setup.src_height + 3) / 4) * 64;
  }
  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 1000)));

  // Poses on every band, every late_every-th band at the last cycle it can take.
  // Without max_degrees_per_band every pose is drawn afresh.
  HeadPath head[2];
  double   per_band = context.cases.real("max_degrees_per_band", 0.0);
  for (int eye = 0; eye < 2; ++eye) {
    PosePlan plan             = bench.pose_plan(eye);
    head[eye].per_band        = per_band;
    head[eye].drift           = context.cases.real("drift_per_band", plan.max_degrees > 0.0 ? per_band / plan.max_degrees : 0.0);
    head[eye].bands_per_frame = bench.setup[eye].v_active / vgm::kBandLines;
  }
  auto band_pose = [&](int eye, int frame, int band, bool resample) {
    if (per_band <= 0.0) return plan_homography(bench.pose_plan(eye), bench.setup[eye], bench.random);
    return head[eye].pose(bench.pose_plan(eye), bench.setup[eye], bench.random, frame, band, resample);
  };

  // The calibration poses are frame 0's first nine bands, on the head path too
  std::vector<vgm::Homography> first_poses[2];
  for (int eye = 0; eye < 2; ++eye)
    for (int band = 0; band < 9; ++band) first_poses[eye].push_back(band_pose(eye, 0, band, false));
  calibrate(env, predictor, both_eyes(), first_poses, bench.seq);
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = frames;
  feeder.make       = [&](int eye, int frame, int band) { return band_pose(eye, frame, band, false); };
  feeder.attach(both_eyes());

  // Flips still standing, with the pose sent for the flip band after the
  // FLIP_STATUS read, the first pose stored for the flip band or later, the
  // next one, which restarts the flip trace, and the fills of the new buffer
  struct FlipRecord {
    int                 eye;
    std::pair<int, int> band;
    uint64_t            base, armed, status_read;
    uint64_t            issue;
    uint64_t            pose_due = 0;
    bool                held     = false;  // pose held to the rollover
    PoseXferPtr         pose;
    uint64_t            first_pose = 0, restart = 0;
    uint64_t            fills_before_pose = 0, fills_first = 0, fills_restart = 0;
    uint64_t            last_first_fill = 0;
    // Flip statistics port, up to the restarting pose and after it
    struct Counts {
      uint64_t segments = 0, lines = 0, runs = 0, probes = 0, waits = 0, fills = 0, drops = 0;
      uint64_t last_line = 0;
    } counts[2];
  };
  std::list<FlipRecord> flip_records;

  // Rotation of every stored pose from its coefficients, h10 against h00
  double turn_low[2] = {1e9, 1e9}, turn_high[2] = {-1e9, -1e9};
  std::map<std::tuple<int, int, int>, uint64_t> late_pose;
  auto forward = env.pose.on_accept;
  env.pose.on_accept = [&](const PoseXfer& xfer, uint64_t cycle) {
    predictor.advance(xfer.eye, cycle);
    auto [frame, band] = predictor.next_band(xfer.eye);
    uint64_t issue = predictor.issue_cycle(xfer.eye, frame, band);
    if (xfer.band % late == late - 1 && cycle + 1 == predictor.issue_cycle(xfer.eye, frame, xfer.band))
      late_pose[{xfer.eye, frame, xfer.band}] = cycle;
    bool taken = xfer.band > band || (xfer.band == band && issue != cycle);
    if (taken) {
      double degrees = std::atan2(std::ldexp(double(xfer.coeff[3]), -28), std::ldexp(double(xfer.coeff[0]), -28)) *
                       180.0 / 3.14159265358979323846;
      turn_low[xfer.eye]  = std::min(turn_low[xfer.eye], degrees);
      turn_high[xfer.eye] = std::max(turn_high[xfer.eye], degrees);
    }
    for (FlipRecord& flip : flip_records) {
      if (!taken || flip.eye != xfer.eye || cycle <= flip.armed || cycle >= flip.issue ||
          std::make_pair(frame, int(xfer.band)) < flip.band)
        continue;
      if (!flip.first_pose)
        flip.first_pose = cycle;
      else if (!flip.restart)
        flip.restart = cycle;
    }
    forward(xfer, cycle);
  };
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    for (int eye = 0; eye < 2; ++eye) {
      predictor.advance(eye, info.cycle);
      auto [frame, band] = predictor.next_band(eye);
      if (band % late == late - 1 && predictor.issue_cycle(eye, frame, band) == info.cycle + 2)
        env.pose.queue(make_pose(eye, band, ++bench.seq[eye], band_pose(eye, frame, band, true), info.cycle + 1));
    }
  });

  // The flip band's pose, computed for the new buffer from the head path,
  // flip_pose_delay cycles after the FLIP_STATUS read. It is queued only when
  // due, because the pose port's queue would hold every later pose behind it.
  // A flip band in the next frame can take no pose before that frame's
  // rollover, since the pose would target a band below the next one to issue
  // and be rejected, so that pose is held to the cycle after the rollover.
  uint64_t flip_pose_delay = uint64_t(context.cases.number("flip_pose_delay", 0));
  auto     send_flip_pose  = [&](FlipRecord& flip, uint64_t cycle) {
    flip.pose = env.pose.queue(make_pose(flip.eye, flip.band.second, ++bench.seq[flip.eye],
                                         band_pose(flip.eye, flip.band.first, flip.band.second, true), cycle));
  };
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    for (FlipRecord& flip : flip_records)
      if (!flip.pose && info.cycle + 1 >= flip.pose_due) send_flip_pose(flip, info.cycle + 1);
  });

  // One flip per frame per eye at a random time. A run cut short by its line
  // count arms the first flip of each eye at the slot of short_flip_line, so
  // that a flip band falls inside it.
  std::vector<std::tuple<uint64_t, int>> arms;
  int short_flip_line = context.lines > 0 ? int(context.cases.number("short_flip_line", -1)) : -1;
  for (int frame = 0; frame < frames; ++frame)
    for (int eye = 0; eye < 2; ++eye) {
      uint64_t low  = std::max(env.cycle() + 100, predictor.rollover_cycle(eye, frame) + 100);
      uint64_t high = predictor.rollover_cycle(eye, frame + 1) - 100;
      uint64_t when = low + bench.random() % (high - low);
      if (frame == 0 && short_flip_line >= 0)
        when = std::max(env.cycle() + 100, predictor.slot_cycle(eye, 0, short_flip_line));
      arms.push_back({when, eye});
    }
  std::sort(arms.begin(), arms.end());

  // Clocks per pair at the cache input, probes, read IDs, fill slots and
  // data-stage cycles from the statistics port
  uint64_t offered[2] = {}, taken[2] = {}, probes[2] = {}, slot_waits[2] = {}, data_cycles[2] = {};
  uint32_t rid_peak[2] = {}, slot_peak[2] = {};
  uint64_t data_window[2] = {}, data_window_peak[2] = {};
  uint64_t slot_phase[2]  = {predictor.slot_cycle(0, 0, 0), predictor.slot_cycle(1, 0, 0)};
  bool     stats_port = false, probe_port = false, rid_port = false, slot_port = false, data_port = false;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    stats_port = pins.stats.available;
    probe_port = pins.stats.probes_available;
    rid_port   = pins.stats.read_ids_available;
    slot_port  = pins.stats.slots_available;
    data_port  = pins.stats.data_available;
    if (info.in_reset) return;
    for (int eye = 0; eye < 2; ++eye) {
      offered[eye] += pins.stats.pair_offered[eye] && !pins.stats.lb_blocked[eye];
      taken[eye] += pins.stats.pair_taken[eye];
      probes[eye] += pins.stats.probe_tiles[eye];
      rid_peak[eye]  = std::max(rid_peak[eye], pins.stats.rid_busy[eye]);
      slot_peak[eye] = std::max(slot_peak[eye], pins.stats.slot_busy[eye]);
      slot_waits[eye] += pins.stats.slot_wait[eye];
      data_cycles[eye] += pins.stats.data_cycle[eye];

      // Line times in phase with the eye's encode slots
      uint64_t h_total = uint64_t(bench.setup[eye].h_total);
      data_window[eye] += pins.stats.data_cycle[eye];
      if ((info.cycle + 1) % h_total == slot_phase[eye] % h_total) {
        data_window_peak[eye] = std::max(data_window_peak[eye], data_window[eye]);
        data_window[eye]      = 0;
      }
    }
  });

  // Refetches seen on the read channel: a fill AR for a tile while an earlier
  // fill AR of that tile for the same eye has not had its last R beat. An AR
  // in the cycle of that last beat counts, because the cache issued it while
  // the earlier fill was still outstanding.
  std::map<uint64_t, int> open_tiles[2];
  uint64_t fill_tile[2][kIdRead + 1] = {};
  uint64_t refetches[2]     = {};
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (info.in_reset) return;
    const AxiReadPins& axi = pins.axi;
    bool ar = axi.arvalid && axi.arready && !(axi.arid & kIdMesh);
    bool r  = axi.rvalid && axi.rready && axi.rlast && !(axi.rid & kIdMesh);
    int  ar_eye = id_eye(axi.arid);
    uint64_t tile = axi.araddr & ~uint64_t(63);
    if (ar) {
      auto open = open_tiles[ar_eye].find(tile);
      refetches[ar_eye] += open != open_tiles[ar_eye].end();

      // Fills of a new buffer before the flip band issues are the flip prefetch
      for (FlipRecord& flip : flip_records) {
        if (flip.eye != ar_eye || tile < flip.base || tile >= flip.base + buffer_bytes[ar_eye] ||
            info.cycle >= flip.issue)
          continue;
        if (!flip.first_pose) {
          ++flip.fills_before_pose;
        } else if (!flip.restart) {
          ++flip.fills_first;
          flip.last_first_fill = info.cycle;
        } else {
          ++flip.fills_restart;
        }
      }
    }
    if (r) {
      int  eye  = id_eye(axi.rid);
      auto open = open_tiles[eye].find(fill_tile[eye][axi.rid & kIdRead]);
      if (open != open_tiles[eye].end() && --open->second == 0) open_tiles[eye].erase(open);
    }
    if (ar) {
      ++open_tiles[ar_eye][tile];
      fill_tile[ar_eye][axi.arid & kIdRead] = tile;
    }
  });

  // Flip statistics from the flip's first pose to its band issue
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (info.in_reset || !pins.stats.flip_available) return;
    for (FlipRecord& flip : flip_records) {
      if (!flip.first_pose || info.cycle >= flip.issue) continue;
      FlipStats             bits(pins.stats.flip[flip.eye]);
      FlipRecord::Counts&   counts = flip.counts[flip.restart && info.cycle >= flip.restart];
      counts.segments += bits.segment;
      counts.lines += bits.line_done;
      counts.runs += bits.run_start;
      counts.probes += bits.probe;
      counts.waits += bits.probe_wait;
      counts.fills += bits.probe_fill;
      counts.drops += bits.limit_drop;
      if (bits.line_done) counts.last_line = info.cycle;
    }
  });

  uint64_t band0 = predictor.issue_cycle(0, 0, 0);
  env.run_until([&] { return env.cycle() >= band0; }, band0 + 1000, "band 0 of the full-size run");
  AxiMemStats from = env.axi.stats();
  uint64_t chunks = uint64_t(lines) * 4;
  int      current[2] = {0, 0};
  for (const auto& [cycle, eye] : arms) {
    if (predictor.stats(0).chunks >= chunks) break;
    env.run_until([&] { return env.cycle() >= cycle || predictor.stats(0).chunks >= chunks; },
                  bench.frame_cycles(0) * 3, "flip time");
    if (predictor.stats(0).chunks >= chunks) break;

    // A replacing flip arms the same new buffer again, which keeps the new
    // buffer apart from the one in use
    predictor.advance(eye, env.cycle());
    if (predictor.flip_pending(eye)) {
      for (auto it = flip_records.rbegin(); it != flip_records.rend(); ++it)
        if (it->eye == eye) {
          flip_records.erase(std::next(it).base());
          break;
        }
    } else {
      current[eye] = 1 - current[eye];
    }

    uint64_t armed = 0, status_read = 0;
    uint64_t base   = buffers[eye].base[current[eye]];
    auto     target = arm_flip(bench, eye, base, &armed, &status_read);
    if (target.first < 0) return;
    FlipRecord flip{eye, target, base, armed, status_read, predictor.issue_cycle(eye, target.first, target.second)};
    flip.pose_due = status_read + flip_pose_delay;
    predictor.advance(eye, env.cycle());
    if (target.first > predictor.next_band(eye).first) {
      flip.held     = true;
      flip.pose_due = std::max(flip.pose_due, predictor.rollover_cycle(eye, target.first) + 1);
    }
    flip_records.push_back(flip);
    if (flip_records.back().pose_due <= env.cycle()) send_flip_pose(flip_records.back(), env.cycle());
    TB_INFO("perf: eye %d flips to buffer %d at band %d of frame %d%s", eye, current[eye], target.second,
            target.first, flip.held ? ", its pose held to the rollover" : "");
  }
  env.run_until([&] { return predictor.stats(0).chunks >= chunks && predictor.stats(1).chunks >= chunks; },
                bench.frame_cycles(0) * uint64_t(frames + 2), "lines of the full-size run");
  bench.check_integrity(both_eyes());
  if (env.aborted()) return;
  uint32_t missed_register[2], lookahead[2], rejects[2];
  for (int eye = 0; eye < 2; ++eye) {
    missed_register[eye] = env.read(reg::eye(eye, reg::kMissedLines));
    lookahead[eye]       = env.read(reg::eye(eye, reg::kLookahead)) & 0xF;
    rejects[eye]         = env.read(reg::eye(eye, reg::kPoseRejects));
  }

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  // A figure that cannot be measured is printed as such and fails the run.
  const AxiMemStats& memory = env.axi.stats();
  double cycles = double(std::max<uint64_t>(1, memory.cycles - from.cycles));
  TB_INFO("perf memory: %.0f cycles mean from AR to last beat, %.3f R beats per cycle for both eyes, "
          "peak bursts outstanding %zu",
          memory.bursts_done ? double(memory.burst_cycles) / double(memory.bursts_done) : 0.0,
          double(memory.beats - from.beats) / cycles, memory.max_outstanding);
  auto figure = [&](int eye, const char* name, bool measured, const std::string& value, const char* target, bool met) {
    const char* verdict = !measured ? "FAIL" : !target[0] ? "" : met ? "met" : "FAIL";
    TB_INFO("perf eye %d  %-48s %-30s %-16s %s", eye, name, measured ? value.c_str() : "not measured", target,
            verdict);
    if (!measured)
      TB_ERROR(env.cycle(), "perf: eye %d %s not measured", eye, name);
    else if (target[0] && !met)
      TB_ERROR(env.cycle(), "perf: eye %d %s %s, target %s", eye, name, value.c_str(), target);
  };
  auto text = [](const char* format, auto... values) {
    char buffer[128];
    std::snprintf(buffer, sizeof(buffer), format, values...);
    return std::string(buffer);
  };
  // Raster start and band 0 against the cache's line report, every missed
  // line, the poses' rotation and the rejected poses
  for (int eye = 0; eye < 2; ++eye) {
    const PredictorStats& stats = predictor.stats(eye);
    TB_INFO("perf eye %d  rollover %llu, band 0 issue %llu, line 0 slot %llu", eye,
            (unsigned long long)predictor.rollover_cycle(eye, 0), (unsigned long long)predictor.issue_cycle(eye, 0, 0),
            (unsigned long long)predictor.slot_cycle(eye, 0, 0));
    std::string missed;
    for (const auto& [frame, line] : stats.copy_above) missed += " " + std::to_string(frame) + ":" + std::to_string(line);
    TB_INFO("perf eye %d  missed lines (frame:line):%s", eye, missed.empty() ? " none" : missed.c_str());
    TB_INFO("perf eye %d  stored poses turn the warp by %.4f to %.4f degrees, POSE_REJECTS %u", eye, turn_low[eye],
            turn_high[eye], rejects[eye]);
    if (rejects[eye] != predictor.pose_rejects(eye))
      TB_ERROR(env.cycle(), "perf: eye %d POSE_REJECTS %u, expected %llu", eye, rejects[eye],
               (unsigned long long)predictor.pose_rejects(eye));
  }

  TB_INFO("perf eye    %-48s %-30s %-16s %s", "figure", "result", "target", "verdict");
  for (int eye = 0; eye < 2; ++eye) {
    const PredictorStats& stats   = predictor.stats(eye);
    uint64_t              h_total = uint64_t(bench.setup[eye].h_total);
    uint64_t delivered = stats.chunks / 4;
    double   per_line  = 1.0 / double(std::max<uint64_t>(1, delivered));

    // Missed lines on the stream and in MISSED_LINES
    figure(eye, "lines delivered", delivered > 0, text("%llu", (unsigned long long)delivered), "", true);
    figure(eye, "missed lines", delivered > 0,
           text("%llu (MISSED_LINES %u)", (unsigned long long)stats.copy_above_lines, missed_register[eye]), "none",
           stats.copy_above_lines == 0 && missed_register[eye] == 0);

    // Cache input, cache resources and memory traffic
    double per_pair = taken[eye] ? double(offered[eye]) / double(taken[eye]) : 0.0;
    figure(eye, "clocks per pair in the cache", stats_port && taken[eye] > 0, text("%.3f", per_pair), "at most 1.15",
           per_pair <= 1.15);
    figure(eye, "fills per line", delivered > 0, text("%.1f", double(memory.fills[eye]) * per_line), "", true);
    figure(eye, "prefetch probes per line", probe_port && delivered > 0,
           text("%.1f", double(probes[eye]) * per_line), "", true);
    TB_INFO("perf eye %d  peak fills outstanding on AXI %zu, a lower bound of read IDs in use", eye,
            memory.max_fills[eye]);
    figure(eye, "peak read IDs in use", rid_port, text("%u of 128", rid_peak[eye]), "", true);
    figure(eye, "peak fill slots in use", slot_port, text("%u of 320", slot_peak[eye]), "", true);
    figure(eye, "cycles waiting for a slot with read IDs free", slot_port,
           text("%llu", (unsigned long long)slot_waits[eye]), "", true);
    TB_INFO("perf eye %d  refetches counted by the memory model %llu", eye,
            (unsigned long long)memory.repeated_fills[eye]);
    figure(eye, "refetches of a tile with its fill outstanding", true,
           text("%llu", (unsigned long long)refetches[eye]), "", true);
    figure(eye, "data-stage cycles per line, mean and peak", data_port && delivered > 0,
           text("%.1f, %llu in a line time", double(data_cycles[eye]) * per_line,
                (unsigned long long)data_window_peak[eye]),
           "", true);
    figure(eye, "read-port utilization (R beats per cycle)", true,
           text("%.3f", double(memory.eye_beats[eye] - from.eye_beats[eye]) / cycles), "", true);

    // Flip pose delay and warm-up, over flips whose band's first L + 1 lines
    // were delivered. The warm-up runs from the first pose to the last fill of
    // the new buffer before the pose that restarts the flip trace, or before
    // the band issue if none does.
    int      flips = 0, held = 0, missed_flips = 0, missed_flip_lines = 0, unwarmed = 0;
    double   longest = 0.0;
    uint64_t pose_lag = 0, early_fills = 0;
    bool     lag_measured = true;
    for (const FlipRecord& flip : flip_records) {
      if (flip.eye != eye) continue;
      int first = flip.band.second * vgm::kBandLines, count = int(lookahead[eye]) + 1;
      if (!stats.line_done.count({flip.band.first, first + count - 1})) continue;
      bool     stored = flip.pose && flip.pose->done && flip.first_pose == flip.pose->accept_cycle;
      uint64_t lag    = stored ? flip.pose->accept_cycle - flip.status_read : 0;
      uint64_t slot       = predictor.slot_cycle(eye, flip.band.first, first);
      double   lead_left  = flip.first_pose ? double(int64_t(slot) - int64_t(flip.first_pose)) / double(h_total) : 0.0;
      double   warm       = double(flip.last_first_fill - flip.first_pose) / double(h_total);
      int      band_missed = 0, head_missed = 0;
      for (const auto& [frame, line] : stats.copy_above)
        if (frame == flip.band.first && line >= first && line < first + vgm::kBandLines) {
          ++band_missed;
          head_missed += line < first + count;
        }
      TB_INFO("perf eye %d flip band %d of frame %d: pose %s %llu cycles after the FLIP_STATUS read%s, %llu after arming; "
              "%llu new-buffer fills before it, %llu up to %s (last %.1f lines after the pose), %llu after it; "
              "%.1f lines from the pose to line %d; %d of the band's lines missed, %d of the first %d",
              eye, flip.band.second, flip.band.first, stored ? "stored" : "NOT stored", (unsigned long long)lag,
              flip.held ? " (held to the rollover)" : "",
              (unsigned long long)(flip.first_pose ? flip.first_pose - flip.armed : 0),
              (unsigned long long)flip.fills_before_pose, (unsigned long long)flip.fills_first,
              flip.restart ? "the restarting pose" : "the band issue", flip.fills_first ? warm : 0.0,
              (unsigned long long)flip.fills_restart, lead_left, first, band_missed, head_missed, count);
      for (int part = 0; part < 2; ++part) {
        const FlipRecord::Counts& counts = flip.counts[part];
        uint64_t from_cycle = part ? flip.restart : flip.first_pose;
        if (part && !flip.restart) continue;
        TB_INFO("perf eye %d flip band %d of frame %d, %s: %llu flip segments, %llu lines (last %.1f lines after it), "
                "%llu runs; %llu flip probes taken, %llu cycles offered and not taken; %llu flip-probe lines, "
                "%llu tiles dropped at the pin limit",
                eye, flip.band.second, flip.band.first, part ? "from the restarting pose" : "from the first pose",
                (unsigned long long)counts.segments, (unsigned long long)counts.lines,
                counts.lines ? double(counts.last_line - from_cycle) / double(h_total) : 0.0,
                (unsigned long long)counts.runs, (unsigned long long)counts.probes, (unsigned long long)counts.waits,
                (unsigned long long)counts.fills, (unsigned long long)counts.drops);
      }
      if (!stored) {
        TB_ERROR(env.cycle(), "perf: eye %d flip band %d of frame %d: its pose was not stored", eye, flip.band.second,
                 flip.band.first);
        lag_measured = false;
      }
      if (flip.held)
        ++held;
      else
        pose_lag = std::max(pose_lag, lag);
      if (flip.fills_first)
        longest = std::max(longest, warm);
      else
        ++unwarmed;
      early_fills += flip.fills_before_pose;
      missed_flips += head_missed > 0;
      missed_flip_lines += band_missed;
      ++flips;
    }
    // A pose held to the rollover cannot meet the rule and is listed above
    figure(eye, "flip pose after FLIP_STATUS read, longest", flips > held && lag_measured,
           text("%llu cycles over %d flips", (unsigned long long)pose_lag, flips - held),
           text("at most %llu", (unsigned long long)h_total).c_str(), pose_lag <= h_total);
    figure(eye, "new-buffer fills before the flip's pose", flips > 0, text("%llu", (unsigned long long)early_fills),
           "none", early_fills == 0);
    figure(eye, "longest flip warm-up in lines", flips > 0 && unwarmed == 0,
           text("%.1f over %d flips", longest, flips), "", true);
    figure(eye, "flip bands missing a line of the first L + 1", flips > 0,
           text("%d of %d (L = %u)", missed_flips, flips, lookahead[eye]), "none", missed_flips == 0);
    figure(eye, "missed lines of the flip bands", flips > 0, text("%d over %d flips", missed_flip_lines, flips), "none",
           missed_flip_lines == 0);

    // Latest pose a band can take, to the last chunk of the band's first line,
    // over coded lines only because a copy-above line uses no homography
    std::set<std::pair<int, int>> copied(stats.copy_above.begin(), stats.copy_above.end());
    uint64_t worst = 0;
    int      measured = 0;
    for (const auto& [key, accepted] : late_pose) {
      if (std::get<0>(key) != eye) continue;
      std::pair<int, int> line = {std::get<1>(key), std::get<2>(key) * vgm::kBandLines};
      auto                done = stats.line_done.find(line);
      if (done == stats.line_done.end() || copied.count(line)) continue;
      worst = std::max(worst, done->second - accepted);
      ++measured;
    }
    figure(eye, "commit to last chunk of the band's first line", measured > 0,
           text("%llu cycles over %d lines", (unsigned long long)worst, measured), "at most 5,000", worst <= 5000);
  }
  bench.report_memory();
}

}  // namespace tb
