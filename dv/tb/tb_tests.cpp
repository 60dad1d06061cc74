// =============================================================================
// tb_tests.cpp : top-level tests at programmed timing
// =============================================================================
#include <algorithm>
#include <random>

#include "tb_bench.h"

namespace tb {

// -----------------------------------------------------------------------------
// End to end, both eyes, both rates, new poses per band
// -----------------------------------------------------------------------------
TB_TEST(e2e) {
  Bench bench(context);
  Env&  env    = bench.env;
  int   frames = int(context.cases.number("frames", 3));

  reset_block(env, bench.predictor);
  bench.load(0);
  bench.load(1);
  bench.start({0, 1}, uint64_t(context.cases.number("stagger", 3000)));

  bench.queue_poses(frames);

  // Swap the rates of both eyes in the middle of a frame
  int switch_frame = int(context.cases.number("bpp_switch_frame", 1));
  for (int eye = 0; eye < 2 && switch_frame >= 0; ++eye) {
    uint64_t middle = bench.predictor.issue_cycle(eye, switch_frame, 7) + 100;
    env.axil.queue_write(reg::eye(eye, reg::kLiveCtrl), bench.setup[eye].bpp10 ? 0u : 1u, 0xF, 0, middle);
  }

  run_frames(env, bench.predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  bench.predictor.final_checks(frames);
  bench.check_counters({0, 1});
  bench.report_memory();

  check_frame_registers(bench, false);
}

// -----------------------------------------------------------------------------
// Frame counter and CRC after one frame of each eye
// -----------------------------------------------------------------------------
TB_TEST(frame_crc) {
  Bench bench(context);
  Env&  env    = bench.env;
  int   frames = int(context.cases.number("frames", 1));

  reset_block(env, bench.predictor);
  bench.load(0);
  bench.load(1);
  bench.start({0, 1}, 1000);
  bench.queue_poses(frames);

  run_frames(env, bench.predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  bench.predictor.final_checks(frames);
  check_frame_registers(bench, true);
}

// -----------------------------------------------------------------------------
// Model decoder on the design's stream, hard content at both rates
// -----------------------------------------------------------------------------
TB_TEST(decode) {
  Bench bench(context);
  Env&  env    = bench.env;
  int   frames = int(context.cases.number("frames", 2));

  reset_block(env, bench.predictor);
  bench.load(0);
  bench.load(1);
  bench.start({0, 1}, 1000);
  bench.queue_poses(frames);

  run_frames(env, bench.predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  bench.predictor.final_checks(frames);
  for (int eye = 0; eye < 2; ++eye) {
    const PredictorStats& stats = bench.predictor.stats(eye);
    uint64_t expected = uint64_t(frames) * uint64_t(bench.setup[eye].v_active) * 4;
    if (stats.decode_checks < expected)
      TB_ERROR(env.cycle(), "eye %d: %llu chunks decoded, expected at least %llu", eye,
               (unsigned long long)stats.decode_checks, (unsigned long long)expected);
  }
}

// -----------------------------------------------------------------------------
// Missed deadlines forced by memory latency
// -----------------------------------------------------------------------------
namespace {

void run_misses(TestContext& context) {
  Bench bench(context);
  Env&  env    = bench.env;
  int   frames = int(context.cases.number("frames", 3));
  bench.predictor.allow_copy_above = true;
  bench.irq_allowed                = true;

  reset_block(env, bench.predictor);
  bench.load(0);
  bench.load(1);
  env.write(reg::kIrqEnable, 0x3);
  bench.start({0, 1}, 2000);

  bench.queue_poses(frames);

  // Interrupt must not rise before the first miss of either eye
  uint64_t irq_first = 0;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (pins.axil.irq && irq_first == 0) irq_first = info.cycle;
  });
  Predictor& predictor = bench.predictor;

  // Latency window in the middle of frame 1
  int      miss_frame = int(context.cases.number("miss_frame", 1));
  int      miss_line  = int(context.cases.number("miss_line", 96));
  std::vector<double> slow = context.cases.list("slow_latency");
  uint64_t window     = uint64_t(context.cases.number("slow_cycles", 1600));
  uint64_t open       = predictor.slot_cycle(0, miss_frame, miss_line) - uint64_t(bench.setup[0].job_lead);
  env.run_until([&] { return env.cycle() >= open; }, bench.frame_cycles(0) * 4, "latency window");
  AxiMemConfig normal = env.axi.config();
  env.axi.config().latency_min = slow.size() == 2 ? int(slow[0]) : 3000;
  env.axi.config().latency_max = slow.size() == 2 ? int(slow[1]) : 3500;
  env.run(window);
  env.axi.config() = normal;

  run_frames(env, predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_counters({0, 1});

  if (env.aborted()) return;
  uint64_t lines = predictor.stats(0).copy_above_lines + predictor.stats(1).copy_above_lines;
  uint64_t first_miss_chunk = std::min(predictor.stats(0).first_copy_cycle, predictor.stats(1).first_copy_cycle);
  uint64_t first_miss_slot  = std::min(predictor.stats(0).first_copy_slot, predictor.stats(1).first_copy_slot);
  TB_INFO("misses: %llu copy-above lines, first at cycle %llu (slot %llu), irq first high at %llu",
          (unsigned long long)lines, (unsigned long long)first_miss_chunk, (unsigned long long)first_miss_slot,
          (unsigned long long)irq_first);
  if (lines == 0) {
    TB_ERROR(env.cycle(), "misses: raised latency produced no copy-above line, the test did not force a miss");
    return;
  }

  // Misses only from the slow window up to a bounded recovery, coded lines elsewhere
  int recovery = int(context.cases.number("recovery_lines", 48));
  for (int eye = 0; eye < 2; ++eye) {
    int outside = 0;
    for (const auto& [frame, line] : predictor.stats(eye).copy_above)
      if (frame != miss_frame || line < miss_line - 8 || line >= miss_line + recovery) {
        if (++outside <= 5)
          TB_ERROR(env.cycle(), "misses: eye %d frame %d line %d copy-above outside the slow window (lines %d to %d of "
                   "frame %d)", eye, frame, line, miss_line - 8, miss_line + recovery - 1, miss_frame);
      }
    if (outside > 5) TB_ERROR(env.cycle(), "misses: eye %d has %d copy-above lines outside the window", eye, outside);
  }
  if (irq_first == 0 || irq_first + 8 < first_miss_slot || irq_first > first_miss_chunk + 4)
    TB_ERROR(env.cycle(), "misses: irq first high at %llu, expected between the missed slot %llu and its chunk %llu",
             (unsigned long long)irq_first, (unsigned long long)first_miss_slot, (unsigned long long)first_miss_chunk);

  // Status bits, then clear them
  uint32_t status = env.read(reg::kIrqStatus);
  for (int eye = 0; eye < 2; ++eye) {
    bool missed = predictor.stats(eye).copy_above_lines > 0;
    if (bool(status & (1u << eye)) != missed)
      TB_ERROR(env.cycle(), "misses: IRQ_STATUS 0x%03x, eye %d line-missed bit expected %d", status, eye, missed);
  }
  env.write(reg::kIrqStatus, 0x3FF);
  env.run(4);
  uint32_t cleared = env.read(reg::kIrqStatus);
  if (cleared & 0x3) TB_ERROR(env.cycle(), "misses: IRQ_STATUS 0x%03x after clearing", cleared);
  if (env.pins().axil.irq) TB_ERROR(env.cycle(), "misses: irq still high after clearing");
  bench.report_memory();
}

}  // namespace

TB_TEST(misses) { run_misses(context); }
TB_TEST(misses_last_line) { run_misses(context); }

// -----------------------------------------------------------------------------
// Random TREADY on both streams
// -----------------------------------------------------------------------------
TB_TEST(backpressure) {
  Bench bench(context);
  Env&  env    = bench.env;
  int   frames = int(context.cases.number("frames", 2));

  reset_block(env, bench.predictor);
  bench.load(0);
  bench.load(1);

  // Error responses on a few tiles of each buffer, on every fetch, so those tiles read as the border color
  for (int eye = 0; eye < 2; ++eye) {
    std::vector<double> range = context.cases.list("fill_error" + std::to_string(eye));
    if (range.size() == 3)
      env.axi.errors().push_back({bench.setup[eye].buffer_base + uint64_t(range[0]),
                                  bench.setup[eye].buffer_base + uint64_t(range[1]), uint8_t(range[2])});
  }
  bench.start({0, 1}, 500);
  bench.queue_poses(frames);

  run_frames(env, bench.predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  bench.predictor.final_checks(frames);
  bench.check_counters({0, 1});
  bench.check_poisoned({0, 1});
  for (int eye = 0; eye < 2; ++eye) {
    TB_INFO("stream %d: %llu beats, %llu cycles stalled by TREADY", eye, (unsigned long long)env.sink(eye).beats(),
            (unsigned long long)env.sink(eye).stalled_cycles());
    if (env.sink(eye).stalled_cycles() == 0) TB_ERROR(env.cycle(), "stream %d was never stalled", eye);
  }

  // Fill errors counted once per burst
  if (env.aborted()) return;
  uint32_t status = env.read(reg::kIrqStatus);
  for (int eye = 0; eye < 2; ++eye) {
    uint64_t bursts = env.axi.stats().error_fills[eye];
    uint32_t counted = env.read(reg::eye(eye, reg::kFillErrors));
    TB_INFO("eye %d: %llu fill bursts with an error response, FILL_ERRORS %u", eye, (unsigned long long)bursts,
            counted);
    if (counted != bursts)
      TB_ERROR(env.cycle(), "eye %d FILL_ERRORS %u, fill bursts answered with an error %llu", eye, counted,
               (unsigned long long)bursts);
    if (bursts == 0 && context.cases.has("fill_error" + std::to_string(eye)))
      TB_ERROR(env.cycle(), "eye %d: no fill hit the error range, the injection did not happen", eye);
    if (bool(status & (0x10u << eye)) != (bursts > 0))
      TB_ERROR(env.cycle(), "IRQ_STATUS 0x%03x, eye %d fill-error bit expected %d", status, eye, bursts > 0);
  }
}

// -----------------------------------------------------------------------------
// Coordinates entirely outside the eye buffer, clamp and border modes
// -----------------------------------------------------------------------------
TB_TEST(outside) {
  Bench bench(context);
  Env&  env       = bench.env;
  Predictor& predictor = bench.predictor;
  int   frames    = int(context.cases.number("frames", 1));

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start({0, 1}, 300);

  // Band 0 takes the far translation in blanking, later bands keep it
  std::vector<double> shift = context.cases.list("translate");
  double m[9] = {1, 0, shift.size() == 2 ? shift[0] : 5000.0, 0, 1, shift.size() == 2 ? shift[1] : -3000.0, 0, 0, 1};
  vgm::Homography far = vgm::homography_from_real(m);
  for (int eye = 0; eye < 2; ++eye) env.pose.queue(make_pose(eye, 0, ++bench.seq[eye], far, env.cycle()));

  // Fills counted from band 0's issue, after the band-0 prefetch of the rollover
  uint64_t fills_at_issue[2] = {0, 0};
  bool     counted[2]        = {false, false};
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    for (int eye = 0; eye < 2; ++eye)
      if (!counted[eye] && info.cycle >= predictor.issue_cycle(eye, 0, 0)) {
        counted[eye]        = true;
        fills_at_issue[eye] = env.axi.stats().fills[eye];
      }
  });

  run_frames(env, predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_counters({0, 1});
  bench.report_memory();

  for (int eye = 0; eye < 2; ++eye) {
    uint64_t fills = env.axi.stats().fills[eye] - fills_at_issue[eye];
    TB_INFO("eye %d: %llu fills before band 0 issued, %llu after", eye, (unsigned long long)fills_at_issue[eye],
            (unsigned long long)fills);
    if (bench.setup[eye].border_mode && fills != 0)
      TB_ERROR(env.cycle(), "eye %d in border mode made %llu texel fills after band 0 issued, with every footprint "
               "outside", eye, (unsigned long long)fills);
  }
}

// -----------------------------------------------------------------------------
// Reset in mid-traffic, first-cycle accesses, then a clean run
// -----------------------------------------------------------------------------
TB_TEST(reset) {
  Bench bench(context);
  Env&  env    = bench.env;
  Predictor& predictor = bench.predictor;
  int   frames = int(context.cases.number("frames", 2));

  // First configuration, interrupted
  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start({0, 1}, 700);
  auto poses = plan_poses(predictor, 0, 0, 0, bench.pose_plan(0), bench.setup[0], bench.random, bench.seq[0]);
  queue_sorted(env, poses);
  uint64_t stop = predictor.slot_cycle(0, 0, int(context.cases.number("reset_line", 100))) + 157;
  env.run_until([&] { return env.cycle() >= stop; }, bench.frame_cycles(0) * 2, "reset point");
  TB_INFO("reset: asserted at cycle %llu with %zu bursts outstanding, %llu chunks received",
          (unsigned long long)env.cycle(), env.axi.outstanding(),
          (unsigned long long)(predictor.stats(0).chunks + predictor.stats(1).chunks));
  if (predictor.stats(0).chunks == 0) TB_ERROR(env.cycle(), "reset: no traffic before the reset");

  env.assert_reset();
  predictor.reset();
  bench.seq[0] = bench.seq[1] = 0;
  env.run(uint64_t(context.cases.number("reset_cycles", 12)));
  env.release_reset();

  // One access on every port in the first cycle out of reset
  uint64_t first = env.cycle() + 2;
  env.axil.channel_skew_max = 0;
  uint32_t border = 0x0ABCDEF1 & 0x3FFFFFFF;
  AxiLiteOpPtr write = env.axil.queue_write(reg::eye(0, reg::kBorderColor), border, 0xF, 0, first);
  AxiLiteOpPtr read  = env.axil.queue_read(reg::kId, 0, first);
  double before = env.sink0.ready_chance;
  env.sink0.ready_chance = env.sink1.ready_chance = 1.0;
  bench.seq[0] = uint16_t(context.cases.number("reset_pose_seq", 1));
  uint64_t pose_at = first + uint64_t(context.cases.number("reset_pose_delay", 0));
  PoseXferPtr pose = env.pose.queue(
      make_pose(0, 0, bench.seq[0], vgm::rotation_homography(6.0, 160.0, 160.0), pose_at));
  uint64_t requests = 0;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (!info.in_reset && pins.axi.arvalid) ++requests;
  });
  env.run_until([&] { return env.cycle() > first; }, 10, "first cycle out of reset");
  if (env.reset_end_cycle() != first)
    TB_ERROR(env.cycle(), "reset: logic left reset at %llu, expected %llu", (unsigned long long)env.reset_end_cycle(),
             (unsigned long long)first);
  // pose_ready rises one cycle after the logic leaves reset
  uint64_t pose_taken = std::max(pose_at, first + 1);
  env.run_until([&] { return pose->done; }, 200, "pose transfer after reset");
  if (!pose->done || pose->accept_cycle != pose_taken)
    TB_ERROR(env.cycle(), "reset: pose presented at %llu, %llu cycles out of reset, taken at %llu, expected %llu",
             (unsigned long long)pose_at, (unsigned long long)(pose_at - first),
             (unsigned long long)pose->accept_cycle, (unsigned long long)pose_taken);
  env.run_until([&] { return write->done && read->done; }, 200, "first AXI4-Lite accesses");
  if (read->read_data != 0x56474D4C) TB_ERROR(env.cycle(), "reset: ID read 0x%08x", read->read_data);
  env.sink0.ready_chance = env.sink1.ready_chance = before;
  env.axil.channel_skew_max = 3;

  if (env.aborted()) return;

  // Reset values
  struct Expected {
    uint32_t address, value;
  };
  const Expected values[] = {
      {reg::kVersion, 0x00010000},           {reg::kStatus, 0},
      {reg::kIrqStatus, 0},                  {reg::kIrqEnable, 0},
      {reg::kEpoch, 0},                      {reg::kWMin, 0x1000},
      {reg::eye(0, reg::kEyeCtrl), 0},       {reg::eye(1, reg::kEyeCtrl), 0},
      {reg::eye(0, reg::kHTotal), 0x681},    {reg::eye(1, reg::kActive), 0x08700870},
      {reg::eye(1, reg::kJobLead), 0x9C4},   {reg::eye(0, reg::kMissedLines), 0},
      {reg::eye(1, reg::kPoseRejects), 0},   {reg::eye(0, reg::kFrameCount), 0},
      {reg::eye(1, reg::kFlipLead), 0},      {reg::eye(0, reg::kBorderColor), border},
  };
  for (const Expected& expected : values) {
    uint32_t value = env.read(expected.address);
    if (value != expected.value)
      TB_ERROR(env.cycle(), "reset: register 0x%03x reads 0x%08x, expected 0x%08x", expected.address, value,
               expected.value);
  }
  if (requests) TB_ERROR(env.cycle(), "reset: %llu AR requests from disabled eyes", (unsigned long long)requests);

  // Unmapped addresses answer SLVERR and read zero, read-only registers ignore writes
  env.write(0x024, 0xFFFFFFFF, 2);
  uint32_t unmapped = env.read(reg::eye(1, 0xA0), 2);
  if (unmapped != 0) TB_ERROR(env.cycle(), "reset: unmapped read returned 0x%08x", unmapped);
  env.write(reg::kId, 0x12345678, 0);
  uint32_t id = env.read(reg::kId);
  if (id != 0x56474D4C) TB_ERROR(env.cycle(), "reset: ID 0x%08x after a write to it", id);

  // Second configuration, clean run
  for (int eye = 0; eye < 2; ++eye) {
    bench.setup[eye].content     = context.cases.text("after_content" + std::to_string(eye), "zoneplate");
    bench.setup[eye].bpp10       = !bench.setup[eye].bpp10;
    bench.setup[eye].mesh        = "barrel_strong";
    bench.setup[eye].buffer_base += 0x4000000;
    bench.setup[eye].mesh_base   += 0x10000;
    bench.load(eye);
  }
  bench.start({0, 1}, 1500);
  bench.queue_poses(frames);
  run_frames(env, predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_counters({0, 1});
}

// -----------------------------------------------------------------------------
// Pose intake and selection around the frame rollover
// -----------------------------------------------------------------------------
TB_TEST(pose) {
  Bench bench(context);
  Env&  env       = bench.env;
  Predictor& predictor = bench.predictor;
  double cx = 160.0, cy = 160.0;

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  for (int eye = 0; eye < 2; ++eye) program_eye(env, predictor, eye, bench.setup[eye]);
  enable_eye(env, predictor, 0, bench.setup[0]);

  // Eight poses for bands 0 to 7 in blanking fill the table. A ninth for band
  // 7 replaces an entry, so it is taken at once although the table is full.
  // A tenth for band 8 replaces none and waits for band 0's issue, which
  // marks the issue cycle.
  predictor.check_pose_ready = false;
  uint64_t now = env.cycle() + 20;
  for (int k = 1; k <= 8; ++k)
    env.pose.queue(make_pose(0, k - 1, uint16_t(k), vgm::rotation_homography(double(k), cx, cy), now));
  PoseXferPtr replace = env.pose.queue(make_pose(0, 7, 9, vgm::rotation_homography(-3.0, cx, cy), now));
  PoseXferPtr tenth   = env.pose.queue(make_pose(0, 8, 10, vgm::rotation_homography(11.0, cx, cy), now));
  bench.seq[0] = 10;
  auto forward = env.pose.on_accept;
  env.pose.on_accept = [&, forward](const PoseXfer& xfer, uint64_t cycle) {
    if (xfer.eye == 0 && xfer.seq == 10) {
      predictor.calibrate_issue(0, 0, 0, cycle - uint64_t(predictor.rules.pose_retire_delay));
      predictor.check_pose_ready = true;
    }
    forward(xfer, cycle);
  };
  env.run(2000);
  if (!replace->done || replace->accept_cycle > replace->present_cycle + 1)
    TB_ERROR(env.cycle(), "pose: a transfer replacing an entry of a full table was not taken at once");
  if (tenth->done) TB_ERROR(env.cycle(), "pose: a transfer replacing nothing taken while eight entries were pending");
  enable_eye(env, predictor, 1, bench.setup[1]);
  env.run_until([&] { return tenth->done; }, bench.frame_cycles(0), "band 0 issue of eye 0");

  // Rollover of eye 0 at the issue of its last band
  int      last     = predictor.bands(0) - 1;
  uint64_t rollover = predictor.issue_cycle(0, 0, last);
  uint64_t blanking = predictor.slot_cycle(0, 0, bench.setup[0].v_active);
  std::vector<PoseXfer> poses = {
      make_pose(0, last, 20, vgm::rotation_homography(12.0, cx, cy), rollover - 1),
      make_pose(0, last, 21, vgm::rotation_homography(-15.0, cx, cy), rollover),
      make_pose(0, last, 22, vgm::rotation_homography(-7.0, cx, cy), rollover + 1),
      make_pose(0, 0, 23, vgm::rotation_homography(4.0, cx, cy), blanking + 3000),
  };

  // Eye 1: a stale sequence number, a band past the frame and a band behind the issue
  uint64_t open = predictor.issue_cycle(1, 0, 2) + 200;
  uint64_t mid  = predictor.issue_cycle(1, 0, 8) + 200;
  poses.push_back(make_pose(1, 3, 5, vgm::rotation_homography(2.0, cx, cy), open));
  poses.push_back(make_pose(1, 4, 5, vgm::rotation_homography(-9.0, cx, cy), open + 10));
  poses.push_back(make_pose(1, predictor.bands(1), 6, vgm::rotation_homography(9.0, cx, cy), open + 20));
  poses.push_back(make_pose(1, 2, 7, vgm::rotation_homography(-9.0, cx, cy), mid));
  poses.push_back(make_pose(1, 10, 8, vgm::rotation_homography(-5.0, cx, cy), mid + 10));
  uint64_t late_accept = 0;
  bool     late_taken  = false;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (pins.pose.valid && pins.pose.ready && !pins.pose.eye && pins.pose.seq == 21) {
      late_taken  = true;
      late_accept = info.cycle;
    }
  });
  queue_sorted(env, poses);

