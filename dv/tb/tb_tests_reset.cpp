// =============================================================================
// tb_tests_reset.cpp : resets in traffic, buffer-number reuse, miss recovery
// =============================================================================
#include <algorithm>
#include <set>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

// Writes BUF_BASE_LO, then BUF_BASE_HI taken at exactly the given cycle
uint64_t arm_at(Bench& bench, int eye, uint64_t address, uint64_t cycle) {
  Env& env = bench.env;
  env.write(reg::eye(eye, reg::kBufBaseLo), uint32_t(address));
  bool         on_time = false;
  AxiLiteOpPtr op      = bench.write_at(reg::eye(eye, reg::kBufBaseHi), uint32_t(address >> 32), cycle, &on_time);
  if (!on_time)
    TB_ERROR(env.cycle(), "arm: eye %d BUF_BASE_HI taken at %llu, planned %llu", eye,
             (unsigned long long)op->accept_cycle, (unsigned long long)cycle);
  return op->accept_cycle;
}

// Fill IDs and tiles discarded at a reset, and their reuse after it
struct ReadWatch {
  std::set<uint16_t> stale_ids[2];
  std::set<uint64_t> stale_tiles[2];
  uint64_t           fills[2] = {}, reused_ids[2] = {}, refetched[2] = {};
  uint64_t           first_fill[2] = {0, 0};
  bool               active = false;
};

}  // namespace

