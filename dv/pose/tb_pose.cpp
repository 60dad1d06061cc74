// =============================================================================
// tb_pose.cpp : vgm_pose against the acceptance and selection model
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vvgm_pose.h"
#include "pose_model.h"
#include "tb_fields.h"
#include "verilated.h"

namespace {

constexpr int kJobWidth = 176;
constexpr int kHomWidth = 288;
constexpr int kCoordJobWidth = kJobWidth + kHomWidth;

struct Stats {
  long accepted = 0, rejected = 0, jobs = 0, selections_changed = 0, full_cycles = 0;
  long late_offers = 0, wraps = 0, resets = 0, rollover_offers = 0;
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
  CoordJobOut last_out[2];

  void tick(bool reset, const PoseXfer& xfer, const EyeTiming timing[2]) {
    dut_->rst_n = reset ? 0 : 1;
    dut_->pose_valid = xfer.valid;
    dut_->pose_eye = xfer.eye;
    dut_->pose_band = xfer.band;
    dut_->pose_seq = xfer.seq;
    for (int word = 0; word < 9; ++word) dut_->pose_coeff[word] = xfer.hom[word];
    uint32_t job_words[11] = {0};
    uint32_t next_band = 0, num_bands = 0;
    for (int eye = 0; eye < 2; ++eye) {
      const JobIn& job = timing[eye].job;
      int base = eye * kJobWidth;
      // band, last_band, then the other fields filled from the tag word
      FieldMap::set_bits(job_words, base + kJobWidth - 8, 8, job.band);
      FieldMap::set_bits(job_words, base + kJobWidth - 9, 1, job.last_band);
      FieldMap::set_bits(job_words, base, 32, job.tag);
      FieldMap::set_bits(job_words, base + 32, 32, job.tag * 2654435761u);
      dut_->timing_pose_job_valid = 0;
      next_band |= (timing[eye].next_band & 0xFF) << (8 * eye);
      num_bands |= (timing[eye].num_bands & 0xFF) << (8 * eye);
    }
    for (int word = 0; word < 11; ++word) dut_->timing_pose_job[word] = job_words[word];
    dut_->timing_pose_job_valid = (timing[0].job.valid ? 1 : 0) | (timing[1].job.valid ? 2 : 0);
    dut_->timing_pose_next_band = next_band;
    dut_->timing_pose_num_bands = num_bands;
    dut_->clk = 0;
    dut_->eval();

    if (reset) {
      model_ = PoseModel();
      reject_pending_[0] = reject_pending_[1] = false;
      check.expect(dut_->pose_ready, 0, "pose_ready in reset", cycle);
    } else {
      bool ready = model_.ready(xfer.eye);
      last_ready = dut_->pose_ready;
      check.expect(dut_->pose_ready, ready, "pose_ready", cycle);
      if (!model_.ready(xfer.eye)) ++stats.full_cycles;
      for (int eye = 0; eye < 2; ++eye) {
        bool reject = (dut_->pose_regs_reject >> eye) & 1;
        last_reject[eye] = reject;
        check.expect(reject, reject_pending_[eye], eye ? "reject[1]" : "reject[0]", cycle);
        check_output(eye);
      }
      PoseXfer offered = xfer;
      offered.valid = xfer.valid;
      PoseModel::Result result;
      try {
        result = model_.step(offered, timing, cycle);
      } catch (const std::exception& error) {
        std::fprintf(stderr, "tb_pose: %s at cycle %llu\n", error.what(),
                     (unsigned long long)cycle);
        ++check.errors;
      }
      model_.advance();
      reject_pending_[0] = reject_pending_[1] = false;
      if (result.accepted) {
        reject_pending_[xfer.eye] = result.rejected;
        stats.accepted += !result.rejected;
        stats.rejected += result.rejected;
      }
      accepted_now_ = result.accepted;
      if (std::getenv("TB_POSE_TRACE") && result.accepted) {
        std::fprintf(stderr, "cycle %llu eye %d band %u seq %04x next %u nb %u job %d/%u/%d -> %s\n",
                     (unsigned long long)cycle, xfer.eye, xfer.band, xfer.seq,
                     timing[xfer.eye].next_band, timing[xfer.eye].num_bands,
                     timing[xfer.eye].job.valid, timing[xfer.eye].job.band,
                     timing[xfer.eye].job.last_band, result.rejected ? "reject" : "store");
      }
      stats.jobs += timing[0].job.valid + timing[1].job.valid;
    }
    dut_->clk = 1;
    dut_->eval();
    context_.timeInc(1);
    ++cycle;
  }