  run_frames(env, predictor, {0, 1}, 2, bench.frame_cycles(0) * 4);
  predictor.final_checks(2);
  if (env.aborted()) return;

  if (!late_taken || late_accept != rollover)
    TB_ERROR(env.cycle(), "pose: transfer for band %d not taken in the rollover cycle %llu", last,
             (unsigned long long)rollover);
  uint32_t rejects0 = env.read(reg::eye(0, reg::kPoseRejects));
  uint32_t rejects1 = env.read(reg::eye(1, reg::kPoseRejects));
  if (rejects0 != 1 || predictor.pose_rejects(0) != 1)
    TB_ERROR(env.cycle(), "pose: eye 0 POSE_REJECTS %u, predicted %llu, expected 1", rejects0,
             (unsigned long long)predictor.pose_rejects(0));
  if (rejects1 != 3 || predictor.pose_rejects(1) != 3)
    TB_ERROR(env.cycle(), "pose: eye 1 POSE_REJECTS %u, predicted %llu, expected 3", rejects1,
             (unsigned long long)predictor.pose_rejects(1));
  uint32_t status = env.read(reg::kIrqStatus);
  if ((status & 0xC) != 0xC) TB_ERROR(env.cycle(), "pose: IRQ_STATUS 0x%03x, pose-rejected bits 2 and 3 expected", status);

