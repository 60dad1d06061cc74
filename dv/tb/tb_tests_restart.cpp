// =============================================================================
// tb_tests_restart.cpp : eye stopped and enabled again
// =============================================================================
#include <algorithm>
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

// Mesh burst of one eye from its address to its last beat
struct MeshBurst {
  uint64_t address = 0;
  int      beats   = 0;
  uint64_t accept  = 0;
  uint64_t done    = ~0ull;
};

// First frame of a raster, its start cycle and the slot of its line 0
struct RasterStart {
  int      eye = 0, frame = 0;
  uint64_t cycle = 0, slot = 0;
};

// Disabling COMMIT placed so that the eyes it stops take it at their next
// rollovers, the target eye last, and so that no other eye takes it later
struct StopPlan {
  std::vector<int> eyes;
  int              target = 0;
  uint64_t         commit = 0;
  uint64_t         rollover[2] = {0, 0};  // rollover that takes ENABLE clear
  uint64_t         stop[2]     = {0, 0};  // first blanking line after it
  int              frame[2]    = {0, 0};  // last frame run
};

// -----------------------------------------------------------------------------
// Common run of the restart tests
// -----------------------------------------------------------------------------
class RestartRun {
 public:
  Bench                    bench;
  Env&                     env;
  Predictor&               predictor;
  const CaseFile&          cases;
  PoseFeeder               feeder;
  std::vector<int>         eyes;
  LineLog                  logs[2];
  std::vector<MeshBurst>   mesh[2];
  std::vector<RasterStart> starts;

  RestartRun(TestContext& context, const std::vector<int>& running)
      : bench(context), env(bench.env), predictor(bench.predictor), cases(context.cases), feeder(bench),
        eyes(running) {
    for (int eye = 0; eye < 2; ++eye) border_[eye] = bench.setup[eye].border_mode ? 2u : 0u;
    feeder.fraction = cases.real("pose_fraction", 1.0);
  }

  // Reset, programming and the enabling COMMIT, at a given cycle when at is
  // not zero. Exact starts program with AW and W together and BREADY high.
  void start(uint64_t at) {
    reset_block(env, predictor);
    for (int eye : eyes) bench.load(eye);
    int    skew  = env.axil.channel_skew_max;
    double ready = env.axil.ready_chance;
    if (at) {
      env.axil.channel_skew_max = 0;
      env.axil.ready_chance     = 1.0;
    }
    for (int eye : eyes) program_eye(env, predictor, eye, bench.setup[eye]);
    env.axil.channel_skew_max = skew;
    env.axil.ready_chance     = ready;
    watch();
    set_enable(eyes, true);
    if (at)
      commit_at(at, "starting the eyes");
    else
      commit(env, predictor);
    for (int eye : eyes) note_start(eye, 0);
  }

  // Shadow ENABLE of the given eyes, for the next COMMIT
  void set_enable(const std::vector<int>& which, bool enable) {
    for (int eye : which) env.write(reg::eye(eye, reg::kEyeCtrl), (enable ? 1u : 0u) | border_[eye]);
  }

  AxiLiteOpPtr commit_at(uint64_t cycle, const char* what) {
    bool         on_time = false;
    AxiLiteOpPtr op      = bench.write_at(reg::kCtrl, 1, cycle, &on_time);
    if (!op->done) return op;
    int expected = predictor.commit_response(op->accept_cycle);
    if (op->resp != expected)
      TB_ERROR(env.cycle(), "restart: COMMIT %s at %llu answered %u, expected %d", what,
               (unsigned long long)op->accept_cycle, op->resp, expected);
    if (!on_time)
      TB_ERROR(env.cycle(), "restart: COMMIT %s taken at %llu, planned for %llu", what,
               (unsigned long long)op->accept_cycle, (unsigned long long)cycle);
    return op;
  }

  // Runs until the eye has taken ENABLE clear at the rollover after frame
  bool await_stopping(int eye, int frame) {
    env.run_until(
        [&] {
          predictor.advance(eye, env.cycle());
          return predictor.stopping(eye);
        },
        bench.frame_cycles(eye) * 2, "the disabling rollover");
    if (env.aborted()) return false;
    if (predictor.next_band(eye) != std::make_pair(frame + 1, 0))
      TB_ERROR(env.cycle(), "restart: eye %d stops before frame %d, expected before frame %d", eye,
               predictor.next_band(eye).first, frame + 1);
    int last = predictor.next_band(eye).first - 1;
    TB_INFO("restart: eye %d takes ENABLE clear at %llu and stops at %llu after frame %d", eye,
            (unsigned long long)predictor.rollover_cycle(eye, last + 1), (unsigned long long)predictor.stop_cycle(eye),
            last);
    return true;
  }