  bool accepted_now() const { return accepted_now_; }
  size_t model_entries(int eye) const { return model_.entries(eye); }
  void finish() { dut_->final(); }

 private:
  void check_output(int eye) {
    CoordJobOut want = model_.output(eye);
    bool valid = (dut_->pose_coord_job_valid >> eye) & 1;
    check.expect(valid, want.valid, eye ? "coord_job_valid[1]" : "coord_job_valid[0]", cycle);
    last_out[eye].valid = valid;
    if (!want.valid || !valid) return;
    const uint32_t* words = dut_->pose_coord_job.data();
    int base = eye * kCoordJobWidth;
    Hom hom;
    for (int index = 0; index < 9; ++index) {
      hom[index] = uint32_t(FieldMap::get_bits(words, base + 32 * index, 32));
      check.expect(hom[index], want.hom[index], "coord_job.hom", cycle);
    }
    last_out[eye].hom = hom;
    int job_base = base + kHomWidth;
    check.expect(FieldMap::get_bits(words, job_base + kJobWidth - 8, 8), want.job.band,
                 "coord_job.band", cycle);
    check.expect(FieldMap::get_bits(words, job_base + kJobWidth - 9, 1), want.job.last_band,
                 "coord_job.last_band", cycle);
    check.expect(FieldMap::get_bits(words, job_base, 32), want.job.tag, "coord_job.w_min",
                 cycle);
    check.expect(FieldMap::get_bits(words, job_base + 32, 32), want.job.tag * 2654435761u,
                 "coord_job.src", cycle);
  }

  VerilatedContext context_;
  std::unique_ptr<Vvgm_pose> dut_;
  PoseModel model_;
  bool reject_pending_[2] = {false, false};
  bool accepted_now_ = false;
};

// Band job source standing in for one eye's timing unit
struct JobSource {
  uint32_t num_bands = 4;
  uint32_t next_band = 0;
  uint32_t countdown = 10;
  uint32_t pending_num_bands = 4;
  bool rolled = false;