// -----------------------------------------------------------------------------
// Reset in traffic, then a register access and a pose in the first cycle
// -----------------------------------------------------------------------------
TB_TEST(reset_first) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 2));

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 700)));
  bench.queue_poses(1);

  // Acceptance delays of the idle register slave, AW, W and AR presented together
  int    skew  = env.axil.channel_skew_max;
  double ready = env.axil.ready_chance;
  env.axil.channel_skew_max = 0;
  env.axil.ready_chance     = 1.0;
  uint64_t     probe_at = env.cycle() + 4;
  AxiLiteOpPtr probe_w  = env.axil.queue_write(reg::kIrqStatus, 0, 0xF, 0, probe_at);
  AxiLiteOpPtr probe_r  = env.axil.queue_read(reg::kId, 0, probe_at);
  env.run_until([&] { return probe_w->done && probe_r->done; }, 200, "idle access probe");
  if (env.aborted()) return;
  uint64_t write_delay = probe_w->accept_cycle - probe_at;
  uint64_t read_delay  = probe_r->accept_cycle - probe_at;
  TB_INFO("reset_first: an idle write is taken %llu cycles and a read %llu cycles after it is presented",
          (unsigned long long)write_delay, (unsigned long long)read_delay);

  // Reset point inside eye 0's frame with fills out and a chunk on the stream
  uint64_t target = predictor.slot_cycle(0, 0, int(context.cases.number("reset_line", 40))) +
                    uint64_t(context.cases.number("reset_offset", 157));
  env.run_until(
      [&] {
        return env.cycle() >= target && env.axi.outstanding() > 0 && env.pins().stream[0].tvalid &&
               !env.pins().stream[0].tready;
      },
      bench.frame_cycles(0), "reset point with fills out and eye 0 stalled in a chunk");
  if (env.aborted()) return;

  // A write and a pose in flight as rst_n falls
  env.axil.queue_write(reg::eye(0, reg::kBorderColor), 0x155AA, 0xF, -1, env.cycle());
  env.pose.queue(make_pose(1, predictor.bands(1) - 1, ++bench.seq[1], vgm::rotation_homography(3.0, 160.0, 160.0),
                           env.cycle()));
  env.run(1);
  uint64_t chunks = predictor.stats(0).chunks + predictor.stats(1).chunks;
  TB_INFO("reset_first: rst_n falls at cycle %llu, %zu bursts outstanding, %llu chunks received, eye 0 TVALID %d",
          (unsigned long long)env.cycle(), env.axi.outstanding(), (unsigned long long)chunks,
          env.pins().stream[0].tvalid);
  if (chunks == 0) TB_ERROR(env.cycle(), "reset_first: no chunk before the reset");

  env.assert_reset();
  predictor.reset();
  bench.seq[0] = bench.seq[1] = 0;
  env.run(uint64_t(context.cases.number("reset_cycles", 9)));
  env.release_reset();
  uint64_t first = env.cycle() + 2;

  // No fill, mesh read or chunk until an eye is enabled
  bool watching = true;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (!watching || info.in_reset) return;
    if (predictor.enabled(0) || predictor.enabled(1)) {
      watching = false;
      return;
    }
    if (pins.axi.arvalid) TB_ERROR(info.cycle, "reset_first: ARVALID with both eyes disabled after the reset");
    if (pins.stream[0].tvalid || pins.stream[1].tvalid)
      TB_ERROR(info.cycle, "reset_first: TVALID with both eyes disabled after the reset");
  });

  // First cycle out of reset: LOOKAHEAD written and read, a pose for eye 0.
  // The ready outputs are registered after the reset synchronizer, so they are
  // still low in this cycle and rise in the next, which takes the accesses.
  uint64_t     taken     = first + 1;
  uint32_t     lookahead = uint32_t(context.cases.number("lookahead_write", 5));
  AxiLiteOpPtr write     = env.axil.queue_write(reg::eye(0, reg::kLookahead), lookahead, 0xF, 0, first);
  AxiLiteOpPtr read      = env.axil.queue_read(reg::eye(0, reg::kLookahead), 0, first);
  PoseXferPtr  pose      = env.pose.queue(make_pose(0, 0, 0x1234, vgm::rotation_homography(9.0, 160.0, 160.0), first));

  // Ready outputs in the first cycle
  struct ReadyOutput {
    const char* name;
    bool        high = false;
  };
  ReadyOutput readies[] = {{"s_axil_awready"}, {"s_axil_wready"}, {"s_axil_arready"}, {"m_axi_rready"}, {"pose_ready"}};
  bool        rready_after = false;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (info.cycle == first) {
      readies[0].high = pins.axil.awready;
      readies[1].high = pins.axil.wready;
      readies[2].high = pins.axil.arready;
      readies[3].high = pins.axi.rready;
      readies[4].high = pins.pose.ready;
    }
    if (info.cycle == taken) rready_after = pins.axi.rready;
  });
  env.run_until([&] { return write->done && read->done && pose->done; }, 200, "accesses of the first cycle");
  if (env.aborted()) return;

  if (env.reset_end_cycle() != first)
    TB_ERROR(env.cycle(), "reset_first: logic left reset at %llu, expected %llu",
             (unsigned long long)env.reset_end_cycle(), (unsigned long long)first);
  TB_INFO("reset_first: first cycle %llu, write taken at +%llu, read at +%llu, pose at +%llu", (unsigned long long)first,
          (unsigned long long)(write->accept_cycle - first), (unsigned long long)(read->accept_cycle - first),
          (unsigned long long)(pose->accept_cycle - first));
  for (const ReadyOutput& output : readies)
    if (output.high)
      TB_ERROR(env.cycle(), "reset_first: %s high in the first cycle out of reset %llu, expected low until the next "
               "cycle", output.name, (unsigned long long)first);
  if (!rready_after)
    TB_ERROR(env.cycle(), "reset_first: m_axi_rready low in cycle %llu, the second cycle out of reset",
             (unsigned long long)taken);
  if (write->accept_cycle != taken + write_delay)
    TB_ERROR(env.cycle(), "reset_first: write presented in the first cycle %llu taken at %llu, expected %llu (the "
             "next cycle, where an idle write is taken after %llu cycles)", (unsigned long long)first,
             (unsigned long long)write->accept_cycle, (unsigned long long)(taken + write_delay),
             (unsigned long long)write_delay);
  if (read->accept_cycle != taken + read_delay)
    TB_ERROR(env.cycle(), "reset_first: read presented in the first cycle %llu taken at %llu, expected %llu (the "
             "next cycle, where an idle read is taken after %llu cycles)", (unsigned long long)first,
             (unsigned long long)read->accept_cycle, (unsigned long long)(taken + read_delay),
             (unsigned long long)read_delay);
  if (pose->accept_cycle != taken)
    TB_ERROR(env.cycle(), "reset_first: pose presented in the first cycle %llu taken at %llu, expected %llu, where "
             "pose_ready is high for a disabled eye", (unsigned long long)first, (unsigned long long)pose->accept_cycle,
             (unsigned long long)taken);

  // A read taken with the write returns the value before it
  uint32_t before = read->accept_cycle <= write->accept_cycle ? 3u : lookahead;
  if (read->read_data != before)
    TB_ERROR(env.cycle(), "reset_first: LOOKAHEAD read 0x%08x in the first cycle, expected 0x%08x", read->read_data,
             before);
  env.axil.channel_skew_max = skew;
  env.axil.ready_chance     = ready;

  // Reset values and the write of the first cycle in the shadow copy
  struct Expected {
    uint32_t address, value;
  };
  const Expected values[] = {
      {reg::eye(0, reg::kLookahead), lookahead}, {reg::eye(0, reg::kBorderColor), 0},
      {reg::kStatus, 0},                         {reg::kEpoch, 0},
      {reg::kIrqStatus, 0},                      {reg::eye(1, reg::kPoseRejects), 0},
      {reg::eye(0, reg::kFlipStatus), 0},        {reg::eye(1, reg::kFrameCount), 0},
  };
  for (const Expected& expected : values) {
    uint32_t value = env.read(expected.address);
    if (value != expected.value)
      TB_ERROR(env.cycle(), "reset_first: register 0x%03x reads 0x%08x after the reset, expected 0x%08x",
               expected.address, value, expected.value);
  }
  if (predictor.poses_dropped(0) != 1)
    TB_ERROR(env.cycle(), "reset_first: the pose of the first cycle was not dropped for a disabled eye");

  // COMMIT with both eyes disabled is applied in its own cycle
  commit(env, predictor);
  uint32_t status = env.read(reg::kStatus);
  uint32_t epoch  = env.read(reg::kEpoch);
  if (status != 0x2 || epoch != 1)
    TB_ERROR(env.cycle(), "reset_first: STATUS 0x%x and EPOCH %u after a COMMIT with both eyes disabled, expected 0x2 "
             "and 1", status, epoch);

  // A new configuration runs against the model, pose sequence restarting low
  for (int eye = 0; eye < 2; ++eye) {
    bench.setup[eye].content = context.cases.text("after_content" + std::to_string(eye), "zoneplate");
    bench.setup[eye].bpp10   = !bench.setup[eye].bpp10;
    bench.setup[eye].buffer_base += 0x4000000;
    bench.load(eye);
  }
  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 700)));
  bench.queue_poses(frames);
  bench.run_checked(frames);
  bench.check_commits();
  if (env.aborted()) return;
  vgm::Homography hom;
  if (predictor.selected(0, 0, 0, &hom) && hom == vgm::rotation_homography(9.0, 160.0, 160.0))
    TB_ERROR(env.cycle(), "reset_first: the predictor used the dropped pose for band 0");
}