  // Runs until the eye's raster has started again with the given frame
  bool await_start(int eye, int frame) {
    env.run_until(
        [&] {
          predictor.advance(eye, env.cycle());
          return !predictor.stopping(eye);
        },
        bench.frame_cycles(eye) * 2, "the restart");
    if (env.aborted()) return false;
    if (predictor.next_band(eye) != std::make_pair(frame, 0))
      TB_ERROR(env.cycle(), "restart: eye %d starts again with frame %d, expected frame %d", eye,
               predictor.next_band(eye).first, frame);
    note_start(eye, predictor.next_band(eye).first);
    return true;
  }

  // ---------------------------------------------------------------------------
  // Placement of a disabling COMMIT
  // ---------------------------------------------------------------------------
  // The next rollover of each running eye after a cycle is constant between
  // two rollovers of either eye. The first such interval at or after from in
  // which the eye of the stopping set that rolls last rolls no earlier than
  // any other running eye gives the COMMIT cycle, at least lead cycles before
  // that rollover. The COMMIT is kept off the rollover cycles themselves.
  bool plan_stop(const std::vector<int>& which, uint64_t from, uint64_t lead, bool earliest, StopPlan* plan) {
    if (!wait_commit_clear(env, predictor, bench.frame_cycles(0) * 4)) return false;
    from = std::max(from, env.cycle() + 24);
    std::vector<int> running;
    for (int eye : eyes)
      if (predictor.enabled(eye) && !predictor.stopping(eye)) running.push_back(eye);
    for (int eye : which)
      if (std::find(running.begin(), running.end(), eye) == running.end()) {
        TB_ERROR(env.cycle(), "restart: eye %d is not running and cannot be stopped", eye);
        return false;
      }

    // Rollovers of the running eyes over the next frames
    std::map<int, std::vector<std::pair<uint64_t, int>>> rolls;  // cycle and the frame it ends
    std::vector<uint64_t> events = {from};
    for (int eye : running) {
      int next = predictor.next_band(eye).first;
      for (int frame = next; frame < next + 6; ++frame) {
        uint64_t cycle = predictor.rollover_cycle(eye, frame + 1);
        rolls[eye].push_back({cycle, frame});
        if (cycle > from) events.push_back(cycle);
      }
    }
    std::sort(events.begin(), events.end());

    for (size_t k = 0; k + 1 < events.size(); ++k) {
      uint64_t low = events[k] + (k ? 1 : 0), high = events[k + 1];
      uint64_t next[2] = {0, 0};
      int      ends[2] = {0, 0};
      for (int eye : running)
        for (const auto& [cycle, frame] : rolls[eye])
          if (cycle > events[k]) {
            next[eye] = cycle;
            ends[eye] = frame;
            break;
          }
      uint64_t last = 0;
      for (int eye : running) last = std::max(last, next[eye]);
      std::vector<int> targets;
      for (int eye : which)
        if (next[eye] == last) targets.push_back(eye);
      if (targets.empty() || last < lead + low) continue;
      uint64_t latest = std::min(high - 1, last - lead);
      if (latest < low || (!earliest && latest < low + 200)) continue;

      plan->eyes   = which;
      plan->target = targets[size_t(bench.random() % targets.size())];
      plan->commit = earliest ? low : low + bench.random() % (latest - low + 1);
      for (int eye : which) {
        plan->rollover[eye] = next[eye];
        plan->frame[eye]    = ends[eye];
        plan->stop[eye]     = predictor.slot_cycle(eye, ends[eye], predictor.frame_config(eye, ends[eye]).v_active);
      }
      return true;
    }
    TB_ERROR(env.cycle(), "restart: no cycle from %llu for a disabling COMMIT", (unsigned long long)from);
    return false;
  }

  // Disabling COMMIT as planned, then the shadow ENABLE set again
  bool stop(const StopPlan& plan) {
    set_enable(plan.eyes, false);
    commit_at(plan.commit, "disabling");
    set_enable(plan.eyes, true);
    return !env.aborted();
  }

  // Cycle after which a stopped eye enabled by a COMMIT at cycle starts
  static uint64_t start_after(const StopPlan& plan, int eye, uint64_t cycle) {
    return cycle <= plan.stop[eye] ? plan.stop[eye] + 1 : cycle + 1;
  }

  // Enabling COMMIT, then each eye's start against the rule of the raster
  bool restart(const StopPlan& plan, uint64_t cycle) {
    commit_at(cycle, "enabling");
    for (int eye : plan.eyes) {
      if (!await_start(eye, plan.frame[eye] + 1)) return false;
      uint64_t start = starts.back().cycle, expected = start_after(plan, eye, cycle);
      if (start != expected)
        TB_ERROR(env.cycle(), "restart: eye %d enabled at %llu, stop at %llu: predicted start %llu, expected %llu",
                 eye, (unsigned long long)cycle, (unsigned long long)plan.stop[eye], (unsigned long long)start,
                 (unsigned long long)expected);
    }
    return !env.aborted();
  }

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  size_t mesh_outstanding(int eye, uint64_t cycle) const {
    size_t count = 0;
    for (const MeshBurst& burst : mesh[eye]) count += burst.accept <= cycle && burst.done > cycle;
    return count;
  }