  // The band-0 pose of frame 1 (seq 23) replaced seq 22, aimed at a later band,
  // so frame 1 keeps 4 degrees to its last band
  vgm::Homography hom;
  struct Pick {
    int    frame, band;
    double degrees;
  };
  const Pick picks[] = {{0, 0, 1.0}, {0, 6, 7.0},  {0, 7, -3.0},   {0, 8, 11.0},
                        {0, last, 12.0}, {1, 0, 4.0}, {1, last, 4.0}};
  for (const Pick& pick : picks)
    if (!predictor.selected(0, pick.frame, pick.band, &hom) ||
        !(hom == vgm::rotation_homography(pick.degrees, cx, cy)))
      TB_ERROR(env.cycle(), "pose: predictor picked another homography for frame %d band %d", pick.frame, pick.band);
}

// -----------------------------------------------------------------------------
// Mesh swap while a band is in flight
// -----------------------------------------------------------------------------
TB_TEST(mesh_swap) {
  Bench bench(context);
  Env&  env       = bench.env;
  Predictor& predictor = bench.predictor;
  int   frames    = 3;

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  uint64_t other[2];
  for (int eye = 0; eye < 2; ++eye) {
    other[eye] = bench.setup[eye].mesh_base + 0x8000;
    load_mesh(context, bench.setup[eye], other[eye], context.cases.text("swap_mesh", "barrel_strong"));
  }
  bench.start({0, 1}, 900);
  bench.queue_poses(frames);

  // Eye 0 swaps while band 7 of frame 0 is warped, eye 1 just after the
  // rollover at the issue of frame 0's last band, while that band is in flight
  uint64_t swap0 = predictor.issue_cycle(0, 0, 7) + 300;
  uint64_t swap1 = predictor.rollover_cycle(1, 1) + 40;
  // The new base takes effect with its upper word
  for (int eye = 0; eye < 2; ++eye) {
    uint64_t when = eye ? swap1 : swap0;
    env.axil.queue_write(reg::eye(eye, reg::kMeshBaseLo), uint32_t(other[eye]), 0xF, 0, when);
    env.axil.queue_write(reg::eye(eye, reg::kMeshBaseHi), uint32_t(other[eye] >> 32), 0xF, 0, when);
  }

  // Eye 1 needs only the first bands of frame 2 to show the new mesh
  int tail = int(context.cases.number("tail_lines", 32));
  env.run_until(
      [&] {
        return predictor.stats(0).frames_done >= 2 &&
               predictor.stats(1).chunks >= uint64_t(2 * bench.setup[1].v_active + tail) * 4;
      },
      bench.frame_cycles(0) * 4, "frames on the panel streams");
  predictor.final_checks(2);
  bench.check_counters({0, 1});

  const int expected_swap[2] = {1, 2};
  for (int eye = 0; eye < 2; ++eye)
    for (int frame = 0; frame <= expected_swap[eye]; ++frame) {
      uint64_t base = predictor.frame_config(eye, frame).mesh_base;
      uint64_t want = frame >= expected_swap[eye] ? other[eye] : bench.setup[eye].mesh_base;
      if (base != want)
        TB_ERROR(env.cycle(), "mesh_swap: predictor put eye %d frame %d on mesh 0x%llx, expected 0x%llx", eye, frame,
                 (unsigned long long)base, (unsigned long long)want);
    }
}