// -----------------------------------------------------------------------------
// Reset with fills outstanding, the read path reset with the block
// -----------------------------------------------------------------------------
TB_TEST(reset_fills) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 1));
  size_t     needed    = size_t(context.cases.number("min_outstanding", 32));

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 600)));
  bench.queue_poses(1);

  uint64_t target = predictor.slot_cycle(0, 0, int(context.cases.number("reset_line", 8)));
  env.run_until(
      [&] {
        return env.cycle() >= target &&
               env.axi.fills_outstanding(0) + env.axi.fills_outstanding(1) >= needed &&
               env.axi.fills_outstanding(0) > 0 && env.axi.fills_outstanding(1) > 0;
      },
      bench.frame_cycles(0), "reset point with fills of both eyes outstanding");
  if (env.aborted()) return;
  size_t out[2] = {env.axi.fills_outstanding(0), env.axi.fills_outstanding(1)};

  env.assert_reset();
  predictor.reset();
  bench.seq[0] = bench.seq[1] = 0;

  // Fills outstanding when rst_n fell, by eye
  ReadWatch watch;
  for (const DiscardedBurst& burst : env.axi.discarded()) {
    if (burst.id & kIdMesh) continue;
    int eye = id_eye(burst.id);
    watch.stale_ids[eye].insert(burst.id);
    watch.stale_tiles[eye].insert(burst.address);
  }
  TB_INFO("reset_fills: rst_n fell at %llu with %zu and %zu fills outstanding, %llu bursts and %llu beats discarded",
          (unsigned long long)env.cycle(), out[0], out[1], (unsigned long long)env.axi.stats().discarded_bursts,
          (unsigned long long)env.axi.stats().discarded_beats);
  env.run(uint64_t(context.cases.number("reset_cycles", 6)));
  env.release_reset();
  env.run(4);

  // Same buffer addresses, new texels, so that a line kept across the reset shows
  for (int eye = 0; eye < 2; ++eye) {
    bench.setup[eye].content = context.cases.text("after_content" + std::to_string(eye), "zoneplate");
    bench.load(eye);
  }

  // Fill IDs after the reset, against the IDs and tiles discarded
  watch.active = true;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    if (!watch.active || info.in_reset || !pins.axi.arvalid || !pins.axi.arready || (pins.axi.arid & kIdMesh)) return;
    int eye = id_eye(pins.axi.arid);
    if (watch.fills[eye]++ == 0) watch.first_fill[eye] = info.cycle;
    watch.reused_ids[eye] += watch.stale_ids[eye].count(pins.axi.arid);
    watch.refetched[eye] += watch.stale_tiles[eye].count(pins.axi.araddr);
  });

  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 600)));
  bench.queue_poses(frames);
  bench.run_checked(frames);
  bench.report_memory();
  if (env.aborted()) return;

  for (int eye = 0; eye < 2; ++eye) {
    TB_INFO("reset_fills eye %d: %zu fills discarded, %llu fills after the reset (first at %llu), %llu on an ID "
            "discarded at the reset, %llu of a tile whose fill was discarded",
            eye, watch.stale_ids[eye].size(), (unsigned long long)watch.fills[eye],
            (unsigned long long)watch.first_fill[eye], (unsigned long long)watch.reused_ids[eye],
            (unsigned long long)watch.refetched[eye]);
    if (watch.stale_ids[eye].empty())
      TB_ERROR(env.cycle(), "reset_fills: eye %d had no fill outstanding at the reset", eye);
    if (watch.reused_ids[eye] == 0)
      TB_ERROR(env.cycle(), "reset_fills: eye %d never reused a read ID discarded at the reset, the case proves nothing",
               eye);
  }
}

