// =============================================================================
// tb_tests_restart.cpp : eye stopped and enabled again
// =============================================================================
#include <map>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

// Coded and copy-above lines of each frame on one stream, and the cycles from
// each coded line's slot to its first beat
struct LineLog {
  struct Frame {
    int coded = 0, copied = 0;
  };
  std::map<int, Frame> frames;
  std::map<uint64_t, int> delays;  // slot to first beat of slice 0, lines with that delay
  int frame = -1;
};

// -----------------------------------------------------------------------------
// Eye 0 stopped and started again, once after its stop and once while it stops
// -----------------------------------------------------------------------------
// The first disabling COMMIT is taken at the rollover after frame stop_blanking
// and the eye is enabled again restart_delay cycles after its stop. The second
// is taken after frame stop_stopping, and the eye is enabled again
// stopping_delay cycles after that rollover, before its stop, so it stops all
// the same and starts in the cycle after the stop. Poses follow every band.
// With eyes 2 eye 1 runs throughout.
//
// A nonzero window_degrees aims that COMMIT at a cycle and sends a pose for
// band 0 of the next frame in the cycle after it, and none in band 0's own
// window. The eye sees ENABLE high from the cycle after the COMMIT, so its
// table is emptied and its sequence number marked absent there, and the pose
// is stored for band 0 of the restarted frame. The pose's number goes back by
// 0x4000, so it is also rejected as stale if the number is still present.
void run_restart(TestContext& context) {
  Bench           bench(context);
  Env&            env       = bench.env;
  Predictor&      predictor = bench.predictor;
  const CaseFile& cases     = context.cases;
  int             frames    = int(cases.number("frames", 8));
  bool            pair      = cases.number("eyes", 1) == 2;
  int             blanking  = int(cases.number("stop_blanking", 1));
  int             stopping  = int(cases.number("stop_stopping", 3));
  uint64_t        delay     = uint64_t(cases.number("restart_delay", 300));
  uint64_t        early     = uint64_t(cases.number("stopping_delay", 200));
  double          window    = cases.real("window_degrees", 0.0);
  std::vector<int> eyes     = pair ? both_eyes() : std::vector<int>{0};
  uint32_t        border    = bench.setup[0].border_mode ? 2u : 0u;
  vgm::Homography turn      = vgm::rotation_homography(window, bench.setup[0].src_width / 2.0,
                                                       bench.setup[0].src_height / 2.0);
  uint64_t        window_chunks = 0, window_differ = 0;

  reset_block(env, predictor);
  for (int eye : eyes) bench.load(eye);
  if (pair)
    bench.start_together();
  else
    bench.start({0}, 0);
  if (env.aborted()) return;
  if (predictor.bands(0) < 2) TB_ERROR(env.cycle(), "restart: the case needs two bands per frame or more");

  PoseFeeder feeder(bench);
  feeder.fraction = 1.0;
  feeder.attach(eyes);

  // Lines per frame on each stream
  LineLog logs[2];
  for (int eye : eyes) {
    auto forward = env.sink(eye).on_chunk;
    env.sink(eye).on_chunk = [&, forward, eye](const Chunk& chunk) {
      LineLog& log = logs[eye];
      if (chunk.user.start_of_frame) ++log.frame;
      uint64_t before = predictor.stats(eye).mismatched;
      forward(chunk);
      if (window != 0.0 && eye == 0 && log.frame == stopping + 1 && chunk.user.line < vgm::kBandLines) {
        ++window_chunks;
        window_differ += predictor.stats(eye).mismatched - before;
      }
      if (chunk.user.slice != 0) return;
      if (chunk.user.copy_above) {
        ++log.frames[log.frame].copied;
        return;
      }
      ++log.frames[log.frame].coded;
      uint64_t slot = predictor.slot_cycle(eye, log.frame, chunk.user.line);
      ++log.delays[chunk.first_cycle - slot];
    };
  }

  // Disabling COMMIT once band 0 of the frame has issued, so that the eye
  // takes it at the frame's last band and stops after the frame
  auto disable = [&](int frame) {
    uint64_t after = predictor.issue_cycle(0, frame, 0) + 100;
    env.run_until([&] { return env.cycle() >= after; }, bench.frame_cycles(0) * 4, "band 0 of the stopping frame");
    env.write(reg::eye(0, reg::kEyeCtrl), border);
    commit(env, predictor);
    env.run_until(
        [&] {
          predictor.advance(0, env.cycle());
          return predictor.stopping(0);
        },
        bench.frame_cycles(0) * 2, "the disabling rollover");
    feeder.running[0] = false;
    if (env.aborted()) return false;
    if (predictor.next_band(0) != std::make_pair(frame + 1, 0))
      TB_ERROR(env.cycle(), "restart: eye 0 stops before frame %d, expected before frame %d",
               predictor.next_band(0).first, frame + 1);
    TB_INFO("restart: eye 0 takes ENABLE clear at %llu and stops at %llu after frame %d",
            (unsigned long long)predictor.rollover_cycle(0, frame + 1), (unsigned long long)predictor.stop_cycle(0),
            frame);
    return true;
  };

  auto enable = [&](uint64_t at) {
    env.run_until([&] { return env.cycle() >= at; }, bench.frame_cycles(0) * 2, "the restart point");
    env.write(reg::eye(0, reg::kEyeCtrl), 1u | border);
    AxiLiteOpPtr op = commit(env, predictor);
    return op->accept_cycle;
  };

  auto resume = [&](int frame) {
    env.run_until(
        [&] {
          predictor.advance(0, env.cycle());
          return !predictor.stopping(0);
        },
        bench.frame_cycles(0) * 2, "the restart");
    if (env.aborted()) return false;
    feeder.next[0]    = predictor.next_band(0);
    feeder.running[0] = true;
    if (predictor.next_band(0) != std::make_pair(frame + 1, 0))
      TB_ERROR(env.cycle(), "restart: eye 0 starts again with frame %d, expected frame %d",
               predictor.next_band(0).first, frame + 1);
    return true;
  };

  // Restart in blanking, after the stop
  if (!disable(blanking)) return;
  uint64_t stop         = predictor.stop_cycle(0);
  uint64_t commit_cycle = enable(stop + delay);
  if (!resume(blanking)) return;
  TB_INFO("restart: enabled again at %llu, %llu cycles after the stop; frame %d starts at %llu",
          (unsigned long long)commit_cycle, (unsigned long long)(commit_cycle - stop), blanking + 1,
          (unsigned long long)predictor.rollover_cycle(0, blanking + 1));
  if (commit_cycle <= stop) TB_ERROR(env.cycle(), "restart: the first restart came before the stop");

  // Restart while stopping, between the disabling rollover and the stop
  if (stopping > blanking) {
    if (!disable(stopping)) return;
    uint64_t rollover = predictor.rollover_cycle(0, stopping + 1);
    stop              = predictor.stop_cycle(0);

    // Aimed COMMIT, a transfer in its cycle and the pose in the next
    PoseXferPtr in_commit, early_pose;
    if (window == 0.0) {
      commit_cycle = enable(rollover + early);
    } else {
      vgm::Homography kept;
      if (!predictor.selected(0, stopping, predictor.bands(0) - 1, &kept) || kept == turn)
        TB_ERROR(env.cycle(), "restart: the pose before the stop equals the homography that band 0 of frame %d "
                 "keeps without it, so the case proves nothing", stopping + 1);
      if (predictor.commit_pending()) TB_ERROR(env.cycle(), "restart: a commit is pending before the enabling COMMIT");

      // The transfer in the COMMIT's cycle names a band out of range, so it
      // counts a reject unless it is dropped
      uint64_t target  = rollover + early;
      uint64_t dropped = predictor.poses_dropped(0);
      env.write(reg::eye(0, reg::kEyeCtrl), 1u | border);
      in_commit    = env.pose.queue(make_pose(0, predictor.bands(0), ++bench.seq[0], turn, target));
      bench.seq[0] = uint16_t(bench.seq[0] - 0x4000);
      early_pose   = env.pose.queue(make_pose(0, 0, ++bench.seq[0], turn, target + 1));
      bool         on_time = false;
      AxiLiteOpPtr op      = bench.write_at(reg::kCtrl, 1, target, &on_time);
      commit_cycle         = op->accept_cycle;
      if (op->done && op->resp != predictor.commit_response(commit_cycle))
        TB_ERROR(env.cycle(), "restart: COMMIT taken at %llu answered %u, expected %d",
                 (unsigned long long)commit_cycle, op->resp, predictor.commit_response(commit_cycle));
      env.run_until([&] { return early_pose->done; }, stop > env.cycle() ? stop - env.cycle() : 1,
                    "the pose before the stop");
      if (env.aborted()) return;
      TB_INFO("restart: COMMIT taken at %llu, transfer for band %d taken at %llu, pose for band 0 of frame %d "
              "taken at %llu, %llu cycles before the stop", (unsigned long long)commit_cycle, predictor.bands(0),
              (unsigned long long)in_commit->accept_cycle, stopping + 1, (unsigned long long)early_pose->accept_cycle,
              (unsigned long long)(stop - early_pose->accept_cycle));
      if (!on_time)
        TB_ERROR(env.cycle(), "restart: COMMIT meant for %llu taken at %llu", (unsigned long long)target,
                 (unsigned long long)commit_cycle);
      if (in_commit->accept_cycle != commit_cycle || early_pose->accept_cycle != commit_cycle + 1)
        TB_ERROR(env.cycle(), "restart: transfers taken at %llu and %llu, expected the COMMIT's cycle %llu and the "
                 "next", (unsigned long long)in_commit->accept_cycle, (unsigned long long)early_pose->accept_cycle,
                 (unsigned long long)commit_cycle);
      if (predictor.poses_dropped(0) != dropped + 1)
        TB_ERROR(env.cycle(), "restart: the model dropped %llu transfers around the COMMIT, expected 1",
                 (unsigned long long)(predictor.poses_dropped(0) - dropped));
    }
    if (commit_cycle > stop)
      TB_ERROR(env.cycle(), "restart: the second COMMIT was taken at %llu, after the stop at %llu",
               (unsigned long long)commit_cycle, (unsigned long long)stop);

    if (!resume(stopping)) return;
    if (early_pose) feeder.next[0] = {stopping + 1, 1};
    uint64_t start = predictor.rollover_cycle(0, stopping + 1);
    TB_INFO("restart: enabled again at %llu, %llu cycles before the stop at %llu; frame %d starts at %llu",
            (unsigned long long)commit_cycle, (unsigned long long)(stop - commit_cycle), (unsigned long long)stop,
            stopping + 1, (unsigned long long)start);
    if (start != stop + 1)
      TB_ERROR(env.cycle(), "restart: frame %d starts at %llu, expected the cycle after the stop at %llu",
               stopping + 1, (unsigned long long)start, (unsigned long long)stop);
  }

  // Every frame against the model, then counters, epochs and frame registers
  run_frames(env, predictor, eyes, frames, bench.frame_cycles(0) * uint64_t(frames + 4));
  predictor.final_checks(frames);
  bench.check_counters(eyes);

  // Band 0 of the restarted frame against the model, which selects the pose
  // sent before the stop
  if (window != 0.0 && stopping > blanking) {
    vgm::Homography used;
    TB_INFO("restart: %llu of %llu chunks of band 0 of frame %d differ from the model", (unsigned long long)window_differ,
            (unsigned long long)window_chunks, stopping + 1);
    if (!predictor.selected(0, stopping + 1, 0, &used) || !(used == turn))
      TB_ERROR(env.cycle(), "restart: the model did not select the pose sent before the stop for band 0 of frame %d",
               stopping + 1);
    if (window_chunks == 0 || window_differ != 0)
      TB_ERROR(env.cycle(), "restart: %llu of %llu chunks of band 0 of frame %d differ from the model, which "
               "uses the pose sent before the stop (%.0f degrees)", (unsigned long long)window_differ,
               (unsigned long long)window_chunks, stopping + 1, window);
  }
  bench.check_integrity(eyes);
  bench.check_commits();
  check_frame_registers(bench, true);

  for (int eye : eyes) {
    for (const auto& [frame, lines] : logs[eye].frames)
      TB_INFO("restart: eye %d frame %d, %d coded and %d copy-above lines", eye, frame, lines.coded,
              lines.copied);
    // A raster started a cycle early or late shifts every later line
    std::string delays;
    for (const auto& [cycles, lines] : logs[eye].delays)
      delays += " " + std::to_string(cycles) + " (" + std::to_string(lines) + " lines)";
    TB_INFO("restart: eye %d slot to first beat:%s", eye, delays.c_str());
    if (logs[eye].delays.size() != 1)
      TB_ERROR(env.cycle(), "restart: eye %d coded lines reach the stream at %zu different delays from "
               "their slots", eye, logs[eye].delays.size());
  }
}

}  // namespace

TB_TEST(restart_lone_eye) { run_restart(context); }
TB_TEST(restart_lone_eye_pair) { run_restart(context); }
TB_TEST(restart_lone_eye_four_bands) { run_restart(context); }
TB_TEST(restart_window_pose) { run_restart(context); }

}  // namespace tb
