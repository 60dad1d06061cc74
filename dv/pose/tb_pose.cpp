// =============================================================================
// tb_pose.cpp : vgm_pose against the intake, selection and line model
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vvgm_pose.h"
#include "pose_model.h"
#include "tb_common.h"
#include "verilated.h"

namespace {

constexpr int kJobWidth = 177;
constexpr int kLineHomWidth = 9 * 36;
constexpr int kLineWidth = kJobWidth + 4 + kLineHomWidth;
constexpr int kHomWidth = 288;

struct Stats {
  long accepted = 0, rejected = 0, dropped = 0, jobs = 0, full_cycles = 0, blocked = 0;
  long late_offers = 0, resets = 0, rollover_offers = 0, lines = 0, restarts = 0;
  long flip_poses = 0, enables = 0, removals = 0;
  long backlog_cycles = 0, backlog_lines = 0;
};

// One cycle of stimulus and the checks against the model
class Harness {
 public:
  Harness(int argc, char** argv) {
    context_.commandArgs(argc, argv);
    dut_ = std::make_unique<Vvgm_pose>(&context_);
    // Falling edge on the reset so that the asynchronous reset acts at once
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
  }

  Checker check;
  Stats stats;
  uint64_t cycle = 0;

  // Values seen by the last call of tick()
  bool last_ready = false;
  bool last_reject[2] = {false, false};
  PoseModel::Result last_result;
  std::vector<LineOut> taken[2];  // lines the design sent, in order
  bool keep_lines = false;

  void tick(bool reset, const PoseXfer& xfer, const EyeTiming timing[2], const bool line_ready[2]) {
    dut_->rst_n = reset ? 0 : 1;
    dut_->pose_valid = xfer.valid;
    dut_->pose_eye = xfer.eye;
    dut_->pose_band = xfer.band;
    dut_->pose_seq = xfer.seq;
    for (int word = 0; word < 9; ++word) dut_->pose_coeff[word] = xfer.hom[word];
    const FieldMap& job_map = band_job_map();
    uint32_t job_words[12] = {0};
    uint32_t next_band = 0, num_bands = 0, flip_band = 0;
    for (int eye = 0; eye < 2; ++eye) {
      const JobIn& job = timing[eye].job;
      int base = eye * kJobWidth;
      job_map.set(job_words, eye, "band", job.band);
      job_map.set(job_words, eye, "last_band", job.last_band);
      job_map.set(job_words, eye, "flip", job.flip);
      put_bits(job_words, base, 32, job.tag);
      put_bits(job_words, base + 32, 32, job.tag * 2654435761u);
      next_band |= (timing[eye].next_band & 0xFF) << (8 * eye);
      num_bands |= (timing[eye].num_bands & 0xFF) << (8 * eye);
      flip_band |= (timing[eye].flip_band & 0xFF) << (8 * eye);
    }
    for (int word = 0; word < 12; ++word) dut_->timing_pose_job[word] = job_words[word];
    dut_->timing_pose_job_valid = (timing[0].job.valid ? 1 : 0) | (timing[1].job.valid ? 2 : 0);
    dut_->timing_pose_next_band = next_band;
    dut_->timing_pose_num_bands = num_bands;
    dut_->regs_pose_enable = (timing[0].enable ? 1 : 0) | (timing[1].enable ? 2 : 0);
    dut_->timing_flip_valid = (timing[0].flip_valid ? 1 : 0) | (timing[1].flip_valid ? 2 : 0);
    dut_->timing_flip_band = flip_band;
    dut_->coord_pose_line_ready = (line_ready[0] ? 1 : 0) | (line_ready[1] ? 2 : 0);
    dut_->clk = 0;
    dut_->eval();

    last_result = PoseModel::Result();
    bool first = !reset && in_reset_;
    in_reset_ = reset;
    if (reset) {
      model_ = PoseModel();
      reject_pending_[0] = reject_pending_[1] = false;
      since_reset_ = 0;
      check.expect(dut_->pose_ready, 0, "pose_ready in reset", cycle);
      check.expect(dut_->pose_coord_line_valid, 0, "line valid in reset", cycle);
      check.expect(dut_->pose_coord_flip_new, 0, "flip_new in reset", cycle);
      check.expect(dut_->pose_regs_reject, 0, "reject in reset", cycle);
    } else {
      // Ready rises one cycle after the reset release
      bool ready = !first && model_.ready(xfer, timing);
      last_ready = dut_->pose_ready;
      check.expect(dut_->pose_ready, ready, "pose_ready", cycle);
      if (xfer.valid && !ready) ++stats.blocked;
      if (model_.entries(xfer.eye) == PoseModel::kEntries) ++stats.full_cycles;
      for (int eye = 0; eye < 2; ++eye) {
        bool reject = (dut_->pose_regs_reject >> eye) & 1;
        last_reject[eye] = reject;
        check.expect(reject, reject_pending_[eye], eye ? "reject[1]" : "reject[0]", cycle);
        check_prefetch(eye);
        check_lines(eye, line_ready[eye]);
      }
      PoseModel::Result result;
      PoseXfer offered = xfer;
      offered.valid = xfer.valid && !first;
      try {
        result = model_.step(offered, timing);
      } catch (const std::exception& error) {
        std::fprintf(stderr, "tb_pose: %s at cycle %llu\n", error.what(),
                     (unsigned long long)cycle);
        ++check.errors;
      }
      last_result = result;
      reject_pending_[0] = reject_pending_[1] = false;
      if (result.accepted) {
        reject_pending_[xfer.eye] = result.rejected;
        stats.accepted += result.stored;
        stats.rejected += result.rejected;
        stats.dropped += !result.stored && !result.rejected;
        if (model_.flip_new(xfer.eye)) ++stats.flip_poses;
      }
      for (int eye = 0; eye < 2; ++eye) {
        if (timing[eye].job.valid) {
          ++stats.jobs;
          stats.restarts += timing[eye].job.band == 0 || timing[eye].job.flip;
        }
      }
      ++since_reset_;
    }
    dut_->clk = 1;
    dut_->eval();
    context_.timeInc(1);
    ++cycle;
  }

