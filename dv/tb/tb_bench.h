// =============================================================================
// tb_bench.h : common setup and checks of the top-level tests
// =============================================================================
#pragma once

#include <algorithm>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "tb_predict.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace tb {

inline std::vector<int> both_eyes() { return {0, 1}; }

// -----------------------------------------------------------------------------
// Common setup
// -----------------------------------------------------------------------------
struct Bench {
  TestContext&     context;
  Env&             env;
  Predictor        predictor;
  std::mt19937_64  random;
  EyeSetup         setup[2];
  uint16_t         seq[2] = {0, 0};
  bool             irq_allowed = false;  // set where a test enables interrupts
  bool             irq_seen    = false;

  explicit Bench(TestContext& test)
      : context(test), env(test.env), predictor(test.env), random(test.seed * 7919) {
    AxiMemConfig& memory = env.axi.config();
    std::vector<double> latency = test.cases.list("latency");
    if (latency.size() == 2) {
      memory.latency_min = int(latency[0]);
      memory.latency_max = int(latency[1]);
    }
    memory.arready_chance = test.cases.real("arready", memory.arready_chance);
    memory.rvalid_chance  = test.cases.real("rvalid", memory.rvalid_chance);
    memory.in_order       = test.cases.number("in_order", 0) != 0;
    for (int eye = 0; eye < 2; ++eye) {
      env.sink(eye).ready_chance = test.cases.real("tready", 1.0);
      env.sink(eye).stall_chance = test.cases.real("stall_chance", 0.0);
      env.sink(eye).stall_max    = int(test.cases.number("stall_max", 0));
      setup[eye]                 = eye_setup(test.cases, eye);
    }

    // IRQ_ENABLE stays zero unless a test sets it, so irq must stay low
    env.monitors.push_back([this](const TopPins& pins, const CycleInfo& info) {
      if (pins.axil.irq && !irq_allowed && !irq_seen) {
        irq_seen = true;
        TB_ERROR(info.cycle, "irq high with every interrupt disabled");
      }
    });
  }

  void load(int eye) {
    load_content(context, setup[eye]);
    load_mesh(context, setup[eye], setup[eye].mesh_base, setup[eye].mesh);
  }

  void start(const std::vector<int>& eyes, uint64_t stagger) {
    for (int eye : eyes) program_eye(env, predictor, eye, setup[eye]);
    for (int eye : eyes) {
      enable_eye(env, predictor, eye, setup[eye]);
      env.run(stagger);
    }
  }

  // Both eyes enabled by one commit, so that no commit stays pending; their
  // band issues then differ only by JOB_LEAD
  void start_together() {
    for (int eye = 0; eye < 2; ++eye) program_eye(env, predictor, eye, setup[eye]);
    for (int eye = 0; eye < 2; ++eye)
      env.write(reg::eye(eye, reg::kEyeCtrl), 1u | (setup[eye].border_mode ? 2u : 0u));
    commit(env, predictor);
  }

  // Exact raster of each eye from its band-0 issue, with planned homographies
  bool calibrate(const std::vector<int>& eyes) {
    std::vector<vgm::Homography> homs[2];
    for (int eye : eyes)
      for (int band = 0; band < 9; ++band) homs[eye].push_back(plan_homography(pose_plan(eye), setup[eye], random));
    return tb::calibrate(env, predictor, eyes, homs, seq);
  }

  PosePlan pose_plan(int eye) const {
    PosePlan plan;
    plan.fraction          = context.cases.real("pose_fraction", plan.fraction);
    plan.max_degrees       = context.cases.real("max_degrees", plan.max_degrees);
    plan.max_shift         = context.cases.real("max_shift", plan.max_shift);
    plan.max_perspective   = context.cases.real("max_perspective", plan.max_perspective);
    plan.near90_from_frame =
        int(context.cases.number("near90_frame" + std::to_string(eye), context.cases.number("near90_frame", -1)));
    return plan;
  }