// -----------------------------------------------------------------------------
// Buffer flips: flip band, replacement, a flip at the rollover band
// -----------------------------------------------------------------------------
TB_TEST(flip) {
  Bench bench(context);
  Env&  env       = bench.env;
  Predictor& predictor = bench.predictor;
  int   frames    = int(context.cases.number("frames", 2));
  uint32_t lead   = uint32_t(context.cases.number("flip_lead", 12800));

  // Three buffers per eye with different content
  reset_block(env, predictor);
  std::vector<std::string> contents = {context.cases.text("content_a", "ramp"), context.cases.text("content_b", "zoneplate"),
                                       context.cases.text("content_c", "testsrc2")};
  uint64_t buffers[2][3];
  for (int eye = 0; eye < 2; ++eye) {
    bench.setup[eye].flip_lead = lead;
    load_mesh(context, bench.setup[eye], bench.setup[eye].mesh_base, bench.setup[eye].mesh);
    for (int k = 0; k < 3; ++k) {
      EyeSetup buffer      = bench.setup[eye];
      buffer.buffer_base   = bench.setup[eye].buffer_base + 0x2000000ull * uint64_t(k);
      buffer.content       = contents[size_t(k)];
      buffers[eye][k]      = buffer.buffer_base;
      load_content(context, buffer);
    }
  }
  bench.start({0, 1}, 1100);
  bench.queue_poses(frames);

  // Arms at mid-band times; the later ones of eye 0 replace or land on the last band
  struct Arm {
    int      eye, buffer;
    uint64_t cycle;
  };
  int last = predictor.bands(0) - 1;
  std::vector<Arm> arms = {
      {0, 1, predictor.issue_cycle(0, 0, 3) + 700},
      {0, 2, predictor.issue_cycle(0, 0, 4) + 3000},
      {1, 1, predictor.rollover_cycle(1, 1) + 300},
      {0, 1, predictor.issue_cycle(0, 1, last - 3) + 2000},
  };
  std::sort(arms.begin(), arms.end(), [](const Arm& a, const Arm& b) { return a.cycle < b.cycle; });

  int replaced[2] = {0, 0};
  for (const Arm& arm : arms) {
    env.run_until([&] { return env.cycle() >= arm.cycle; }, bench.frame_cycles(0) * 3, "flip time");
    uint64_t address = buffers[arm.eye][arm.buffer];
    bool     pending = env.read(reg::eye(arm.eye, reg::kFlipStatus)) & 0x100;
    env.write(reg::eye(arm.eye, reg::kBufBaseLo), uint32_t(address));
    AxiLiteOpPtr op;
    env.write(reg::eye(arm.eye, reg::kBufBaseHi), uint32_t(address >> 32), 0, &op);
    if (env.aborted()) return;
    if (pending) ++replaced[arm.eye];

    auto     target = predictor.flip_band(arm.eye, op->accept_cycle);
    uint32_t status = env.read(reg::eye(arm.eye, reg::kFlipStatus));
    TB_INFO("flip: eye %d armed at %llu to buffer %d, flip band %d of frame %d, FLIP_STATUS 0x%03x", arm.eye,
            (unsigned long long)op->accept_cycle, arm.buffer, target.second, target.first, status);
    if ((status & 0xFF) != uint32_t(target.second) || !(status & 0x100))
      TB_ERROR(env.cycle(), "flip: eye %d FLIP_STATUS 0x%03x, expected band %d with FLIP_PENDING", arm.eye, status,
               target.second);
  }

  run_frames(env, predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_counters({0, 1});
  if (env.aborted()) return;

  for (int eye = 0; eye < 2; ++eye) {
    uint32_t counted = env.read(reg::eye(eye, reg::kFlipReplaced));
    uint32_t status  = env.read(reg::eye(eye, reg::kFlipStatus));
    if (counted != predictor.flips_replaced(eye) || int(counted) != replaced[eye])
      TB_ERROR(env.cycle(), "flip: eye %d FLIP_REPLACED %u, predicted %llu, pending seen before arming %d", eye,
               counted, (unsigned long long)predictor.flips_replaced(eye), replaced[eye]);
    if (status & 0x100) TB_ERROR(env.cycle(), "flip: eye %d FLIP_PENDING still set at the end", eye);
  }

  // The predictor must have moved the bands as planned, or the comparison proves nothing
  struct Expect {
    int eye, frame, band, buffer;
  };
  const Expect expects[] = {{0, 0, 6, 0}, {0, 0, 7, 2}, {0, 1, last - 1, 2}, {0, 1, last, 1},
                            {1, 0, last, 0}, {1, 1, 0, 1}};
  for (const Expect& expect : expects) {
    uint64_t base = 0;
    if (!predictor.band_buffer(expect.eye, expect.frame, expect.band, &base) ||
        base != buffers[expect.eye][expect.buffer])
      TB_ERROR(env.cycle(), "flip: predictor read eye %d frame %d band %d from 0x%llx, planned buffer %d", expect.eye,
               expect.frame, expect.band, (unsigned long long)base, expect.buffer);
  }
}

// -----------------------------------------------------------------------------
// Mesh rows answered with errors: border color on the cells that use them
// -----------------------------------------------------------------------------
TB_TEST(mesh_error) {
  Bench bench(context);
  Env&  env    = bench.env;
  int   frames = int(context.cases.number("frames", 1));

  reset_block(env, bench.predictor);
  bench.load(0);
  bench.load(1);
  for (int eye = 0; eye < 2; ++eye) {
    std::vector<double> row = context.cases.list("mesh_error" + std::to_string(eye));
    if (row.size() != 2) continue;
    uint64_t low = bench.setup[eye].mesh_base + uint64_t(row[0]) * bench.setup[eye].mesh_pitch;
    env.axi.errors().push_back({low, low + 32, uint8_t(row[1])});
  }
  bench.start({0, 1}, 800);
  bench.queue_poses(frames);

  run_frames(env, bench.predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  bench.predictor.final_checks(frames);
  bench.check_counters({0, 1});
  if (env.aborted()) return;

  uint32_t status = env.read(reg::kIrqStatus);
  for (int eye = 0; eye < 2; ++eye) {
    uint64_t bursts  = env.axi.stats().error_meshes[eye];
    uint32_t counted = env.read(reg::eye(eye, reg::kMeshErrors));
    TB_INFO("eye %d: %llu mesh bursts with an error response, MESH_ERRORS %u", eye, (unsigned long long)bursts,
            counted);
    if (bursts == 0) TB_ERROR(env.cycle(), "eye %d: no mesh burst hit the error range", eye);
    if (counted != bursts)
      TB_ERROR(env.cycle(), "eye %d MESH_ERRORS %u, mesh bursts answered with an error %llu", eye, counted,
               (unsigned long long)bursts);
    if (!(status & (0x40u << eye)))
      TB_ERROR(env.cycle(), "IRQ_STATUS 0x%03x, eye %d mesh-error bit not set", status, eye);

    // The expected lines of the cells on the row must be border color, or the comparison proves nothing
    std::vector<double> row = context.cases.list("mesh_error" + std::to_string(eye));
    int line = std::max(0, int(row[0]) * 32 - 16);
    const std::vector<uint32_t>& pixels = bench.predictor.expected_line(eye, 0, line);
    if (pixels[pixels.size() / 2] != bench.setup[eye].border_rgb30)
      TB_ERROR(env.cycle(), "mesh_error: predicted eye %d line %d is not border color", eye, line);
  }
}

}  // namespace tb