  size_t bands_outstanding(int eye) { return model_.bands_outstanding(eye); }
  size_t model_entries(int eye) const { return model_.entries(eye); }
  size_t lines_pending(int eye) { return model_.lines(eye).size(); }
  void finish() { dut_->final(); }

 private:
  void check_prefetch(int eye) {
    bool peek_valid = (dut_->pose_coord_peek_valid >> eye) & 1;
    check.expect(peek_valid, since_reset_ >= 1, "peek_valid", cycle);
    const uint32_t* peek = dut_->pose_coord_peek_hom.data();
    for (int index = 0; index < 9; ++index) {
      check.expect(get_bits(peek, eye * kHomWidth + 32 * index, 32),
                   model_.peek(eye)[index], eye ? "peek_hom[1]" : "peek_hom[0]", cycle);
    }
    bool flip_valid = (dut_->pose_coord_flip_valid >> eye) & 1;
    bool flip_new = (dut_->pose_coord_flip_new >> eye) & 1;
    check.expect(flip_valid, model_.flip_valid(eye), eye ? "flip_valid[1]" : "flip_valid[0]",
                 cycle);
    check.expect(flip_new, model_.flip_new(eye), eye ? "flip_new[1]" : "flip_new[0]", cycle);
    if (model_.flip_valid(eye)) {
      const uint32_t* hom = dut_->pose_coord_flip_hom.data();
      for (int index = 0; index < 9; ++index) {
        check.expect(get_bits(hom, eye * kHomWidth + 32 * index, 32),
                     model_.flip_hom(eye)[index], "flip_hom", cycle);
      }
    }
  }