  // Planned poses of the running eyes over frames 0 to frames - 1
  void queue_poses(int frames) {
    std::vector<PoseXfer> poses;
    for (int eye = 0; eye < 2; ++eye) {
      if (!predictor.enabled(eye)) continue;
      auto plan =
          plan_poses(predictor, eye, 0, frames - 1, pose_plan(eye), setup[eye], random, seq[eye], env.cycle());
      poses.insert(poses.end(), plan.begin(), plan.end());
    }
    queue_sorted(env, poses);
  }

  uint64_t frame_cycles(int eye) const { return uint64_t(setup[eye].h_total) * setup[eye].v_total_90; }

  // Counter and interrupt summary against the predictor
  void check_counters(const std::vector<int>& eyes) {
    if (env.aborted()) return;
    for (int eye : eyes) {
      uint32_t missed  = env.read(reg::eye(eye, reg::kMissedLines));
      uint32_t rejects = env.read(reg::eye(eye, reg::kPoseRejects));
      // A line of a dropped frame may have missed its slot too, and is counted
      // though its chunks never reach the stream
      const PredictorStats& stats = predictor.stats(eye);
      uint64_t dropped_lines = stats.dropped_frames * uint64_t(setup[eye].v_active);
      if (missed < stats.copy_above_lines || missed > stats.copy_above_lines + dropped_lines)
        TB_ERROR(env.cycle(), "eye %d MISSED_LINES %u, copy-above lines on the stream %llu, lines of dropped frames %llu",
                 eye, missed, (unsigned long long)stats.copy_above_lines, (unsigned long long)dropped_lines);
      if (rejects != predictor.pose_rejects(eye))
        TB_ERROR(env.cycle(), "eye %d POSE_REJECTS %u, expected %llu", eye, rejects,
                 (unsigned long long)predictor.pose_rejects(eye));
    }
  }

  // EPOCH and COMMIT_ERRORS against the commits the predictor applied
  void check_commits() {
    if (env.aborted()) return;

    // Read away from a rollover, where a commit could apply between the read
    // and the prediction. A stopped eye has no rollover to come.
    env.run_until(
        [&] {
          for (int eye = 0; eye < 2; ++eye) {
            if (!predictor.enabled(eye)) continue;
            predictor.advance(eye, env.cycle());
            if (predictor.stopping(eye)) continue;
            int frame = predictor.next_band(eye).first;
            if (predictor.rollover_cycle(eye, frame + 1) < env.cycle() + 64) return false;
          }
          return true;
        },
        100000, "a cycle away from the rollovers");
    uint32_t errors = env.read(reg::kCommitErrors);
    uint32_t epoch  = env.read(reg::kEpoch);
    predictor.advance(0, env.cycle());
    predictor.advance(1, env.cycle());
    if (epoch != predictor.epoch_count())
      TB_ERROR(env.cycle(), "EPOCH %u, commits applied %u", epoch, predictor.epoch_count());
    if (errors != predictor.commit_errors())
      TB_ERROR(env.cycle(), "COMMIT_ERRORS %u, commits refused while pending %llu", errors,
               (unsigned long long)predictor.commit_errors());
  }

  void check_poisoned(const std::vector<int>& eyes) {
    if (env.aborted()) return;
    for (int eye : eyes) {
      uint32_t counted = env.read(reg::eye(eye, reg::kPoisonedPixels));
      if (counted != predictor.stats(eye).poisoned_pixels)
        TB_ERROR(env.cycle(), "eye %d POISONED_PIXELS %u, poisoned pixels of the coded lines %llu", eye, counted,
                 (unsigned long long)predictor.stats(eye).poisoned_pixels);
    }
  }

  void check_dropped(const std::vector<int>& eyes) {
    if (env.aborted()) return;
    for (int eye : eyes) {
      uint32_t counted = env.read(reg::eye(eye, reg::kDroppedFrames));
      if (counted != predictor.stats(eye).dropped_frames)
        TB_ERROR(env.cycle(), "eye %d DROPPED_FRAMES %u, frames missing from the stream %llu", eye, counted,
                 (unsigned long long)predictor.stats(eye).dropped_frames);
    }
  }

