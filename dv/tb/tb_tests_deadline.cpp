// =============================================================================
// tb_tests_deadline.cpp : line deadlines, misses and their interrupt
// =============================================================================
#include <algorithm>
#include <cmath>
#include <map>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_deadline_run.h"

namespace tb {

namespace {

struct MissRecord {
  uint64_t slot = 0, first_cycle = 0;
  bool     stream_idle = false;  // every earlier chunk had left before the slot
};

}  // namespace

// -----------------------------------------------------------------------------
// Deadlines from a cold raster start, one or more frames
// -----------------------------------------------------------------------------
TB_TEST(deadline_start) {
  Bench       bench(context);
  DeadlineRun run(bench);

  reset_block(bench.env, bench.predictor);
  run.load();
  run.start();
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = run.frames;
  feeder.make       = [&](int eye, int frame, int band) { return run.pose(eye, frame, band); };
  feeder.attach({0, 1});

  run_frames(bench.env, bench.predictor, {0, 1}, run.frames, bench.frame_cycles(0) * uint64_t(run.frames + 2));
  run.check("deadline_start");
}

// -----------------------------------------------------------------------------
// Deadlines across a rollover and a flip per eye
// -----------------------------------------------------------------------------
namespace {

void run_deadline_flip(TestContext& context, const char* name) {
  Bench       bench(context);
  DeadlineRun run(bench);

  reset_block(bench.env, bench.predictor);
  run.load();
  run.start();
  PoseFeeder feeder(bench);
  feeder.fraction   = 1.0;
  feeder.last_frame = run.frames;
  feeder.make       = [&](int eye, int frame, int band) { return run.pose(eye, frame, band); };
  feeder.attach({0, 1});
  run.schedule_flips();

  run_frames(bench.env, bench.predictor, {0, 1}, run.frames, bench.frame_cycles(0) * uint64_t(run.frames + 2));
  run.check(name);

  // Every flip band read the new buffer, or the flip proved nothing
  for (const auto& [eye, frame, band] : run.flips) {
    uint64_t base = 0;
    if (!bench.predictor.band_buffer(eye, frame, band, &base) || base != run.buffers[eye].base[1])
      TB_ERROR(bench.env.cycle(), "%s: eye %d band %d of frame %d did not read the new buffer", name, eye, band,
               frame);
  }
  if (run.flips.empty()) TB_ERROR(bench.env.cycle(), "%s: no flip was armed", name);
}

}  // namespace

TB_TEST(deadline_flip) { run_deadline_flip(context, "deadline_flip"); }

TB_TEST(deadline_flip_wide) { run_deadline_flip(context, "deadline_flip_wide"); }

// -----------------------------------------------------------------------------
// Forced misses: MISSED_LINES, IRQ_STATUS, IRQ_ENABLE and copy-above timing
// -----------------------------------------------------------------------------
TB_TEST(miss_irq) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  int        frames    = int(context.cases.number("frames", 2));
  int        recovery  = int(context.cases.number("recovery_lines", 48));
  predictor.allow_copy_above  = true;
  bench.irq_allowed           = true;
  env.axi.single_fill_per_tile = true;

  reset_block(env, predictor);
  bench.load(0);
  bench.load(1);
  bench.start({0, 1}, 2000);
  bench.queue_poses(frames);