  void check_lines(int eye, bool ready) {
    bool valid = (dut_->pose_coord_line_valid >> eye) & 1;
    std::deque<LineOut>& want = model_.lines(eye);
    // Backlog: lines owed for more than a few cycles must be offered.
    if (!want.empty()) {
      ++stats.backlog_cycles;
      stats.backlog_lines += valid;
    }
    if (!valid || !ready) return;
    if (want.empty()) {
      std::fprintf(stderr, "tb_pose: eye %d line sent without a band at cycle %llu\n", eye,
                   (unsigned long long)cycle);
      ++check.errors;
      return;
    }
    const LineOut expected = want.front();
    want.pop_front();
    const uint32_t* words = dut_->pose_coord_line.data();
    int base = eye * kLineWidth;
    LineOut got;
    for (int index = 0; index < 9; ++index) {
      got.hom[index] = sign_extend(get_bits(words, base + 36 * index, 36), 36);
      check.expect(uint64_t(got.hom[index]), uint64_t(expected.hom[index]), "line hom", cycle);
    }
    got.line = uint32_t(get_bits(words, base + kLineHomWidth, 4));
    check.expect(got.line, expected.line, "line_in_band", cycle);
    int job_base = base + kLineHomWidth + 4;
    const FieldMap& job_map = band_job_map();
    got.job.band = uint32_t(get_bits(words, job_base + job_map.lsb("band"), 8));
    got.job.flip = get_bits(words, job_base + job_map.lsb("flip"), 1);
    check.expect(got.job.band, expected.job.band, "line job band", cycle);
    check.expect(get_bits(words, job_base + job_map.lsb("last_band"), 1), expected.job.last_band,
                 "line job last_band", cycle);
    check.expect(got.job.flip, expected.job.flip, "line job flip", cycle);
    check.expect(get_bits(words, job_base, 32), expected.job.tag, "line job w_min", cycle);
    check.expect(get_bits(words, job_base + 32, 32), expected.job.tag * 2654435761u,
                 "line job src", cycle);
    ++stats.lines;
    got.cycle = cycle;
    if (keep_lines) taken[eye].push_back(got);
  }

  VerilatedContext context_;
  std::unique_ptr<Vvgm_pose> dut_;
  PoseModel model_;
  bool reject_pending_[2] = {false, false};
  uint64_t since_reset_ = 0;
  bool in_reset_ = true;
};

// Band job source standing in for one eye's timing unit
struct JobSource {
  uint32_t num_bands = 4;
  uint32_t next_band = 0;
  uint32_t countdown = 10;
  uint32_t pending_num_bands = 4;
  uint32_t frame = 0;
  bool rolled = false;
  bool flip_valid = false;
  uint32_t flip_band = 0;
  uint32_t flip_frame = 0;

  // Job of this cycle; the band counter moves at the next call. A job waits
  // while four bands of lines are still owed.
  JobIn issue(Rng& rng, size_t outstanding) {
    JobIn job;
    if (rolled) {
      num_bands = pending_num_bands;
      rolled = false;
      if (flip_valid && flip_frame == frame && flip_band >= num_bands) flip_valid = false;
    }
    if (countdown == 0 && outstanding < 4) {
      job.valid = true;
      job.band = next_band;
      job.last_band = next_band == num_bands - 1;
      job.flip = flip_valid && flip_band == next_band && flip_frame == frame;
      job.tag = uint32_t(rng.next());
    }
    return job;
  }

  void arm_flip(Rng& rng) {
    flip_valid = true;
    if (next_band + 1 < num_bands && rng.chance(60)) {
      flip_band = next_band + 1 + uint32_t(rng.below(num_bands - next_band - 1));
      flip_frame = frame;
    } else if (next_band > 0) {
      flip_band = uint32_t(rng.below(next_band));
      flip_frame = frame + 1;
    } else {
      flip_valid = false;
    }
  }