  // Rows 0 and 1 of a started frame are read from the frame's mesh base
  // between its raster start and the slot of its line 0
  void check_start_reads(const RasterStart& start) {
    const FrameConfig& config = predictor.frame_config(start.eye, start.frame);
    std::vector<std::pair<uint64_t, uint64_t>> spans;
    for (const MeshBurst& burst : mesh[start.eye])
      if (burst.accept >= start.cycle && burst.accept < start.slot)
        spans.push_back({burst.address, burst.address + 32ull * uint64_t(burst.beats)});
    std::sort(spans.begin(), spans.end());

    uint64_t bytes = 16ull * uint64_t(vgm::mesh_columns(config.h_active));
    for (int row = 0; row < 2; ++row) {
      uint64_t low = config.mesh_base + uint64_t(row) * config.mesh_pitch, reach = low;
      for (const auto& [begin, end] : spans)
        if (begin <= reach && end > reach) reach = end;
      if (reach < low + bytes)
        TB_ERROR(start.slot, "restart: eye %d frame %d started at %llu: mesh row %d at 0x%llx not read before the "
                 "slot of line 0 at %llu (%zu mesh bursts of the eye in between)", start.eye, start.frame,
                 (unsigned long long)start.cycle, row, (unsigned long long)low, (unsigned long long)start.slot,
                 spans.size());
    }
    TB_INFO("restart: eye %d frame %d started at %llu, %zu mesh bursts before the slot of line 0 at %llu", start.eye,
            start.frame, (unsigned long long)start.cycle, spans.size(), (unsigned long long)start.slot);
  }

  // Every frame against the model, then counters, epochs, frame registers,
  // interrupt bits, mesh reads and the raster of each stream
  void finish(const int frames[2]) {
    int least = 1 << 30;
    for (int eye : eyes) least = std::min(least, frames[eye]);
    env.run_until(
        [&] {
          for (int eye : eyes)
            if (predictor.stats(eye).frames_done < frames[eye]) return false;
          return true;
        },
        bench.frame_cycles(0) * uint64_t(frames[0] + frames[1] + 4), "frames on the panel streams");
    predictor.final_checks(least);
    for (int eye : eyes)
      if (predictor.stats(eye).frames_done < frames[eye])
        TB_ERROR(env.cycle(), "restart: eye %d delivered %d frames, expected %d", eye,
                 predictor.stats(eye).frames_done, frames[eye]);
    bench.check_counters(eyes);
    bench.check_dropped(eyes);
    bench.check_integrity(eyes);
    bench.check_commits();
    check_frame_registers(bench, true);
    if (env.aborted()) return;

    // Line-missed bits, set by missed lines only
    uint32_t irq = env.read(reg::kIrqStatus);
    for (int eye : eyes) {
      bool missed = predictor.stats(eye).copy_above_lines != 0;
      if (bool(irq >> eye & 1) != missed)
        TB_ERROR(env.cycle(), "restart: IRQ_STATUS 0x%03x, eye %d line-missed bit %u with %llu copy-above lines", irq,
                 eye, irq >> eye & 1, (unsigned long long)predictor.stats(eye).copy_above_lines);
    }

    if (!unchecked_.empty())
      TB_ERROR(env.cycle(), "restart: the slot of line 0 after the start at %llu was never reached",
               (unsigned long long)unchecked_.front().cycle);
    for (int eye : eyes) {
      for (const auto& [frame, lines] : logs[eye].frames)
        TB_INFO("restart: eye %d frame %d, %d coded and %d copy-above lines", eye, frame, lines.coded, lines.copied);
      // A raster started a cycle early or late shifts every later line
      std::string delays;
      for (const auto& [cycles, lines] : logs[eye].delays)
        delays += " " + std::to_string(cycles) + " (" + std::to_string(lines) + " lines)";
      TB_INFO("restart: eye %d slot to first beat:%s", eye, delays.c_str());
      if (logs[eye].delays.size() != 1)
        TB_ERROR(env.cycle(), "restart: eye %d coded lines reach the stream at %zu different delays from their slots",
                 eye, logs[eye].delays.size());
    }
  }

 private:
  uint32_t                   border_[2] = {0, 0};
  std::map<uint16_t, size_t> open_mesh_;  // ARID to its burst
  std::vector<RasterStart>   unchecked_;  // starts whose line 0 has not been slotted

  void note_start(int eye, int frame) {
    starts.push_back({eye, frame, predictor.rollover_cycle(eye, frame), predictor.slot_cycle(eye, frame, 0)});
    unchecked_.push_back(starts.back());
  }