// -----------------------------------------------------------------------------
// Flips with FLIP_LEAD zero in consecutive bands, buffer numbers recycled
// -----------------------------------------------------------------------------
TB_TEST(flip_recycle) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 2));
  uint64_t   ahead     = uint64_t(context.cases.number("arm_before", 180));

  reset_block(env, predictor);
  std::vector<std::string> contents = {context.cases.text("content_a", "ramp"), context.cases.text("content_b", "zoneplate"),
                                       context.cases.text("content_c", "testsrc2")};
  Buffers buffers[2];
  for (int eye = 0; eye < 2; ++eye) {
    bench.setup[eye].flip_lead = 0;
    load_mesh(context, bench.setup[eye], bench.setup[eye].mesh_base, bench.setup[eye].mesh);
    buffers[eye] = load_buffers(bench, eye, contents);
  }
  bench.start(both_eyes(), uint64_t(context.cases.number("stagger", 1100)));

  // A new pose every band, turning band by band
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = frames;
  feeder.make       = [&](int eye, int frame, int band) {
    double degrees = (eye ? -1.0 : 1.0) * (2.0 + 0.9 * double((frame * predictor.bands(eye) + band) % 7));
    return vgm::rotation_homography(degrees, bench.setup[eye].src_width / 2.0, bench.setup[eye].src_height / 2.0);
  };
  feeder.attach(both_eyes());

  // Flip bands counted across frames from band 0 of frame 0
  struct Arm {
    uint64_t cycle;
    int      eye, frame, band;
  };
  std::vector<Arm> arms;
  for (int eye = 0; eye < 2; ++eye)
    for (double at : context.cases.list("flip_bands")) {
      int frame = int(at) / predictor.bands(eye), band = int(at) % predictor.bands(eye);
      arms.push_back({predictor.issue_cycle(eye, frame, band) - ahead, eye, frame, band});
    }
  std::sort(arms.begin(), arms.end(), [](const Arm& a, const Arm& b) { return a.cycle < b.cycle; });

  int current[2] = {0, 0};
  std::vector<std::tuple<int, int, int, int>> flips;  // eye, frame, band, buffer
  for (const Arm& arm : arms) {
    if (!env.run_until([&] { return env.cycle() + 80 >= arm.cycle; }, bench.frame_cycles(0) * 3, "flip time")) return;
    int      eye   = arm.eye;
    int      next  = (current[eye] + 1) % buffers[eye].count;
    uint64_t taken = arm_at(bench, eye, buffers[eye].base[next], arm.cycle);
    if (env.aborted()) return;
    auto     target = predictor.flip_band(eye, taken);
    uint32_t status = env.read(reg::eye(eye, reg::kFlipStatus));
    TB_INFO("flip_recycle: eye %d armed at %llu, %llu cycles before the issue of band %d of frame %d, to buffer %d; "
            "flip band %d of frame %d, FLIP_STATUS 0x%03x",
            eye, (unsigned long long)taken, (unsigned long long)(predictor.issue_cycle(eye, arm.frame, arm.band) - taken),
            arm.band, arm.frame, next, target.second, target.first, status);
    if (target != std::make_pair(arm.frame, arm.band))
      TB_ERROR(env.cycle(), "flip_recycle: eye %d flip band %d of frame %d, the case asks for band %d of frame %d", eye,
               target.second, target.first, arm.band, arm.frame);
    if ((status & 0xFF) != uint32_t(target.second) || !(status & 0x100))
      TB_ERROR(env.cycle(), "flip_recycle: eye %d FLIP_STATUS 0x%03x, expected band %d with FLIP_PENDING", eye, status,
               target.second);
    current[eye] = next;
    flips.push_back({eye, target.first, target.second, next});
  }

  bench.run_checked(frames);
  bench.report_memory();
  if (env.aborted()) return;

  // Each flip band read its new buffer from its first line
  int per_eye[2] = {0, 0};
  for (const auto& [eye, frame, band, buffer] : flips) {
    uint64_t base = 0;
    if (!predictor.band_buffer(eye, frame, band, &base) || base != buffers[eye].base[buffer] ||
        !predictor.restarts(eye, frame, band))
      TB_ERROR(env.cycle(), "flip_recycle: eye %d band %d of frame %d did not take buffer %d with a restart", eye, band,
               frame, buffer);
    ++per_eye[eye];
  }
  for (int eye = 0; eye < 2; ++eye) {
    uint32_t replaced = env.read(reg::eye(eye, reg::kFlipReplaced));
    TB_INFO("flip_recycle: eye %d took %d flips, FLIP_REPLACED %u", eye, per_eye[eye], replaced);
    if (per_eye[eye] < 4)
      TB_ERROR(env.cycle(), "flip_recycle: eye %d took %d flips, four are needed to recycle a buffer number", eye,
               per_eye[eye]);
    if (replaced != 0) TB_ERROR(env.cycle(), "flip_recycle: eye %d FLIP_REPLACED %u, no flip was replaced", eye, replaced);
  }
}