  void advance(const JobIn& job, Rng& rng, uint32_t max_gap) {
    if (job.valid) {
      if (job.flip) flip_valid = false;
      if (job.last_band) {
        next_band = 0;
        ++frame;
        pending_num_bands = rng.chance(10) ? 135 : 1 + uint32_t(rng.below(9));
        rolled = true;
        countdown = 5 + uint32_t(rng.below(max_gap * 3));
      } else {
        ++next_band;
        countdown = uint32_t(rng.below(max_gap));
      }
    } else if (countdown > 0) {
      --countdown;
    }
  }
};

struct Run {
  std::string name;
  uint64_t seed = 1;
  uint64_t cycles = 0;
  int offer_percent = 50;
  uint32_t max_gap = 30;
  bool mid_reset = false;
  int line_ready_percent = 100;
  int enable_toggle_permille = 0;
  int flip_permille = 0;
};

std::vector<Run> read_runs(const char* path) {
  std::vector<Run> runs;
  read_case_lines("tb_pose", path, [&runs](const std::string& key, std::istringstream& words) {
    Run run;
    int reset = 0;
    if (key != "run" ||
        !(words >> run.name >> run.seed >> run.cycles >> run.offer_percent >> run.max_gap >> reset >>
          run.line_ready_percent >> run.enable_toggle_permille >> run.flip_permille))
      return false;
    run.mid_reset = reset != 0;
    runs.push_back(run);
    return true;
  });
  return runs;
}

Hom random_hom(Rng& rng) {
  Hom hom;
  for (auto& word : hom) word = uint32_t(rng.next());
  return hom;
}

bool test_pose_random(const Run& run, int argc, char** argv) {
  Harness harness(argc, argv);
  Rng rng(run.seed);
  JobSource sources[2];
  bool enable[2] = {true, true};
  uint32_t sent_seq[2] = {0xFFF0u, uint32_t(rng.below(65536))};
  uint32_t ladder[2] = {0, 0};
  PoseXfer xfer;
  uint64_t reset_at = run.mid_reset ? run.cycles / 2 : ~0ull;
  int reset_cycles = 3;
  uint64_t watchdog = run.cycles + 1000;

  for (uint64_t cycle = 0; cycle < run.cycles; ++cycle) {
    if (harness.cycle > watchdog) {
      std::fprintf(stderr, "tb_pose: watchdog expired\n");
      return false;
    }
    if (cycle == reset_at) {
      reset_cycles = 3;
      ++harness.stats.resets;
    }
    bool reset = reset_cycles > 0;
    if (reset) {
      --reset_cycles;
      sources[0] = JobSource();
      sources[1] = JobSource();
      xfer.valid = false;
    }

    for (int eye = 0; eye < 2; ++eye) {
      if (!reset && int(rng.below(1000)) < run.enable_toggle_permille) {
        enable[eye] = !enable[eye];
        harness.stats.enables += enable[eye];
      }
      JobSource& source = sources[eye];
      if (!reset && !source.flip_valid && int(rng.below(1000)) < run.flip_permille) {
        source.arm_flip(rng);
      } else if (!reset && source.flip_valid && int(rng.below(4000)) < run.flip_permille) {
        source.arm_flip(rng);  // replaced by a newer flip
      }
    }

    EyeTiming timing[2];
    for (int eye = 0; eye < 2; ++eye) {
      timing[eye].job = reset ? JobIn() : sources[eye].issue(rng, harness.bands_outstanding(eye));
      timing[eye].next_band = sources[eye].next_band;
      timing[eye].num_bands = sources[eye].num_bands;
      timing[eye].enable = enable[eye];
      timing[eye].flip_valid = sources[eye].flip_valid;
      timing[eye].flip_band = sources[eye].flip_band;
    }

    // New transfer once the previous one has been taken
    if (!reset && !xfer.valid && rng.chance(run.offer_percent)) {
      xfer.valid = true;
      xfer.eye = int(rng.below(2));
      const EyeTiming& eye_timing = timing[xfer.eye];
      uint32_t kind = uint32_t(rng.below(100));
      uint32_t& seq = sent_seq[xfer.eye];
      if (kind < 6) {
        xfer.seq = (seq - uint32_t(rng.below(3))) & 0xFFFFu;  // repeated or older
      } else if (kind < 9) {
        xfer.seq = (seq + 32768u + uint32_t(rng.below(32768))) & 0xFFFFu;  // behind by wrap
      } else if (kind < 12) {
        seq = (seq + 100u + uint32_t(rng.below(400))) & 0xFFFFu;
        xfer.seq = seq;
      } else {
        seq = (seq + 1u + uint32_t(rng.below(3))) & 0xFFFFu;
        xfer.seq = seq;
      }
      uint32_t band_kind = uint32_t(rng.below(100));
      uint32_t next = eye_timing.next_band;
      if (eye_timing.job.valid && band_kind < 30) {
        xfer.band = eye_timing.job.band;  // late, or the last band at the rollover
        ++harness.stats.late_offers;
        if (eye_timing.job.last_band) ++harness.stats.rollover_offers;
      } else if (band_kind < 40) {
        xfer.band = next ? next - 1 : 0;
      } else if (band_kind < 45) {
        xfer.band = eye_timing.num_bands + uint32_t(rng.below(3));
      } else if (band_kind < 60 && eye_timing.flip_valid) {
        xfer.band = eye_timing.flip_band + uint32_t(rng.below(2));
      } else if (band_kind < 75) {
        // Rising bands fill the table, since no entry is replaced.
        uint32_t& rung = ladder[xfer.eye];
        if (rung < next || rung >= eye_timing.num_bands) rung = next + 1;
        xfer.band = rung++;
      } else {
        xfer.band = next + uint32_t(rng.below(9));
      }
      xfer.band &= 0xFF;
      xfer.hom = random_hom(rng);
    }

    bool line_ready[2] = {rng.chance(run.line_ready_percent), rng.chance(run.line_ready_percent)};
    harness.tick(reset, xfer, timing, line_ready);
    if (!reset) {
      if (harness.last_result.accepted) xfer.valid = false;
      for (int eye = 0; eye < 2; ++eye) sources[eye].advance(timing[eye].job, rng, run.max_gap);
    }
    if (harness.check.errors > 20) break;
  }

  // Drain the lines still owed
  PoseXfer idle;
  EyeTiming quiet[2];
  quiet[0].enable = enable[0];
  quiet[1].enable = enable[1];
  bool ready_all[2] = {true, true};
  for (int cycle = 0; cycle < 200; ++cycle) harness.tick(false, idle, quiet, ready_all);
  for (int eye = 0; eye < 2; ++eye) {
    if (harness.lines_pending(eye) != 0) {
      std::fprintf(stderr, "tb_pose: eye %d still owes %zu lines\n", eye,
                   harness.lines_pending(eye));
      ++harness.check.errors;
    }
  }
  harness.finish();
  const Stats& stats = harness.stats;
  double line_rate = stats.backlog_cycles ? double(stats.backlog_lines) / stats.backlog_cycles : 0;
  std::printf(
      "tb_pose: %-9s %7llu cycles, %5ld jobs (%ld restart), %6ld lines, %5ld stored, %5ld "
      "rejected, %4ld dropped, %4ld full-table cycles, %3ld blocked, %4ld late offers (%ld at "
      "rollover), %3ld flip poses, %ld enables, %ld resets, lines offered in %.3f of owed cycles, "
      "%ld checks, %ld mismatches\n",
      run.name.c_str(), (unsigned long long)harness.cycle, stats.jobs, stats.restarts,
      stats.lines, stats.accepted, stats.rejected, stats.dropped, stats.full_cycles,
      stats.blocked, stats.late_offers, stats.rollover_offers, stats.flip_poses, stats.enables,
      stats.resets, line_rate, harness.check.checks, harness.check.errors);
  bool exercised = stats.accepted > 100 && stats.rejected > 20 && stats.late_offers > 0 &&
                   stats.lines > 1000 && stats.restarts > 10;
  if (run.flip_permille > 0) exercised = exercised && stats.flip_poses > 5;
  if (run.max_gap >= 20) exercised = exercised && stats.blocked > 0;
  if (run.enable_toggle_permille > 0) exercised = exercised && stats.dropped > 5;
  if (!exercised) std::fprintf(stderr, "tb_pose: run %s exercised too little\n", run.name.c_str());
  return exercised && harness.check.errors == 0;
}

// -----------------------------------------------------------------------------
// Directed tests
// -----------------------------------------------------------------------------
// A small driver for eye 0 with eye 1 idle, lines always taken
struct Directed {
  Harness harness;
  EyeTiming timing[2];
  PoseXfer idle;
  bool ready[2] = {true, true};
  bool ok = true;
  long rejects = 0;
  const char* name;