  void watch() {
    // Lines per frame on each stream
    for (int eye : eyes) {
      auto forward = env.sink(eye).on_chunk;
      env.sink(eye).on_chunk = [this, forward, eye](const Chunk& chunk) {
        LineLog& log = logs[eye];
        if (chunk.user.start_of_frame) ++log.frame;
        forward(chunk);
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

    // Mesh bursts on the read channel
    env.monitors.push_back([this](const TopPins& pins, const CycleInfo& info) {
      if (info.in_reset) return;
      const AxiReadPins& axi = pins.axi;
      if (axi.rvalid && axi.rready && axi.rlast && (axi.rid & kIdMesh)) {
        auto found = open_mesh_.find(axi.rid);
        if (found != open_mesh_.end()) {
          mesh[id_eye(axi.rid)][found->second].done = info.cycle;
          open_mesh_.erase(found);
        }
      }
      if (axi.arvalid && axi.arready && (axi.arid & kIdMesh)) {
        int eye = id_eye(axi.arid);
        open_mesh_[axi.arid] = mesh[eye].size();
        mesh[eye].push_back({axi.araddr, axi.arlen + 1, info.cycle});
      }

      // Mesh reads of each started frame, at the slot of its line 0
      for (size_t k = 0; k < unchecked_.size();)
        if (unchecked_[k].slot <= info.cycle) {
          check_start_reads(unchecked_[k]);
          unchecked_.erase(unchecked_.begin() + long(k));
        } else {
          ++k;
        }
    });

    // Poses follow the bands of running eyes, from band 0 of a restarted frame
    env.monitors.push_back([this](const TopPins&, const CycleInfo& info) {
      for (int eye : eyes) {
        predictor.advance(eye, info.cycle + 1);
        bool live = predictor.enabled(eye) && !predictor.stopping(eye);
        if (live && !feeder.running[eye]) feeder.next[eye] = predictor.next_band(eye);
        feeder.running[eye] = live;
      }
    });
    feeder.attach(eyes);
  }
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
  const CaseFile& cases    = context.cases;
  bool            pair     = cases.number("eyes", 1) == 2;
  RestartRun      run(context, pair ? both_eyes() : std::vector<int>{0});
  Env&            env       = run.env;
  Predictor&      predictor = run.predictor;
  int             frames    = int(cases.number("frames", 8));
  int             blanking  = int(cases.number("stop_blanking", 1));
  int             stopping  = int(cases.number("stop_stopping", 3));
  uint64_t        delay     = uint64_t(cases.number("restart_delay", 300));
  uint64_t        early     = uint64_t(cases.number("stopping_delay", 200));
  double          window    = cases.real("window_degrees", 0.0);
  vgm::Homography turn      = vgm::rotation_homography(window, run.bench.setup[0].src_width / 2.0,
                                                       run.bench.setup[0].src_height / 2.0);
  uint64_t        window_chunks = 0, window_differ = 0;

  run.start(0);
  if (env.aborted()) return;
  if (predictor.bands(0) < 2) TB_ERROR(env.cycle(), "restart: the case needs two bands per frame or more");

  // Band 0 chunks of the restarted frame that differ from the model
  if (window != 0.0) {
    auto forward = env.sink(0).on_chunk;
    env.sink(0).on_chunk = [&, forward](const Chunk& chunk) {
      uint64_t before = predictor.stats(0).mismatched;
      forward(chunk);
      if (run.logs[0].frame == stopping + 1 && chunk.user.line < vgm::kBandLines) {
        ++window_chunks;
        window_differ += predictor.stats(0).mismatched - before;
      }
    };
  }

  // Disabling COMMIT once band 0 of the frame has issued, so that the eye
  // takes it at the frame's last band and stops after the frame
  auto disable = [&](int frame) {
    uint64_t after = predictor.issue_cycle(0, frame, 0) + 100;
    env.run_until([&] { return env.cycle() >= after; }, run.bench.frame_cycles(0) * 4, "band 0 of the stopping frame");
    run.set_enable({0}, false);
    commit(env, predictor);
    return run.await_stopping(0, frame);
  };

  auto enable = [&](uint64_t at) {
    env.run_until([&] { return env.cycle() >= at; }, run.bench.frame_cycles(0) * 2, "the restart point");
    run.set_enable({0}, true);
    AxiLiteOpPtr op = commit(env, predictor);
    return op->accept_cycle;
  };

  // Restart in blanking, after the stop
  if (!disable(blanking)) return;
  uint64_t stop         = predictor.stop_cycle(0);
  uint64_t commit_cycle = enable(stop + delay);
  if (!run.await_start(0, blanking + 1)) return;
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
      run.set_enable({0}, true);
      in_commit        = env.pose.queue(make_pose(0, predictor.bands(0), ++run.bench.seq[0], turn, target));
      run.bench.seq[0] = uint16_t(run.bench.seq[0] - 0x4000);
      early_pose       = env.pose.queue(make_pose(0, 0, ++run.bench.seq[0], turn, target + 1));
      commit_cycle     = run.commit_at(target, "enabling eye 0")->accept_cycle;
      env.run_until([&] { return early_pose->done; }, stop > env.cycle() ? stop - env.cycle() : 1,
                    "the pose before the stop");
      if (env.aborted()) return;
      TB_INFO("restart: COMMIT taken at %llu, transfer for band %d taken at %llu, pose for band 0 of frame %d "
              "taken at %llu, %llu cycles before the stop", (unsigned long long)commit_cycle, predictor.bands(0),
              (unsigned long long)in_commit->accept_cycle, stopping + 1, (unsigned long long)early_pose->accept_cycle,
              (unsigned long long)(stop - early_pose->accept_cycle));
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

    if (!run.await_start(0, stopping + 1)) return;
    if (early_pose) run.feeder.next[0] = {stopping + 1, 1};
    uint64_t start = predictor.rollover_cycle(0, stopping + 1);
    TB_INFO("restart: enabled again at %llu, %llu cycles before the stop at %llu; frame %d starts at %llu",
            (unsigned long long)commit_cycle, (unsigned long long)(stop - commit_cycle), (unsigned long long)stop,
            stopping + 1, (unsigned long long)start);
    if (start != stop + 1)
      TB_ERROR(env.cycle(), "restart: frame %d starts at %llu, expected the cycle after the stop at %llu",
               stopping + 1, (unsigned long long)start, (unsigned long long)stop);
  }

  int counts[2] = {frames, pair ? frames : 0};
  run.finish(counts);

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
}

// -----------------------------------------------------------------------------
// Reported sequence at exact cycles
// -----------------------------------------------------------------------------
// Both eyes start together. Eye 0 takes ENABLE clear at a rollover and is
// enabled again after its stop. Then eye 1 is stopped, and eye 0 is stopped
// again and enabled again between its disabling rollover and its stop, so that
// it starts in the cycle after the stop. Every COMMIT is placed at the cycle
// the case gives, and the cycles that follow from them are compared with the
// ones the case lists.
void run_mesh_rows(TestContext& context) {
  RestartRun      run(context, both_eyes());
  Env&            env       = run.env;
  Predictor&      predictor = run.predictor;
  const CaseFile& cases     = context.cases;
  auto at = [&](const char* key) { return uint64_t(cases.number(key, 0)); };
  auto expect = [&](const char* key, uint64_t cycle, const char* what) {
    TB_INFO("restart: %s at %llu", what, (unsigned long long)cycle);
    if (cycle != at(key))
      TB_ERROR(env.cycle(), "restart: %s at %llu, the case lists %llu", what, (unsigned long long)cycle,
               (unsigned long long)at(key));
  };
  int first_stop = int(cases.number("stop_frame", 1));
  int other_stop = int(cases.number("other_stop_frame", 3));
  int last_stop  = int(cases.number("stop_again_frame", 4));

  run.start(at("start_commit"));
  if (env.aborted()) return;
  expect("start", predictor.rollover_cycle(0, 0), "eye 0 raster start");
  expect("start", predictor.rollover_cycle(1, 0), "eye 1 raster start");

  // Eye 0 enabled again after its stop
  run.set_enable({0}, false);
  run.commit_at(at("disable_commit"), "disabling eye 0");
  run.set_enable({0}, true);
  if (!run.await_stopping(0, first_stop)) return;
  expect("disable_rollover", predictor.rollover_cycle(0, first_stop + 1), "eye 0 takes ENABLE clear");
  expect("stop", predictor.stop_cycle(0), "eye 0 stops");
  run.commit_at(at("enable_commit"), "enabling eye 0");
  if (!run.await_start(0, first_stop + 1)) return;
  expect("restart", predictor.rollover_cycle(0, first_stop + 1), "eye 0 starts again");
  expect("restart_band0", predictor.issue_cycle(0, first_stop + 1, 0), "band 0 of the restarted frame issues");
  expect("restart_slot0", predictor.slot_cycle(0, first_stop + 1, 0), "line 0 of the restarted frame is slotted");

  // Eye 1 stopped, then eye 0 enabled again while it stops
  run.set_enable({1}, false);
  run.commit_at(at("stop_other_commit"), "disabling eye 1");
  if (!run.await_stopping(1, other_stop)) return;
  expect("other_stop", predictor.stop_cycle(1), "eye 1 stops");
  run.set_enable({0}, false);
  run.commit_at(at("disable_again_commit"), "disabling eye 0 again");
  run.set_enable({0}, true);
  if (!run.await_stopping(0, last_stop)) return;
  expect("disable_again_rollover", predictor.rollover_cycle(0, last_stop + 1), "eye 0 takes ENABLE clear again");
  expect("stop_again", predictor.stop_cycle(0), "eye 0 stops again");
  run.commit_at(at("enable_again_commit"), "enabling eye 0 again");
  if (!run.await_start(0, last_stop + 1)) return;
  expect("restart_again", predictor.rollover_cycle(0, last_stop + 1), "eye 0 starts again");

  int frames[2] = {last_stop + 3, other_stop + 1};
  run.finish(frames);
}

// -----------------------------------------------------------------------------
// Random stops and restarts
// -----------------------------------------------------------------------------
// Episodes stop both eyes, then both again or the one that rolls later within
// 64 cycles of their restart, then one eye alone, in turn. The enabling COMMIT
// is placed against the rollover and the stop of the eye that rolls last. Placements come from a shuffled
// list that holds each one once: the cycle right after the rollover, a random
// cycle before the stop, the cycles one before the stop, at it and one after
// it, one of two or three cycles either side, and a random delay after it.
enum Placement { kFirst, kBetween, kNear, kLong };

struct Episode {
  Placement placement = kLong;
  int       offset    = 0;  // from the stop, for kNear
};

void run_mesh_random(TestContext& context) {
  RestartRun      run(context, both_eyes());
  Env&            env       = run.env;
  Predictor&      predictor = run.predictor;
  const CaseFile& cases     = context.cases;
  auto&           random    = run.bench.random;
  int             episodes  = context.count ? context.count : int(cases.number("episodes", 7));
  uint64_t        long_min  = uint64_t(cases.number("long_min", 300));
  uint64_t        long_max  = uint64_t(cases.number("long_max", 2000));
  auto pick = [&](uint64_t low, uint64_t high) { return high <= low ? low : low + random() % (high - low + 1); };

  run.start(0);
  if (env.aborted()) return;
  for (int eye = 0; eye < 2; ++eye)
    TB_INFO("restart: eye %d %dx%d, %d mesh rows, frame of %llu cycles", eye, run.bench.setup[eye].h_active,
            run.bench.setup[eye].v_active, vgm::mesh_rows(run.bench.setup[eye].v_active),
            (unsigned long long)run.bench.frame_cycles(eye));

  std::vector<Episode> plan = {{kFirst}, {kBetween}, {kNear, -1}, {kNear, 0}, {kNear, 1}, {kLong}};
  plan.push_back({kNear, int(pick(2, 3)) * (random() % 2 ? 1 : -1)});
  std::shuffle(plan.begin(), plan.end(), random);

  const char* names[] = {"right after the rollover", "between the rollover and the stop", "near the stop",
                         "after the stop"};
  int         placed[4] = {}, soon = 0;
  std::string offsets;
  uint64_t    latest = 0;
  for (int episode = 0; episode < episodes && !env.aborted(); ++episode) {
    Episode chosen = plan[size_t(episode) % plan.size()];

    // Eyes to stop, and the earliest disabling COMMIT
    if (!wait_commit_clear(env, predictor, run.bench.frame_cycles(0) * 4)) return;
    std::vector<int> stopping;
    uint64_t         from  = env.cycle() + 24;
    bool             early = episode % 3 == 1;
    if (episode % 3 == 0) {
      stopping = both_eyes();
    } else if (early) {
      from = std::max(from, latest + pick(0, 40));
      int later = predictor.rollover_cycle(1, predictor.next_band(1).first + 1) >
                  predictor.rollover_cycle(0, predictor.next_band(0).first + 1);
      stopping = random() % 2 ? both_eyes() : std::vector<int>{later};
    } else {
      stopping = {int(random() % 2)};
    }

    StopPlan stop;
    if (!run.plan_stop(stopping, from, 100, early, &stop)) return;
    int      target   = stop.target;
    uint64_t rollover = stop.rollover[target], end = stop.stop[target];
    uint64_t cycle    = 0;
    switch (chosen.placement) {
      case kFirst: cycle = rollover + 1; break;
      case kBetween: cycle = pick(rollover + 2, end - 4); break;
      case kNear: cycle = uint64_t(int64_t(end) + chosen.offset); break;
      case kLong: cycle = end + pick(long_min, long_max); break;
    }
    if (!run.stop(stop) || !run.restart(stop, cycle)) return;

    ++placed[chosen.placement];
    if (chosen.placement == kNear) offsets += " " + std::to_string(chosen.offset);
    if (early && stop.commit > latest + 64)
      TB_ERROR(env.cycle(), "restart: episode %d disables again at %llu, %llu cycles after the last restart", episode,
               (unsigned long long)stop.commit, (unsigned long long)(stop.commit - latest));
    soon += early;
    std::string eyes, starts;
    for (size_t k = run.starts.size() - stop.eyes.size(); k < run.starts.size(); ++k) {
      eyes += " " + std::to_string(run.starts[k].eye);
      starts += " " + std::to_string(run.starts[k].cycle);
      latest = std::max(latest, run.starts[k].cycle);
    }
    TB_INFO("restart: episode %d, eyes%s stopped by a COMMIT at %llu%s; eye %d takes it at %llu and stops at %llu; "
            "enabled at %llu (%s, %+lld from the stop); raster starts%s",
            episode, eyes.c_str(), (unsigned long long)stop.commit, early ? " soon after the last restart" : "",
            target, (unsigned long long)rollover, (unsigned long long)end, (unsigned long long)cycle,
            names[chosen.placement], (long long)(int64_t(cycle) - int64_t(end)), starts.c_str());
  }
  if (env.aborted()) return;

  std::string summary;
  for (int kind = 0; kind < 4; ++kind)
    summary += std::string(kind ? ", " : "") + std::to_string(placed[kind]) + " " + names[kind];
  TB_INFO("restart: %d episodes: %s (offsets%s), %d disabling COMMITs within 64 cycles of the last restart",
          episodes, summary.c_str(), offsets.empty() ? " none" : offsets.c_str(), soon);

  int frames[2];
  for (int eye = 0; eye < 2; ++eye) frames[eye] = predictor.next_band(eye).first + 1;
  run.finish(frames);
}

// -----------------------------------------------------------------------------
// Slow memory around the stops of eye 0 and across a rollover of eye 1
// -----------------------------------------------------------------------------
// Each latency burst lasts slow_cycles. Eye 1 runs throughout, and its burst
// opens boundary_before cycles before its rollover into boundary_frame and
// lasts boundary_cycles, before_rollover and slow_cycles unless given. Eye 0
// is stopped twice: with a burst opening before_rollover cycles before its
// disabling rollover and enabled again restart_delay cycles after its stop,
// then with a burst opening before_stop cycles before its stop and enabled
// again stopping_delay cycles after the rollover. MESH_BASE of eye 0 moves to
// a second mesh while it stops the first time and back the second time, so
// that rows read before a stop cannot serve the restarted frame.
//
// A line may miss its slot from the opening of a burst up to its settling
// point: the last slow response, 520 cycles for the data-stage backlog of a
// missed line, and LOOKAHEAD + 2 line times for the trace and the pixel path
// to get ahead again. Every line slotted outside these windows is coded.
struct SlowWindow {
  int         eye = 0;
  uint64_t    open = 0, close = 0, settled = 0;
  std::string what;
};

void run_mesh_slow(TestContext& context) {
  RestartRun      run(context, both_eyes());
  Env&            env       = run.env;
  Predictor&      predictor = run.predictor;
  const CaseFile& cases     = context.cases;
  EyeSetup&       setup     = run.bench.setup[0];
  std::vector<double> slow  = cases.list("slow_latency");
  int             slow_min  = slow.size() == 2 ? int(slow[0]) : 1800;
  int             slow_max  = slow.size() == 2 ? int(slow[1]) : 2200;
  uint64_t        length    = uint64_t(cases.number("slow_cycles", 3000));
  uint64_t        before_rollover = uint64_t(cases.number("before_rollover", 300));
  uint64_t        before_stop     = uint64_t(cases.number("before_stop", 300));
  uint64_t        delay     = uint64_t(cases.number("restart_delay", 100));
  uint64_t        early     = uint64_t(cases.number("stopping_delay", 200));
  int             boundary  = int(cases.number("boundary_frame", 1));
  uint64_t        boundary_before = uint64_t(cases.number("boundary_before", int64_t(before_rollover)));
  uint64_t        boundary_length = uint64_t(cases.number("boundary_cycles", int64_t(length)));
  uint64_t        lookahead = 3;  // reset value, not written
  predictor.allow_copy_above = true;

  uint64_t meshes[2] = {setup.mesh_base, setup.mesh_base + 0x100000};
  load_mesh(context, setup, meshes[1], cases.text("mesh_other", "barrel_strong"));

  std::vector<SlowWindow> windows;
  auto slow_from = [&](int eye, uint64_t open, uint64_t cycles, const std::string& what) {
    uint64_t settle = 520 + (lookahead + 2) * uint64_t(run.bench.setup[eye].h_total);
    windows.push_back({eye, open, open + cycles, open + cycles + uint64_t(slow_max) + settle, what});
    TB_INFO("restart: eye %d slow from %llu to %llu, %s, settled at %llu", eye, (unsigned long long)open,
            (unsigned long long)(open + cycles), what.c_str(), (unsigned long long)windows.back().settled);
    if (open <= env.cycle())
      TB_ERROR(env.cycle(), "restart: eye %d slow window %s opens at %llu, before it was set", eye, what.c_str(),
               (unsigned long long)open);
  };

  run.start(0);
  if (env.aborted()) return;

  // Latency of each eye, and every missed line against the windows as it arrives
  int    inside[2] = {0, 0};
  size_t seen[2]   = {0, 0};
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    for (int eye = 0; eye < 2; ++eye) {
      bool slow = false;
      for (const SlowWindow& window : windows)
        slow |= window.eye == eye && info.cycle >= window.open && info.cycle < window.close;
      env.axi.config().eye_latency_min[eye] = slow ? slow_min : -1;
      env.axi.config().eye_latency_max[eye] = slow ? slow_max : -1;

      const auto& missed = predictor.stats(eye).copy_above;
      for (; seen[eye] < missed.size(); ++seen[eye]) {
        auto [frame, line] = missed[seen[eye]];
        uint64_t slot = predictor.slot_cycle(eye, frame, line);
        bool     held = false;
        for (const SlowWindow& window : windows)
          held |= window.eye == eye && slot >= window.open && slot < window.settled;
        if (held)
          ++inside[eye];
        else
          TB_ERROR(info.cycle, "restart: eye %d frame %d line %d missed its slot at %llu outside every slow window "
                   "and its settling time", eye, frame, line, (unsigned long long)slot);
      }
    }
  });

  auto move_mesh = [&](const StopPlan& plan, uint64_t base) {
    env.run_until([&] { return env.cycle() > plan.rollover[0]; }, run.bench.frame_cycles(0) * 2, "the rollover");
    env.write(reg::eye(0, reg::kMeshBaseLo), uint32_t(base));
    env.write(reg::eye(0, reg::kMeshBaseHi), uint32_t(base >> 32));
  };

  // Slow rows of eye 0 at its stop or its restart, once the burst is over
  struct Stopped {
    uint64_t    stop, start;
    size_t      window;
    const char* what;
  };
  std::vector<Stopped> stops;
  auto slow_rows = [&](const Stopped& stopped) {
    const SlowWindow& window = windows[stopped.window];
    uint64_t          after  = 0;
    for (const MeshBurst& burst : run.mesh[0]) after += burst.accept >= stopped.start && burst.accept < window.close;
    size_t at_stop = run.mesh_outstanding(0, stopped.stop), at_start = run.mesh_outstanding(0, stopped.start);
    TB_INFO("restart: %s: eye 0 stops at %llu with %zu mesh bursts outstanding, starts at %llu with %zu, and "
            "issues %llu slow mesh bursts after the start", stopped.what, (unsigned long long)stopped.stop, at_stop,
            (unsigned long long)stopped.start, at_start, (unsigned long long)after);
    if (at_stop + at_start + after == 0)
      TB_ERROR(env.cycle(), "restart: %s: no mesh burst of eye 0 was slow around the stop", stopped.what);
  };

  // Eye 1 across a rollover, without a stop
  uint64_t boundary_cycle = predictor.rollover_cycle(1, boundary);
  slow_from(1, boundary_cycle - boundary_before, boundary_length,
            "across the rollover of eye 1 into frame " + std::to_string(boundary));
  uint64_t checked = windows[0].settled + 4 * uint64_t(run.bench.setup[1].h_total);
  env.run_until([&] { return env.cycle() >= checked; }, run.bench.frame_cycles(1) * 2, "eye 1 settled");
  if (env.aborted()) return;
  int behind = 0;
  for (const auto& [frame, line] : predictor.stats(1).copy_above) {
    if (frame != boundary) continue;
    uint64_t slot = predictor.slot_cycle(1, frame, line);
    for (const MeshBurst& burst : run.mesh[1])
      if (burst.accept >= boundary_cycle && burst.accept <= slot && burst.done > slot) {
        ++behind;
        break;
      }
  }
  TB_INFO("restart: eye 1 missed %d lines of frame %d while its rows were outstanding", behind, boundary);
  if (behind == 0)
    TB_ERROR(env.cycle(), "restart: eye 1 missed no line of frame %d while its rows were outstanding", boundary);

  // Eye 0 slow from before its disabling rollover, enabled again after the stop
  StopPlan plan;
  if (!run.plan_stop({0}, env.cycle() + 100, before_rollover + 100, false, &plan)) return;
  slow_from(0, plan.rollover[0] - before_rollover, length, "from before the disabling rollover");
  if (!run.stop(plan)) return;
  move_mesh(plan, meshes[1]);
  if (!run.restart(plan, plan.stop[0] + delay)) return;
  stops.push_back({plan.stop[0], run.starts.back().cycle, windows.size() - 1, "restart after the stop"});

  // Eye 0 slow from before its stop, enabled again before it
  if (!run.plan_stop({0}, env.cycle() + 100, 100, false, &plan)) return;
  slow_from(0, plan.stop[0] - before_stop, length, "from before the stop");
  if (!run.stop(plan)) return;
  move_mesh(plan, meshes[0]);
  if (!run.restart(plan, plan.rollover[0] + early)) return;
  stops.push_back({plan.stop[0], run.starts.back().cycle, windows.size() - 1, "restart while stopping"});

  // One whole frame after the last settling point
  int frames[2];
  for (int eye = 0; eye < 2; ++eye) frames[eye] = predictor.next_band(eye).first + 2;
  run.finish(frames);
  if (env.aborted()) return;
  for (const Stopped& stopped : stops) slow_rows(stopped);

  for (int eye = 0; eye < 2; ++eye)
    TB_INFO("restart: eye %d missed %d lines inside the slow windows", eye, inside[eye]);
}

}  // namespace

TB_TEST(restart_lone_eye) { run_restart(context); }
TB_TEST(restart_lone_eye_pair) { run_restart(context); }
TB_TEST(restart_lone_eye_four_bands) { run_restart(context); }
TB_TEST(restart_window_pose) { run_restart(context); }
TB_TEST(restart_mesh_rows) { run_mesh_rows(context); }
TB_TEST(restart_mesh_random) { run_mesh_random(context); }
TB_TEST(restart_mesh_random_tall) { run_mesh_random(context); }
TB_TEST(restart_mesh_random_wide) { run_mesh_random(context); }
TB_TEST(restart_mesh_slow) { run_mesh_slow(context); }
TB_TEST(restart_mesh_slow_long) { run_mesh_slow(context); }

}  // namespace tb