// -----------------------------------------------------------------------------
// Warp path after missed lines forced by a latency burst, full-size pace
// -----------------------------------------------------------------------------
TB_TEST(miss_recovery) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  const CaseFile& cases = context.cases;
  int        frames    = int(cases.number("frames", 1));
  uint32_t   lookahead = uint32_t(cases.number("lookahead", 6));
  predictor.allow_copy_above = true;

  reset_block(env, predictor);
  for (int eye = 0; eye < 2; ++eye) bench.load(eye);
  for (int eye = 0; eye < 2; ++eye) program_eye(env, predictor, eye, bench.setup[eye]);
  for (int eye = 0; eye < 2; ++eye) {
    env.write(reg::eye(eye, reg::kLookahead), lookahead);
    enable_eye(env, predictor, eye, bench.setup[eye]);
    env.run(uint64_t(cases.number("stagger", 1000)));
  }

  // Head turning slowly near max_degrees, opposite on the two eyes
  double max_degrees = cases.real("max_degrees", 20.0), per_band = cases.real("degrees_per_band", 0.0114);
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = frames;
  feeder.make       = [&](int eye, int frame, int band) {
    double degrees = max_degrees - per_band * double(frame * predictor.bands(eye) + band);
    return vgm::rotation_homography((eye ? -1.0 : 1.0) * degrees, bench.setup[eye].src_width / 2.0,
                                    bench.setup[eye].src_height / 2.0);
  };
  feeder.attach(both_eyes());

  // Latency burst on both eyes, opening JOB_LEAD before the given line's slot
  std::vector<double> slow  = cases.list("slow_latency");
  int      slow_min = slow.size() == 2 ? int(slow[0]) : 700, slow_max = slow.size() == 2 ? int(slow[1]) : 1200;
  int      line     = int(cases.number("slow_line", 40));
  uint64_t window   = uint64_t(cases.number("slow_cycles", 4000));
  int      settle   = int(cases.number("settle_lines", int(lookahead) + 2));
  uint64_t open[2], close[2], settled[2];
  for (int eye = 0; eye < 2; ++eye) {
    open[eye]    = predictor.slot_cycle(eye, 0, line) - uint64_t(bench.setup[eye].job_lead);
    close[eye]   = open[eye] + window;
    settled[eye] = close[eye] + uint64_t(slow_max) + uint64_t(settle) * uint64_t(bench.setup[eye].h_total);
  }
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    for (int eye = 0; eye < 2; ++eye) {
      bool inside = info.cycle >= open[eye] && info.cycle < close[eye];
      env.axi.config().eye_latency_min[eye] = inside ? slow_min : -1;
      env.axi.config().eye_latency_max[eye] = inside ? slow_max : -1;
    }
  });

  // MISSED_LINES once every line slotted before the settling point has been counted
  uint32_t at_settle[2] = {0, 0};
  uint64_t last_settle  = std::max(settled[0], settled[1]);
  env.run_until([&] { return env.cycle() >= last_settle; }, bench.frame_cycles(0) * 2, "settling point");
  for (int eye = 0; eye < 2; ++eye) at_settle[eye] = env.read(reg::eye(eye, reg::kMissedLines));

  bench.run_checked(frames);
  bench.report_memory();
  if (env.aborted()) return;

  for (int eye = 0; eye < 2; ++eye) {
    const PredictorStats& stats = predictor.stats(eye);
    uint32_t counted = env.read(reg::eye(eye, reg::kMissedLines));
    int before = 0, during = 0, after = 0, last_missed = -1;
    for (const auto& [frame, missed] : stats.copy_above) {
      uint64_t slot = predictor.slot_cycle(eye, frame, missed);
      if (slot < open[eye])
        ++before;
      else if (slot < settled[eye])
        ++during;
      else
        ++after;
      last_missed = frame * bench.setup[eye].v_active + missed;
    }
    int settle_line = 0;
    while (settle_line < bench.setup[eye].v_active && predictor.slot_cycle(eye, 0, settle_line) < settled[eye])
      ++settle_line;
    TB_INFO("miss_recovery eye %d: latency %d to %d cycles from %llu to %llu, settling point %llu (%d lines after the "
            "last slow response can arrive)", eye, slow_min, slow_max, (unsigned long long)open[eye],
            (unsigned long long)close[eye], (unsigned long long)settled[eye], settle);
    TB_INFO("miss_recovery eye %d: %d lines missed before the burst, %d in the burst and settling, %d after; "
            "MISSED_LINES %u at the settling point and %u at the end; last missed line %d, first line after the "
            "settling point %d",
            eye, before, during, after, at_settle[eye], counted, last_missed, settle_line);
    if (during == 0)
      TB_ERROR(env.cycle(), "miss_recovery: eye %d missed no line in the burst, the case proves nothing", eye);
    if (before != 0 || after != 0)
      TB_ERROR(env.cycle(), "miss_recovery: eye %d missed %d lines before the burst and %d after the settling point",
               eye, before, after);
    if (counted != at_settle[eye])
      TB_ERROR(env.cycle(), "miss_recovery: eye %d MISSED_LINES went from %u at the settling point to %u", eye,
               at_settle[eye], counted);
  }
}