  // Job of this cycle; the band counter moves at the next call
  JobIn issue(Rng& rng) {
    JobIn job;
    if (rolled) {
      num_bands = pending_num_bands;
      rolled = false;
    }
    if (countdown == 0) {
      job.valid = true;
      job.band = next_band;
      job.last_band = next_band == num_bands - 1;
      job.tag = uint32_t(rng.next());
    }
    return job;
  }
  void advance(const JobIn& job, Rng& rng, uint32_t max_gap) {
    if (job.valid) {
      if (job.last_band) {
        next_band = 0;
        pending_num_bands = rng.chance(10) ? 135 : 1 + uint32_t(rng.below(9));
        rolled = true;
        countdown = 5 + uint32_t(rng.below(max_gap * 3));
      } else {
        ++next_band;
        countdown = uint32_t(rng.below(max_gap));
      }
    } else {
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
};

std::vector<Run> read_runs(const char* path) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "tb_pose: cannot open %s\n", path);
    std::exit(2);
  }
  std::vector<Run> runs;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    std::istringstream words(line);
    std::string key;
    if (!(words >> key) || key[0] == '#') continue;
    Run run;
    int reset = 0;
    if (key != "run" || !(words >> run.name >> run.seed >> run.cycles >> run.offer_percent >>
                          run.max_gap >> reset)) {
      std::fprintf(stderr, "tb_pose: %s:%d: cannot parse '%s'\n", path, number, line.c_str());
      std::exit(2);
    }
    run.mid_reset = reset != 0;
    runs.push_back(run);
  }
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
  uint32_t sent_seq[2] = {0xFFF0u, uint32_t(rng.below(65536))};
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

    EyeTiming timing[2];
    for (int eye = 0; eye < 2; ++eye) {
      timing[eye].job = reset ? JobIn() : sources[eye].issue(rng);
      timing[eye].next_band = sources[eye].next_band;
      timing[eye].num_bands = sources[eye].num_bands;
    }

    // New transfer once the previous one has been taken
    if (!reset && !xfer.valid && rng.chance(run.offer_percent)) {
      xfer.valid = true;
      xfer.eye = int(rng.below(2));
      const EyeTiming& eye_timing = timing[xfer.eye];
      uint32_t kind = uint32_t(rng.below(100));
      uint32_t& seq = sent_seq[xfer.eye];
      if (kind < 6) {
        xfer.seq = (seq - uint32_t(rng.below(3))) & 0xFFFFu;        // repeated or older
      } else if (kind < 9) {
        xfer.seq = (seq + 32768u + uint32_t(rng.below(32768))) & 0xFFFFu;  // behind by wrap
      } else if (kind < 12) {
        seq = (seq + 100u + uint32_t(rng.below(400))) & 0xFFFFu;
        xfer.seq = seq;
      } else {
        seq = (seq + 1u + uint32_t(rng.below(3))) & 0xFFFFu;
        xfer.seq = seq;
      }
      if (xfer.seq < 8 && xfer.eye == 0) ++harness.stats.wraps;
      uint32_t band_kind = uint32_t(rng.below(100));
      uint32_t next = eye_timing.next_band;
      if (eye_timing.job.valid && band_kind < 40) {
        xfer.band = eye_timing.job.band;   // late, or the last band at the rollover
        ++harness.stats.late_offers;
        if (eye_timing.job.last_band) ++harness.stats.rollover_offers;
      } else if (band_kind < 50) {
        xfer.band = next ? next - 1 : 0;
      } else if (band_kind < 55) {
        xfer.band = eye_timing.num_bands + uint32_t(rng.below(3));
      } else {
        xfer.band = next + uint32_t(rng.below(4));
      }
      xfer.band &= 0xFF;
      xfer.hom = random_hom(rng);
    }

    harness.tick(reset, xfer, timing);
    if (!reset) {
      if (harness.accepted_now()) xfer.valid = false;
      for (int eye = 0; eye < 2; ++eye) sources[eye].advance(timing[eye].job, rng, run.max_gap);
    }
    if (harness.check.errors > 20) break;
  }
  harness.finish();
  const Stats& stats = harness.stats;
  std::printf(
      "tb_pose: %-8s %7llu cycles, %6ld jobs, %5ld accepted, %5ld rejected, %5ld full-table "
      "cycles, %4ld late offers (%ld at rollover), %ld resets, %ld checks, %ld mismatches\n",
      run.name.c_str(), (unsigned long long)harness.cycle, stats.jobs, stats.accepted,
      stats.rejected, stats.full_cycles, stats.late_offers, stats.rollover_offers, stats.resets,
      harness.check.checks, harness.check.errors);
  bool exercised = stats.accepted > 100 && stats.rejected > 20 && stats.full_cycles > 0 &&
                   stats.late_offers > 0;
  if (!exercised) std::fprintf(stderr, "tb_pose: run %s exercised too little\n", run.name.c_str());
  return exercised && harness.check.errors == 0;
}