  // Every change of irq
  std::vector<std::pair<uint64_t, bool>> edges;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    bool level = !edges.empty() && edges.back().second;
    if (pins.axil.irq != level) edges.push_back({info.cycle, pins.axil.irq});
  });

  // First chunk of every copy-above line, and whether the stream was idle at its slot
  std::map<std::tuple<int, int, int>, MissRecord> copies;
  int      frame_seen[2] = {-1, -1};
  uint64_t last_beat[2]  = {0, 0};
  for (int eye = 0; eye < 2; ++eye) {
    auto forward = env.sink(eye).on_chunk;
    env.sink(eye).on_chunk = [&, eye, forward](const Chunk& chunk) {
      if (chunk.user.start_of_frame) ++frame_seen[eye];
      if (chunk.user.copy_above && chunk.user.slice == 0 && frame_seen[eye] >= 0) {
        MissRecord record;
        record.slot        = predictor.slot_cycle(eye, frame_seen[eye], chunk.user.line);
        record.first_cycle = chunk.first_cycle;
        record.stream_idle = last_beat[eye] < record.slot;
        copies[{eye, frame_seen[eye], chunk.user.line}] = record;
      }
      last_beat[eye] = chunk.last_cycle;
      forward(chunk);
    };
  }

  // Windows of slow memory for the listed eyes, each opening JOB_LEAD before
  // the given line of its own raster
  std::vector<double> slow   = context.cases.list("slow_latency");
  uint64_t            window = uint64_t(context.cases.number("slow_cycles", 1600));
  struct Slow {
    int      eye;
    uint64_t open, close;
  };
  std::vector<Slow> slow_times;
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    for (int eye = 0; eye < 2; ++eye) {
      bool inside = false;
      for (const Slow& at : slow_times) inside |= at.eye == eye && info.cycle >= at.open && info.cycle < at.close;
      env.axi.config().eye_latency_min[eye] = inside ? (slow.size() == 2 ? int(slow[0]) : 3000) : -1;
      env.axi.config().eye_latency_max[eye] = inside ? (slow.size() == 2 ? int(slow[1]) : 3500) : -1;
    }
  });
  auto slow_window = [&](const std::vector<double>& at) {
    int frame = int(at[0]), line = int(at[1]);
    uint64_t settled = 0;
    for (size_t k = 2; k < at.size(); ++k) {
      int      eye  = int(at[k]);
      uint64_t open = predictor.slot_cycle(eye, frame, line) - uint64_t(bench.setup[eye].job_lead);
      slow_times.push_back({eye, open, open + window});
      settled = std::max(settled, predictor.slot_cycle(eye, frame, line + recovery));
    }
    env.run_until([&] { return env.cycle() >= settled; }, bench.frame_cycles(0) * 4, "recovery after the window");
  };
  auto irq_edges_after = [&](uint64_t cycle) {
    std::vector<std::pair<uint64_t, bool>> after;
    for (const auto& edge : edges)
      if (edge.first > cycle) after.push_back(edge);
    return after;
  };

  // Misses with every interrupt disabled
  std::vector<double> first_window  = context.cases.list("window0");
  std::vector<double> second_window = context.cases.list("window1");
  if (first_window.size() != 4 || second_window.size() != 3 || second_window[2] != 0) {
    TB_ERROR(env.cycle(), "miss_irq: the case needs window0 as frame, line and both eyes, window1 for eye 0");
    return;
  }
  slow_window(first_window);
  if (env.aborted()) return;
  uint64_t missed_before[2] = {predictor.stats(0).copy_above_lines, predictor.stats(1).copy_above_lines};
  uint32_t status = env.read(reg::kIrqStatus);
  TB_INFO("miss_irq: first window missed %llu and %llu lines, IRQ_STATUS 0x%03x", (unsigned long long)missed_before[0],
          (unsigned long long)missed_before[1], status);
  if (missed_before[0] == 0 || missed_before[1] == 0) {
    TB_ERROR(env.cycle(), "miss_irq: the first window forced no miss on one of the eyes, the test proves nothing");
    return;
  }
  if (!edges.empty())
    TB_ERROR(env.cycle(), "miss_irq: irq rose at %llu with IRQ_ENABLE zero", (unsigned long long)edges.front().first);
  for (int eye = 0; eye < 2; ++eye) {
    uint32_t counted = env.read(reg::eye(eye, reg::kMissedLines));
    if (counted != predictor.stats(eye).copy_above_lines)
      TB_ERROR(env.cycle(), "miss_irq: eye %d MISSED_LINES %u after the first window, copy-above lines %llu", eye,
               counted, (unsigned long long)predictor.stats(eye).copy_above_lines);
    if (bool(status & (1u << eye)) != (predictor.stats(eye).copy_above_lines > 0))
      TB_ERROR(env.cycle(), "miss_irq: IRQ_STATUS 0x%03x, eye %d line-missed bit expected %d", status, eye,
               predictor.stats(eye).copy_above_lines > 0);
  }

  // Enabling a set bit raises irq two cycles after the write, one for the
  // register and one for the registered output
  AxiLiteOpPtr op;
  env.write(reg::kIrqEnable, 0x1, 0, &op);
  env.run(8);
  uint64_t enabled = op->accept_cycle;
  auto     rise    = irq_edges_after(0);
  TB_INFO("miss_irq: IRQ_ENABLE written at %llu, irq first high at %llu", (unsigned long long)enabled,
          rise.empty() ? 0ull : (unsigned long long)rise.front().first);
  if (rise.size() != 1 || !rise.front().second || rise.front().first != enabled + 2)
    TB_ERROR(env.cycle(), "miss_irq: irq after IRQ_ENABLE written at %llu: %zu changes, first at %llu, expected one "
             "rise at %llu", (unsigned long long)enabled, rise.size(),
             rise.empty() ? 0ull : (unsigned long long)rise.front().first, (unsigned long long)(enabled + 2));

  // Clearing bit 0 drops irq and leaves bit 1
  env.write(reg::kIrqStatus, 0x1, 0, &op);
  env.run(8);
  uint64_t cleared = op->accept_cycle;
  auto     fall    = irq_edges_after(enabled + 2);
  if (fall.size() != 1 || fall.front().second || fall.front().first != cleared + 2)
    TB_ERROR(env.cycle(), "miss_irq: irq after bit 0 of IRQ_STATUS cleared at %llu: %zu changes, first at %llu, "
             "expected one fall at %llu", (unsigned long long)cleared, fall.size(),
             fall.empty() ? 0ull : (unsigned long long)fall.front().first, (unsigned long long)(cleared + 2));
  uint32_t after = env.read(reg::kIrqStatus);
  if ((after & 0x3) != (status & 0x2))
    TB_ERROR(env.cycle(), "miss_irq: IRQ_STATUS 0x%03x after writing one to bit 0 of 0x%03x", after, status);

  // Any write clears MISSED_LINES of its own eye only
  env.write(reg::eye(0, reg::kMissedLines), 0x5A5A5A5A);
  uint32_t zero  = env.read(reg::eye(0, reg::kMissedLines));
  uint32_t other = env.read(reg::eye(1, reg::kMissedLines));
  if (zero != 0) TB_ERROR(env.cycle(), "miss_irq: eye 0 MISSED_LINES %u after a write", zero);
  if (other != predictor.stats(1).copy_above_lines)
    TB_ERROR(env.cycle(), "miss_irq: eye 1 MISSED_LINES %u after a write to eye 0's, copy-above lines %llu", other,
             (unsigned long long)predictor.stats(1).copy_above_lines);
  uint64_t base0  = predictor.stats(0).copy_above_lines;
  uint64_t quiet  = env.cycle();

  // Second window with bit 0 enabled
  slow_window(second_window);
  run_frames(env, predictor, {0, 1}, frames, bench.frame_cycles(0) * uint64_t(frames + 2));
  predictor.final_checks(frames);
  bench.check_integrity({0, 1});
  if (env.aborted()) return;

  uint64_t second_slot = ~0ull;
  for (const auto& [frame, line] : predictor.stats(0).copy_above)
    if (predictor.slot_cycle(0, frame, line) > quiet)
      second_slot = std::min(second_slot, predictor.slot_cycle(0, frame, line));
  auto again = irq_edges_after(quiet);
  TB_INFO("miss_irq: second window, first eye 0 missed slot %llu, irq first high at %llu",
          (unsigned long long)second_slot, again.empty() ? 0ull : (unsigned long long)again.front().first);
  if (second_slot == ~0ull)
    TB_ERROR(env.cycle(), "miss_irq: the second window forced no miss on eye 0");
  else if (again.empty() || !again.front().second || again.front().first < second_slot ||
           again.front().first > second_slot + 16)
    TB_ERROR(env.cycle(), "miss_irq: irq first high at %llu after the clear, the first missed slot is %llu",
             again.empty() ? 0ull : (unsigned long long)again.front().first, (unsigned long long)second_slot);

  uint32_t counted0 = env.read(reg::eye(0, reg::kMissedLines));
  uint32_t counted1 = env.read(reg::eye(1, reg::kMissedLines));
  TB_INFO("miss_irq: MISSED_LINES %u and %u, copy-above lines %llu since the clear and %llu", counted0, counted1,
          (unsigned long long)(predictor.stats(0).copy_above_lines - base0),
          (unsigned long long)predictor.stats(1).copy_above_lines);
  if (counted0 != predictor.stats(0).copy_above_lines - base0)
    TB_ERROR(env.cycle(), "miss_irq: eye 0 MISSED_LINES %u, copy-above lines since its clear %llu", counted0,
             (unsigned long long)(predictor.stats(0).copy_above_lines - base0));
  if (counted1 != predictor.stats(1).copy_above_lines)
    TB_ERROR(env.cycle(), "miss_irq: eye 1 MISSED_LINES %u, copy-above lines %llu", counted1,
             (unsigned long long)predictor.stats(1).copy_above_lines);

  // Misses only inside the windows and their recovery
  for (int eye = 0; eye < 2; ++eye) {
    int outside = 0;
    for (const auto& [frame, line] : predictor.stats(eye).copy_above) {
      bool inside = false;
      for (const auto& window_at : {first_window, second_window})
        inside |= frame == int(window_at[0]) && line >= int(window_at[1]) - 8 && line < int(window_at[1]) + recovery;
      if (!inside && ++outside <= 5)
        TB_ERROR(env.cycle(), "miss_irq: eye %d frame %d line %d missed outside the slow windows", eye, frame, line);
    }
    TB_INFO("miss_irq eye %d: missed lines (frame:line)%s", eye, line_ranges(predictor.stats(eye).copy_above).c_str());
  }

  // A missed line goes out at once when nothing is waiting before it
  uint64_t worst = 0;
  int      idle  = 0;
  for (const auto& [key, record] : copies) {
    if (!record.stream_idle) continue;
    ++idle;
    uint64_t delay = record.first_cycle > record.slot ? record.first_cycle - record.slot : 0;
    worst          = std::max(worst, delay);
    if (delay > 32)
      TB_ERROR(env.cycle(), "miss_irq: eye %d frame %d line %d copy-above chunk began %llu cycles after its slot",
               std::get<0>(key), std::get<1>(key), std::get<2>(key), (unsigned long long)delay);
  }
  TB_INFO("miss_irq: %zu copy-above lines, %d on an idle stream, first chunk at most %llu cycles after the slot",
          copies.size(), idle, (unsigned long long)worst);
  if (idle == 0) TB_ERROR(env.cycle(), "miss_irq: no copy-above line found the stream idle");
  bench.report_memory();
}

}  // namespace tb