// -----------------------------------------------------------------------------
// FLIP_LEAD left at its reset value takes the next band boundary
// -----------------------------------------------------------------------------
TB_TEST(flip_lead_default) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        band      = int(context.cases.number("flip_band", 2));
  uint64_t   ahead     = uint64_t(context.cases.number("arm_before", 1000));

  reset_block(env, predictor);
  for (int eye = 0; eye < 2; ++eye) {
    uint32_t lead = env.read(reg::eye(eye, reg::kFlipLead));
    if (lead != 0) TB_ERROR(env.cycle(), "flip_lead_default: eye %d FLIP_LEAD reads 0x%08x after reset, expected 0", eye, lead);
  }
  load_mesh(context, bench.setup[0], bench.setup[0].mesh_base, bench.setup[0].mesh);
  Buffers buffers =
      load_buffers(bench, 0, {context.cases.text("content_a", "ramp"), context.cases.text("content_b", "zoneplate")});
  program_eye(env, predictor, 0, bench.setup[0], false);
  enable_eye(env, predictor, 0, bench.setup[0]);
  bench.queue_poses(1);

  uint64_t taken  = arm_at(bench, 0, buffers.base[1], predictor.issue_cycle(0, 0, band) - ahead);
  auto     target = predictor.flip_band(0, taken);
  uint32_t status = env.read(reg::eye(0, reg::kFlipStatus));
  TB_INFO("flip_lead_default: armed at %llu, %llu cycles before band %d issues; flip band %d of frame %d predicted, "
          "FLIP_STATUS 0x%03x", (unsigned long long)taken, (unsigned long long)ahead, band, target.second, target.first,
          status);
  if (target != std::make_pair(0, band))
    TB_ERROR(env.cycle(), "flip_lead_default: predictor gives flip band %d of frame %d, expected band %d of frame 0",
             target.second, target.first, band);
  if (status != (0x100u | uint32_t(band)))
    TB_ERROR(env.cycle(), "flip_lead_default: FLIP_STATUS 0x%03x, expected band %d with FLIP_PENDING", status, band);

  // The flip band's lines against the model
  int last_line = (band + 1) * vgm::kBandLines - 1;
  env.run_until([&] { return predictor.stats(0).line_done.count({0, last_line}) != 0; }, bench.frame_cycles(0),
                "the flip band's last line on the stream");
  predictor.final_checks(0);
  bench.check_integrity({0});
  if (env.aborted()) return;
  uint64_t base = 0;
  if (!predictor.band_buffer(0, 0, band, &base) || base != buffers.base[1])
    TB_ERROR(env.cycle(), "flip_lead_default: band %d did not read the new buffer", band);
  if (predictor.stats(0).copy_above_lines != 0)
    TB_ERROR(env.cycle(), "flip_lead_default: %llu lines missed", (unsigned long long)predictor.stats(0).copy_above_lines);
}

}  // namespace tb