  // Zero torn frames and zero decoder desyncs
  void check_integrity(const std::vector<int>& eyes) {
    for (int eye : eyes) {
      const PredictorStats& stats = predictor.stats(eye);
      std::string torn;
      for (int frame : stats.torn_frames) torn += " " + std::to_string(frame);
      TB_INFO("integrity eye %d: %zu torn frames%s%s, %llu frames with two epochs, %llu decoder desyncs", eye,
              stats.torn_frames.size(), torn.empty() ? "" : " (frames", torn.empty() ? "" : (torn + ")").c_str(),
              (unsigned long long)stats.epoch_splits, (unsigned long long)stats.decode_mismatches);
      if (!stats.torn_frames.empty() || stats.epoch_splits || stats.decode_mismatches)
        TB_ERROR(env.cycle(), "eye %d: %zu torn frames, %llu decoder desyncs", eye, stats.torn_frames.size(),
                 (unsigned long long)stats.decode_mismatches);
    }
  }

  // Both eyes for the given frames against the model, then the counters and
  // the integrity of every frame
  void run_checked(int frames) {
    run_frames(env, predictor, both_eyes(), frames, frame_cycles(0) * uint64_t(frames + 2));
    predictor.final_checks(frames);
    check_counters(both_eyes());
    check_integrity(both_eyes());
  }

  // Write accepted at an exact cycle with AW and W together; false if it
  // was not. The cycles from presenting a write to its acceptance are
  // measured once on IRQ_STATUS, where writing zero changes nothing.
  int write_delay = -1;

  AxiLiteOpPtr write_at(uint32_t address, uint32_t data, uint64_t cycle, bool* on_time = nullptr) {
    int    skew  = env.axil.channel_skew_max;
    double ready = env.axil.ready_chance;
    env.axil.channel_skew_max = 0;
    env.axil.ready_chance     = 1.0;
    if (write_delay < 0) {
      uint64_t     at    = env.cycle() + 2;
      AxiLiteOpPtr probe = env.axil.queue_write(reg::kIrqStatus, 0, 0xF, 0, at);
      env.run_until([&] { return probe->done; }, 2000, "write delay probe");
      write_delay = probe->done ? int(probe->accept_cycle - at) : 0;
      TB_INFO("bench: writes are taken %d cycles after they are presented", write_delay);
    }
    uint64_t     present = cycle > uint64_t(write_delay) ? cycle - uint64_t(write_delay) : cycle;
    AxiLiteOpPtr op      = env.axil.queue_write(address, data, 0xF, -1, present);
    env.run_until([&] { return op->done; }, cycle > env.cycle() ? cycle - env.cycle() + 2000 : 2000, "timed write");
    env.axil.channel_skew_max = skew;
    env.axil.ready_chance     = ready;
    if (on_time) *on_time = op->done && op->accept_cycle == cycle;
    return op;
  }

  void report_memory() {
    const AxiMemStats& stats = env.axi.stats();
    TB_INFO("memory: fills %llu/%llu, mesh bursts %llu/%llu, beats %llu, interleaved %llu, reordered %llu, "
            "peak outstanding %zu, unmapped beats %llu",
            (unsigned long long)stats.fills[0], (unsigned long long)stats.fills[1],
            (unsigned long long)stats.mesh_bursts[0], (unsigned long long)stats.mesh_bursts[1],
            (unsigned long long)stats.beats, (unsigned long long)stats.interleaved,
            (unsigned long long)stats.reordered, stats.max_outstanding, (unsigned long long)stats.unmapped_beats);
  }
};

// -----------------------------------------------------------------------------
// Pose source that follows the raster band by band
// -----------------------------------------------------------------------------
// Sends one pose per chosen band at the middle of its window, computed when
// the window opens, so that refresh changes and flips are followed.
struct PoseFeeder {
  Bench&   bench;
  double   fraction = 0.5;
  double   point    = 0.5;   // position in the window
  int      last_frame = 1 << 30;
  // Homography for a band, from the eye, frame and band
  std::function<vgm::Homography(int, int, int)> make;
  std::pair<int, int> next[2] = {{0, 0}, {0, 0}};
  bool     running[2] = {false, false};
  uint64_t sent = 0;