// Design review DR-1: a pose sent in blanking for band 0 is used by band 0,
// and a pose for the last band arriving in the rollover cycle is rejected.
bool test_pose_dr1(int argc, char** argv) {
  Harness harness(argc, argv);
  Rng rng(99);
  EyeTiming timing[2];
  PoseXfer idle;
  bool ok = true;
  auto expect = [&](bool condition, const char* what) {
    if (!condition) {
      std::fprintf(stderr, "tb_pose: dr1: %s at cycle %llu\n", what,
                   (unsigned long long)harness.cycle);
      ok = false;
    }
  };

  for (int cycle = 0; cycle < 3; ++cycle) harness.tick(true, idle, timing);

  uint32_t num_bands = 4;
  timing[0].num_bands = num_bands;
  timing[1].num_bands = num_bands;
  Hom blank_pose = random_hom(rng);
  Hom late_pose = random_hom(rng);
  Hom rollover_pose = random_hom(rng);
  Hom used_by_band0[2];
  long rejects = 0;

  // Drives one cycle, optionally with a job of eye 0 and a transfer
  auto cycle_with = [&](const JobIn& job, const PoseXfer& xfer) {
    timing[0].job = job;
    harness.tick(false, xfer, timing);
    rejects += harness.last_reject[0];
    if (job.valid) {
      timing[0].next_band = job.last_band ? 0 : job.band + 1;
    }
  };
  auto job_of = [&](uint32_t band) {
    JobIn job;
    job.valid = true;
    job.band = band;
    job.last_band = band == num_bands - 1;
    job.tag = band + 1;
    return job;
  };
  auto output_after = [&](int cycles) {
    CoordJobOut out;
    for (int cycle = 0; cycle < cycles; ++cycle) {
      cycle_with(JobIn(), idle);
      if (harness.last_out[0].valid) out = harness.last_out[0];
    }
    return out;
  };

  for (int frame = 0; frame < 3; ++frame) {
    for (uint32_t band = 0; band < num_bands; ++band) {
      PoseXfer xfer;
      if (band == num_bands - 1 && frame == 1) {
        // Last band's pose presented in the rollover cycle itself
        xfer.valid = true;
        xfer.eye = 0;
        xfer.band = band;
        xfer.seq = 2;
        xfer.hom = late_pose;
      } else if (band == num_bands - 1 && frame == 2) {
        // Band 0 of the next frame presented in the rollover cycle
        xfer.valid = true;
        xfer.eye = 0;
        xfer.band = 0;
        xfer.seq = 3;
        xfer.hom = rollover_pose;
      }
      long before = rejects;
      cycle_with(job_of(band), xfer);
      CoordJobOut out = output_after(3);
      if (frame == 1 && band == num_bands - 1) {
        expect(rejects == before + 1 || harness.stats.rejected == 1,
               "last-band pose in the rollover cycle not rejected");
        expect(out.hom == blank_pose, "rollover band did not keep the band-0 homography");
      }
      if (band == 0 && frame >= 1) used_by_band0[frame - 1] = out.hom;
      for (int gap = 0; gap < 10; ++gap) cycle_with(JobIn(), idle);
    }
    // Blanking after the rollover
    if (frame == 0) {
      PoseXfer xfer;
      xfer.valid = true;
      xfer.eye = 0;
      xfer.band = 0;
      xfer.seq = 1;
      xfer.hom = blank_pose;
      expect(harness.last_ready, "pose_ready low in blanking");
      cycle_with(JobIn(), xfer);
      expect(harness.accepted_now(), "blanking pose not taken");
      output_after(2);
      expect(!harness.last_reject[0], "blanking pose for band 0 rejected");
    }
  }
  // Band 0 of a fourth frame uses the pose taken in the third rollover cycle
  cycle_with(job_of(0), idle);
  CoordJobOut fourth = output_after(3);

  expect(used_by_band0[0] == blank_pose, "band 0 did not use the pose sent in blanking");
  expect(used_by_band0[1] == blank_pose, "band 0 of the next frame changed without a pose");
  expect(fourth.hom == rollover_pose, "band-0 pose taken in the rollover cycle not used");
  expect(harness.stats.rejected == 1, "reject count is not exactly one");
  expect(rejects == 1, "reject pulses are not exactly one");
  harness.finish();
  std::printf("tb_pose: test_pose_dr1 %ld checks, %ld mismatches, %ld rejects: %s\n",
              harness.check.checks, harness.check.errors, rejects, ok ? "ok" : "failed");
  return ok && harness.check.errors == 0;
}

}  // namespace

int main(int argc, char** argv) {
  const char* path = "dv/tests/cases/pose_streams.txt";
  std::string only;
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], "+cases=", 7) == 0) path = argv[index] + 7;
    if (std::strncmp(argv[index], "+test=", 6) == 0) only = argv[index] + 6;
  }
  bool ok = true;
  if (only.empty() || only == "dr1") ok = test_pose_dr1(argc, argv) && ok;
  if (only.empty() || only == "random") {
    std::vector<Run> runs = read_runs(path);
    if (runs.empty()) {
      std::fprintf(stderr, "tb_pose: no runs in %s\n", path);
      return 1;
    }
    for (const Run& run : runs) ok = test_pose_random(run, argc, argv) && ok;
  }
  std::printf("tb_pose: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
