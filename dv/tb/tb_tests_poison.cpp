// =============================================================================
// tb_tests_poison.cpp : poisoned pixels of sent and missed lines
// =============================================================================
#include <algorithm>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

struct CounterRead {
  uint64_t start;
  uint64_t end;
  uint32_t value;
};

}  // namespace

// -----------------------------------------------------------------------------
// Poisoned tiles read by lines that miss their deadline and by lines sent
// -----------------------------------------------------------------------------
// Fills of a band of tile rows answer with an error, and a window of slow
// memory makes some of the lines that read them miss. POISONED_PIXELS is read
// all through the run and must follow the model at every read: a sent line
// adds its poisoned pixels at its deadline, a missed line adds nothing.
TB_TEST(poison_missed) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  const int  eye       = 0;
  int        frames    = int(context.cases.number("frames", 1));
  uint64_t   every     = uint64_t(context.cases.number("read_every", 300));
  uint64_t   lag       = uint64_t(context.cases.number("deadline_lag", 64));
  predictor.allow_copy_above = true;
  bench.irq_allowed           = false;

  reset_block(env, predictor);
  bench.load(eye);

  std::vector<double> rows = context.cases.list("error_rows");
  if (rows.size() != 3) {
    TB_ERROR(env.cycle(), "poison_missed: the case needs error_rows as first row, last row and response");
    return;
  }
  uint64_t row_bytes = 64ull * uint64_t(bench.setup[eye].src_pitch);
  env.axi.errors().push_back({bench.setup[eye].buffer_base + uint64_t(rows[0]) * row_bytes,
                              bench.setup[eye].buffer_base + uint64_t(rows[1]) * row_bytes, uint8_t(rows[2])});
  bench.start({eye}, 700);
  bench.queue_poses(frames);

  // Slow memory from JOB_LEAD before the slot of the given line
  std::vector<double> slow    = context.cases.list("slow_latency");
  std::vector<double> at      = context.cases.list("slow_at");
  uint64_t            window  = uint64_t(context.cases.number("slow_cycles", 1600));
  if (slow.size() != 2 || at.size() != 2) {
    TB_ERROR(env.cycle(), "poison_missed: the case needs slow_latency as min and max, slow_at as frame and line");
    return;
  }
  uint64_t open  = predictor.slot_cycle(eye, int(at[0]), int(at[1])) - uint64_t(bench.setup[eye].job_lead);
  uint64_t close = open + window;
  env.monitors.push_back([&](const TopPins&, const CycleInfo& info) {
    bool inside = info.cycle >= open && info.cycle < close;
    env.axi.config().eye_latency_min[eye] = inside ? int(slow[0]) : -1;
    env.axi.config().eye_latency_max[eye] = inside ? int(slow[1]) : -1;
  });

  // Counter reads through the run
  std::vector<CounterRead> reads;
  uint64_t limit = env.cycle() + bench.frame_cycles(eye) * uint64_t(frames + 2);
  while (predictor.stats(eye).frames_done < frames && env.cycle() < limit && !env.aborted()) {
    env.run(every);
    uint64_t start = env.cycle();
    uint32_t value = env.read(reg::eye(eye, reg::kPoisonedPixels));
    reads.push_back({start, env.cycle(), value});
  }
  if (predictor.stats(eye).frames_done < frames) TB_ERROR(env.cycle(), "poison_missed: frames did not complete");
  uint64_t start = env.cycle();
  uint32_t final_value = env.read(reg::eye(eye, reg::kPoisonedPixels));
  reads.push_back({start, env.cycle(), final_value});
  predictor.final_checks(frames);
  if (env.aborted()) return;

  // Every read against the model, the deadline allowed lag cycles to reach the register
  int checked = 0, undecided_reads = 0, wrong = 0;
  for (const CounterRead& read : reads) {
    bool     early_open = false, late_open = false;
    uint64_t low  = predictor.poisoned_counter(eye, read.start > lag ? read.start - lag : 0, frames, &early_open);
    uint64_t high = predictor.poisoned_counter(eye, read.end, frames, &late_open);
    if (early_open || late_open) {
      ++undecided_reads;
      continue;
    }
    ++checked;
    if (read.value < low || read.value > high) {
      ++wrong;
      TB_ERROR_QUIET(env.cycle(), wrong > 8, "poison_missed: POISONED_PIXELS %u read at %llu to %llu, model %llu to %llu",
                     read.value, (unsigned long long)read.start, (unsigned long long)read.end,
                     (unsigned long long)low, (unsigned long long)high);
    }
  }

  // Missed lines that read poisoned tiles, and the first read after each deadline
  const PredictorStats& stats = predictor.stats(eye);
  int missed_poisoned = 0, decisive = 0, sent_poisoned = 0;
  for (const auto& entry : stats.line_poison) {
    if (entry.second.sent) {
      if (entry.second.pixels > 0) ++sent_poisoned;
      continue;
    }
    int pixels = predictor.line_poisoned_pixels(eye, entry.first.first, entry.first.second);
    if (pixels == 0) continue;
    ++missed_poisoned;
    uint64_t deadline = entry.second.deadline;
    for (const CounterRead& read : reads) {
      if (read.start < deadline + lag) continue;
      bool     open_a = false, open_b = false;
      uint64_t low  = predictor.poisoned_counter(eye, read.start - lag, frames, &open_a);
      uint64_t high = predictor.poisoned_counter(eye, read.end, frames, &open_b);
      if (!open_a && !open_b && high < low + uint64_t(pixels)) ++decisive;
      TB_INFO("poison_missed: frame %d line %d missed with %d poisoned pixels, deadline %llu; POISONED_PIXELS %u at "
              "%llu, model %llu to %llu",
              entry.first.first, entry.first.second, pixels, (unsigned long long)deadline, read.value,
              (unsigned long long)read.start, (unsigned long long)low, (unsigned long long)high);
      break;
    }
  }
  TB_INFO("poison_missed: %zu reads, %d checked, %d left undecided by lines not yet arrived, %d outside the model; "
          "%llu copy-above lines, %d of them with poisoned pixels (%d decided by a read), %d sent lines with poisoned "
          "pixels, %llu poisoned pixels sent, final POISONED_PIXELS %u",
          reads.size(), checked, undecided_reads, wrong, (unsigned long long)stats.copy_above_lines, missed_poisoned,
          decisive, sent_poisoned, (unsigned long long)stats.poisoned_pixels, final_value);
  if (final_value != stats.poisoned_pixels)
    TB_ERROR(env.cycle(), "poison_missed: final POISONED_PIXELS %u, poisoned pixels of the sent lines %llu", final_value,
             (unsigned long long)stats.poisoned_pixels);
  if (missed_poisoned == 0 || decisive == 0)
    TB_ERROR(env.cycle(), "poison_missed: no missed line with poisoned pixels was decided by a read, the test proves "
                          "nothing");
  if (sent_poisoned == 0) TB_ERROR(env.cycle(), "poison_missed: no sent line read a poisoned tile");
  if (checked == 0) TB_ERROR(env.cycle(), "poison_missed: no read of the counter could be checked");
}

}  // namespace tb