  Directed(const char* test_name, int argc, char** argv)
      : harness(argc, argv), name(test_name) {
    harness.keep_lines = true;
    timing[0].num_bands = 4;
    timing[1].num_bands = 4;
    reset(3);
  }

  void expect(bool condition, const char* what) {
    if (!condition) {
      std::fprintf(stderr, "tb_pose: %s: %s at cycle %llu\n", name, what,
                   (unsigned long long)harness.cycle);
      ok = false;
    }
  }

  void reset(int cycles) {
    EyeTiming none[2];
    for (int cycle = 0; cycle < cycles; ++cycle) harness.tick(true, idle, none, ready);
    timing[0].next_band = timing[1].next_band = 0;
  }

  void cycle_with(const JobIn& job, const PoseXfer& xfer, int eye = 0) {
    timing[eye].job = job;
    harness.tick(false, xfer, timing, ready);
    timing[eye].job = JobIn();
    rejects += harness.last_reject[0] + harness.last_reject[1];
    if (job.valid) timing[eye].next_band = job.last_band ? 0 : job.band + 1;
  }

  void idle_cycles(int cycles) {
    for (int cycle = 0; cycle < cycles; ++cycle) cycle_with(JobIn(), idle);
  }

  JobIn job_of(uint32_t band, bool flip = false, int eye = 0) {
    JobIn job;
    job.valid = true;
    job.band = band;
    job.last_band = band == timing[eye].num_bands - 1;
    job.flip = flip;
    job.tag = band * 7 + 1;
    return job;
  }