  explicit PoseFeeder(Bench& owner) : bench(owner) {}

  void attach(const std::vector<int>& eyes) {
    for (int eye : eyes) {
      running[eye] = true;
      next[eye]    = bench.predictor.next_band(eye);
    }
    bench.env.monitors.push_back([this](const TopPins&, const CycleInfo& info) { tick(info.cycle); });
  }

  void tick(uint64_t cycle) {
    Predictor& predictor = bench.predictor;
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (int eye = 0; eye < 2; ++eye) {
      if (!running[eye] || next[eye].first > last_frame) continue;
      auto [frame, band] = next[eye];
      uint64_t close = predictor.issue_cycle(eye, frame, band);
      uint64_t open  = band == 0 ? predictor.rollover_cycle(eye, frame) : predictor.issue_cycle(eye, frame, band - 1);
      uint64_t when  = open + uint64_t(double(close - open) * point);
      if (cycle < when && close > cycle + 32) continue;
      if (close > cycle + 32 && unit(bench.random) < fraction) {
        vgm::Homography hom = make ? make(eye, frame, band) : plan_homography(bench.pose_plan(eye), bench.setup[eye], bench.random);
        bench.env.pose.queue(make_pose(eye, band, ++bench.seq[eye], hom, cycle));
        ++sent;
      }
      if (++next[eye].second == predictor.bands(eye)) next[eye] = {frame + 1, 0};
    }
  }
};

// Buffers of one eye at 32 MiB spacing, each with its own content and render
// pose
struct Buffers {
  uint64_t base[3]    = {};
  double   degrees[3] = {};
  int      count      = 0;
};

inline Buffers load_buffers(Bench& bench, int eye, const std::vector<std::string>& contents, double spread = 0.0) {
  Buffers buffers;
  buffers.count = int(contents.size());
  for (int k = 0; k < buffers.count; ++k) {
    EyeSetup buffer    = bench.setup[eye];
    buffer.buffer_base = bench.setup[eye].buffer_base + 0x2000000ull * uint64_t(k);
    buffer.content     = contents[size_t(k)];
    buffers.base[k]    = buffer.buffer_base;
    buffers.degrees[k] = spread * (k % 2 ? -1.0 : 1.0) * (1 + k / 2);
    load_content(bench.context, buffer);
  }
  return buffers;
}

// FRAME_COUNT and, where asked, FRAME_CRC of the last complete frame
inline void check_frame_registers(Bench& bench, bool crc) {
  Env& env = bench.env;
  env.run(50);
  for (int eye = 0; eye < 2 && !env.aborted(); ++eye) {
    const PredictorStats& stats = bench.predictor.stats(eye);
    uint32_t count = env.read(reg::eye(eye, reg::kFrameCount));
    if (count != uint32_t(stats.frames_done))
      TB_ERROR(env.cycle(), "eye %d FRAME_COUNT %u, frames on the stream %d", eye, count, stats.frames_done);
    if (!crc) continue;
    uint32_t value = env.read(reg::eye(eye, reg::kFrameCrc));
    if (value != stats.last_frame_crc)
      TB_ERROR(env.cycle(), "eye %d FRAME_CRC 0x%08x, CRC-32 of the model's last frame 0x%08x", eye, value,
               stats.last_frame_crc);
  }
}

// Eye 0 over a number of frames with one register written and committed after
// the start, so that it takes effect at the first rollover, checked against
// the model
inline void run_eye0_with_commit(Bench& bench, int frames, uint32_t address, uint32_t value) {
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  bench.start({0}, 1000);
  bench.queue_poses(frames);
  env.write(address, value);
  commit(env, predictor);

  run_frames(env, predictor, {0}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_counters({0});
  bench.check_integrity({0});
  check_frame_registers(bench, true);
}


}  // namespace tb