  PoseXfer pose(int eye, uint32_t band, uint32_t seq, const Hom& hom) {
    PoseXfer xfer;
    xfer.valid = true;
    xfer.eye = eye;
    xfer.band = band;
    xfer.seq = seq;
    xfer.hom = hom;
    return xfer;
  }

  // Offers a transfer until taken; returns the cycles it waited
  int send(const PoseXfer& xfer) {
    int waited = 0;
    for (;;) {
      cycle_with(JobIn(), xfer);
      if (harness.last_result.accepted) return waited;
      ++waited;
      if (waited > 1000) {
        expect(false, "transfer never taken");
        return waited;
      }
    }
  }

  // Issues a band and returns the homography its line 15 carries, H_b x 16
  LineHom band_end(uint32_t band, bool flip = false) {
    harness.taken[0].clear();
    cycle_with(job_of(band, flip), idle);
    idle_cycles(24);
    expect(harness.taken[0].size() == 16, "band did not send sixteen lines");
    return harness.taken[0].empty() ? LineHom{} : harness.taken[0].back().hom;
  }

  static LineHom times16(const Hom& hom) {
    LineHom out;
    for (int i = 0; i < 9; ++i) out[i] = 16 * coeff_value(hom[i]);
    return out;
  }

  bool finish() {
    harness.finish();
    std::printf("tb_pose: %-12s %ld checks, %ld mismatches: %s\n", name, harness.check.checks,
                harness.check.errors, ok && harness.check.errors == 0 ? "ok" : "failed");
    return ok && harness.check.errors == 0;
  }
};

// Design review DR-1: a pose sent in blanking for band 0 is used by band 0,
// and a pose for the last band arriving in the rollover cycle is rejected.
bool test_pose_dr1(int argc, char** argv) {
  Directed test("dr1", argc, argv);
  Rng rng(99);
  uint32_t last = test.timing[0].num_bands - 1;
  Hom blank_pose = random_hom(rng);
  Hom late_pose = random_hom(rng);
  Hom rollover_pose = random_hom(rng);
  LineHom used_by_band0[2];

  for (int frame = 0; frame < 3; ++frame) {
    for (uint32_t band = 0; band <= last; ++band) {
      PoseXfer xfer;
      if (band == last && frame == 1) xfer = test.pose(0, band, 2, late_pose);
      if (band == last && frame == 2) xfer = test.pose(0, 0, 3, rollover_pose);
      long before = test.rejects;
      test.harness.taken[0].clear();
      test.cycle_with(test.job_of(band), xfer);
      test.idle_cycles(24);
      LineHom end = test.harness.taken[0].back().hom;
      if (frame == 1 && band == last) {
        test.idle_cycles(1);
        test.expect(test.rejects == before + 1, "last-band pose in the rollover cycle not rejected");
        test.expect(end == Directed::times16(blank_pose),
                    "rollover band did not keep the band-0 homography");
      }
      if (band == 0 && frame >= 1) used_by_band0[frame - 1] = end;
    }
    if (frame == 0) {
      test.expect(test.harness.last_ready, "pose_ready low in blanking");
      test.send(test.pose(0, 0, 1, blank_pose));
      test.idle_cycles(2);
    }
  }
  LineHom fourth = test.band_end(0);
  test.expect(used_by_band0[0] == Directed::times16(blank_pose),
              "band 0 did not use the pose sent in blanking");
  test.expect(used_by_band0[1] == Directed::times16(blank_pose),
              "band 0 of the next frame changed without a pose");
  test.expect(fourth == Directed::times16(rollover_pose),
              "band-0 pose taken in the rollover cycle not used");
  test.expect(test.rejects == 1, "reject pulses are not exactly one");
  return test.finish();
}

// Lines of band 0, an interpolated band, the flip band and the band after it,
// against the formula evaluated here with extreme coefficients
bool test_pose_interp(int argc, char** argv) {
  Directed test("interp", argc, argv);
  Rng rng(7);
  test.timing[0].num_bands = 8;
  Hom poses[8];
  for (int band = 0; band < 8; ++band) poses[band] = random_hom(rng);
  poses[1][0] = 0x7FFFFFFFu;
  poses[2][0] = 0x80000000u;
  poses[1][4] = 0x80000000u;
  poses[2][4] = 0x7FFFFFFFu;
  for (uint32_t band = 0; band < 8; ++band) test.send(test.pose(0, band, 10 + band, poses[band]));
  test.idle_cycles(2);
  const uint32_t flip_band = 5;
  std::vector<LineOut> lines;
  for (uint32_t band = 0; band < 8; ++band) {
    test.harness.taken[0].clear();
    uint64_t issue = test.harness.cycle;
    test.cycle_with(test.job_of(band, band == flip_band), test.idle);
    test.idle_cycles(20);
    test.expect(test.harness.taken[0].size() == 16, "band did not send sixteen lines");
    for (size_t index = 0; index < test.harness.taken[0].size(); ++index) {
      test.expect(test.harness.taken[0][index].cycle == issue + 4 + index,
                  "line not offered four cycles after the issue, one per cycle");
    }
    for (const LineOut& line : test.harness.taken[0]) lines.push_back(line);
  }
  test.expect(lines.size() == 128, "line count");
  for (size_t index = 0; index < lines.size(); ++index) {
    uint32_t band = uint32_t(index / 16), line = uint32_t(index % 16);
    bool restart = band == 0 || band == flip_band;
    const Hom& now = poses[band];
    const Hom& before = restart ? poses[band] : poses[band - 1];
    for (int i = 0; i < 9; ++i) {
      int64_t want = (16 - int64_t(line) - 1) * coeff_value(before[i]) +
                     (int64_t(line) + 1) * coeff_value(now[i]);
      if (lines[index].hom[i] != want) {
        std::fprintf(stderr, "tb_pose: interp band %u line %u coefficient %d\n", band, line, i);
        test.ok = false;
      }
    }
    test.expect(lines[index].line == line && lines[index].job.band == band, "line order");
  }
  return test.finish();
}

// Reset while the source is near sequence 0x9000, and a transfer in the
// first cycle after reset, which is accepted whatever its number
bool test_pose_seq_reset(int argc, char** argv) {
  Directed test("seq_reset", argc, argv);
  Rng rng(11);
  test.timing[0].num_bands = 8;
  uint32_t seq = 0x9000;
  for (int index = 0; index < 6; ++index) {
    test.send(test.pose(0, 2 + index % 4, seq++, random_hom(rng)));
    test.send(test.pose(1, 1, seq + 0x100, random_hom(rng)));
  }
  test.cycle_with(test.job_of(0), test.idle);
  // Reset with a transfer and a line in flight
  test.cycle_with(JobIn(), test.pose(0, 7, seq++, random_hom(rng)));
  test.reset(2);
  Hom first = random_hom(rng);
  test.cycle_with(JobIn(), test.pose(0, 3, 0x9003, first));
  test.expect(!test.harness.last_ready, "pose_ready high in the first cycle after reset");
  test.cycle_with(JobIn(), test.pose(0, 3, 0x9003, first));
  test.expect(test.harness.last_result.accepted && test.harness.last_result.stored,
              "first transfer after reset not accepted in the second cycle");
  test.idle_cycles(2);
  test.expect(test.rejects == 0, "first transfer after reset rejected");
  test.send(test.pose(0, 4, 0x9002, random_hom(rng)));
  test.idle_cycles(2);
  test.expect(test.rejects == 1, "older number after the first transfer not rejected");
  test.send(test.pose(1, 2, 0x1234, random_hom(rng)));
  test.idle_cycles(2);
  test.expect(test.rejects == 1, "first transfer of eye 1 after reset rejected");
  for (uint32_t band = 0; band < 3; ++band) test.band_end(band);
  test.expect(test.band_end(3) == Directed::times16(first), "first pose after reset not used");
  return test.finish();
}

// Eye 1 disabled and flooded with poses while eye 0 runs: the port never
// blocks, nothing of eye 1 is stored or counted, and enabling accepts any
// sequence number.
bool test_pose_disabled(int argc, char** argv) {
  Directed test("disabled", argc, argv);
  Rng rng(23);
  test.timing[0].num_bands = 16;
  test.timing[1].num_bands = 16;
  test.timing[1].enable = false;
  test.idle_cycles(1);
  uint32_t seq0 = 100;
  Hom newest{};
  long blocked = 0;
  for (int round = 0; round < 64; ++round) {
    blocked += test.send(test.pose(1, uint32_t(rng.below(20)), uint32_t(rng.next()), random_hom(rng)));
    if (round % 4 == 0) {
      newest = random_hom(rng);
      blocked += test.send(test.pose(0, 15, seq0++, newest));
    }
    if (round % 8 == 7) test.cycle_with(test.job_of(uint32_t(round / 8)), test.idle);
    if (round % 8 == 3) test.cycle_with(test.job_of(uint32_t(round % 4), false, 1), test.idle, 1);
  }
  test.idle_cycles(80);
  test.expect(blocked == 0, "pose port blocked");
  test.expect(test.rejects == 0, "a transfer was rejected");
  test.expect(test.harness.model_entries(1) == 0, "disabled eye stored a pose");
  test.expect(test.harness.stats.dropped == 64, "disabled eye transfers not all dropped");
  test.timing[1].enable = true;
  test.cycle_with(JobIn(), test.pose(1, 10, 0x0005, random_hom(rng)));
  test.expect(test.harness.last_result.stored, "first transfer after enable not stored");
  test.idle_cycles(2);
  test.expect(test.rejects == 0, "first transfer after enable rejected");
  return test.finish();
}

// A tracker sending band-0 poses all through a 72 Hz blanking: every new pose
// replaces the previous one, the table never blocks and band 0 uses the newest.
bool test_pose_blanking(int argc, char** argv) {
  Directed test("blanking72", argc, argv);
  Rng rng(31);
  test.timing[0].num_bands = 16;
  for (uint32_t band = 0; band < 16; ++band) test.band_end(band);
  // Blanking of the 256x256 CI raster at 72 Hz is about 60 lines of 160
  // cycles; one pose every 40 cycles gives 240 poses.
  uint32_t seq = 0xFF00;
  Hom newest{};
  long waited = 0;
  for (int index = 0; index < 240; ++index) {
    newest = random_hom(rng);
    waited += test.send(test.pose(0, 0, seq, newest));
    seq = (seq + 1) & 0xFFFF;
    test.expect(test.harness.model_entries(0) == 1, "table holds more than the newest pose");
    test.idle_cycles(39);
  }
  test.expect(waited == 0, "pose port blocked in blanking");
  test.expect(test.rejects == 0, "blanking pose rejected");
  test.expect(test.band_end(0) == Directed::times16(newest), "band 0 did not use the newest pose");
  return test.finish();
}

}  // namespace

int main(int argc, char** argv) {
  const char* path = case_path(argc, argv, "dv/tests/cases/pose_streams.txt");
  std::string only;
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], "+test=", 6) == 0) only = argv[index] + 6;
  }
  bool ok = true;
  bool any = false;
  auto want = [&](const char* name) {
    bool selected = only.empty() || only == name;
    any = any || selected;
    return selected;
  };
  if (want("dr1")) ok = test_pose_dr1(argc, argv) && ok;
  if (want("interp")) ok = test_pose_interp(argc, argv) && ok;
  if (want("seq_reset")) ok = test_pose_seq_reset(argc, argv) && ok;
  if (want("disabled")) ok = test_pose_disabled(argc, argv) && ok;
  if (want("blanking72")) ok = test_pose_blanking(argc, argv) && ok;
  if (want("random")) {
    std::vector<Run> runs = read_runs(path);
    if (runs.empty()) {
      std::fprintf(stderr, "tb_pose: no runs in %s\n", path);
      return 1;
    }
    for (const Run& run : runs) ok = test_pose_random(run, argc, argv) && ok;
  }
  if (!any) {
    std::fprintf(stderr, "tb_pose: no test named %s\n", only.c_str());
    return 1;
  }
  std::printf("tb_pose: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
