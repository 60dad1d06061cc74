// =============================================================================
// tb_timing.cpp : vgm_timing against the raster reference model
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vvgm_timing.h"
#include "tb_common.h"
#include "timing_model.h"
#include "verilated.h"

namespace {

// Flip armed at a set offset from rollover `rollover` (the start is rollover
// 0), with its flip band worked out by hand: band `band` of the frame that
// rollover `frame` starts
struct DirectedArm {
  uint32_t rollover = 0;
  int64_t offset = 0;
  uint32_t band = 0;
  uint32_t frame = 0;
};

// Arms swept over [lo, hi], one offset per frame, around each rollover
// (band < 0) or around the cycle FLIP_LEAD before band `band`'s issue
struct Window {
  int64_t lo = 0;
  int64_t hi = 0;
  int band = -1;
};

// Epoch, bit rate and W_MIN of the bank, set at an offset from the start
// cycle, and the values that every slot and job of a frame must carry
struct BankValues {
  uint64_t offset = 0;
  uint32_t epoch = 0;
  uint32_t bpp10 = 0;
  uint32_t w_min = 0;
};

struct FrameExpect {
  uint32_t frame = 0;
  BankValues values;
  long slots = 0;
  long jobs = 0;
};

struct Scenario {
  std::string name;
  uint64_t seed = 1;
  uint64_t cycles = 0;
  int stop_percent = 0;
  bool mid_reset = false;
  bool quiet = false;
  std::vector<EyeConfig> configs;
  std::vector<DirectedArm> arms;
  std::vector<Window> windows;
  bool start_sweep = false;
  bool restarts = false;
  bool has_bank = false;
  BankValues bank;
  std::vector<BankValues> changes;
  std::vector<FrameExpect> expects;
};

// Scenario file: "scenario <name> <seed> <cycles> <stop %> <mid reset>" then
// "cfg h_active v_active h_total v_total_90 v_total_72 job_lead flip_lead"
// lines, optional "quiet", "arm <rollover> <offset> <band> <frame>",
// "sweep <lo> <hi>", "boundary <band> <lo> <hi>" and "startsweep" lines,
// "bank <epoch> <bpp10> <w_min>", "change <offset> <epoch> <bpp10> <w_min>"
// and "expect <frame> <epoch> <bpp10> <w_min>" lines, and "end".
std::vector<Scenario> read_scenarios(const char* path) {
  std::vector<Scenario> list;
  read_case_lines("tb_timing", path, [&list](const std::string& key, std::istringstream& words) {
    if (key == "scenario") {
      Scenario scenario;
      int reset = 0;
      const bool ok = bool(words >> scenario.name >> scenario.seed >> scenario.cycles >>
                           scenario.stop_percent >> reset);
      scenario.mid_reset = reset != 0;
      list.push_back(scenario);
      return ok;
    }
    if (key == "end") return true;
    if (list.empty()) return false;
    Scenario& scenario = list.back();
    if (key == "cfg") {
      EyeConfig cfg;
      const bool ok = bool(words >> cfg.h_active >> cfg.v_active >> cfg.h_total >> cfg.v_total_90 >>
                           cfg.v_total_72 >> cfg.job_lead >> cfg.flip_lead);
      scenario.configs.push_back(cfg);
      return ok;
    }
    if (key == "quiet") {
      scenario.quiet = true;
      return true;
    }
    if (key == "arm") {
      DirectedArm arm;
      const bool ok = bool(words >> arm.rollover >> arm.offset >> arm.band >> arm.frame);
      scenario.arms.push_back(arm);
      return ok;
    }
    if (key == "sweep") {
      Window window;
      const bool ok = bool(words >> window.lo >> window.hi) && window.lo <= window.hi;
      scenario.windows.push_back(window);
      return ok;
    }
    if (key == "boundary") {
      Window window;
      const bool ok = bool(words >> window.band >> window.lo >> window.hi) && window.band >= 0 &&
                      window.lo <= window.hi && scenario.quiet;
      scenario.windows.push_back(window);
      return ok;
    }
    if (key == "startsweep") {
      scenario.start_sweep = true;
      return true;
    }
    if (key == "restarts") {
      scenario.restarts = true;
      return true;
    }
    if (key == "bank") {
      scenario.has_bank = true;
      return bool(words >> scenario.bank.epoch >> scenario.bank.bpp10 >> std::hex >>
                  scenario.bank.w_min);
    }
    if (key == "change") {
      BankValues change;
      const bool ok = bool(words >> change.offset >> change.epoch >> change.bpp10 >> std::hex >>
                           change.w_min) && change.offset > 0 && scenario.quiet;
      scenario.changes.push_back(change);
      return ok;
    }
    if (key == "expect") {
      // Frames are counted from the start, so the raster must stay put
      FrameExpect expect;
      const bool ok = bool(words >> expect.frame >> expect.values.epoch >> expect.values.bpp10 >>
                           std::hex >> expect.values.w_min) && scenario.quiet &&
                      !scenario.mid_reset && scenario.stop_percent == 0 && scenario.has_bank;
      scenario.expects.push_back(expect);
      return ok;
    }
    return false;
  });
  return list;
}

void pack_cfg(const EyeConfig& cfg, uint32_t* words) {
  const FieldMap& map = eye_cfg_map();
  map.set(words, "enable", cfg.enable);
  map.set(words, "border_mode", cfg.border_mode);
  map.set(words, "bpp10", cfg.bpp10);
  map.set(words, "refresh72", cfg.refresh72);
  map.set(words, "h_total", cfg.h_total);
  map.set(words, "v_total_90", cfg.v_total_90);
  map.set(words, "v_total_72", cfg.v_total_72);
  map.set(words, "h_active", cfg.h_active);
  map.set(words, "v_active", cfg.v_active);
  map.set(words, "job_lead", cfg.job_lead);
  map.set(words, "flip_lead", cfg.flip_lead);
  map.set(words, "lookahead_lines", cfg.lookahead);
  map.set(words, "src_width", cfg.src_width);
  map.set(words, "src_height", cfg.src_height);
  map.set(words, "src_pitch", cfg.src_pitch);
  map.set(words, "buf_base", cfg.buf_base);
  map.set(words, "mesh_base", cfg.mesh_base);
  map.set(words, "mesh_pitch", cfg.mesh_pitch);
  map.set(words, "border_color", cfg.border_color);
  map.set(words, "w_min", cfg.w_min);
  map.set(words, "epoch", cfg.epoch);
}

// Randomize the fields that do not change the raster.
void scramble_live(EyeConfig& cfg, Rng& rng) {
  cfg.border_mode = rng.chance(50);
  cfg.bpp10 = rng.chance(50);
  cfg.refresh72 = rng.chance(30);
  cfg.lookahead = uint32_t(rng.below(16));
  cfg.src_width = uint32_t(rng.below(4096));
  cfg.src_height = uint32_t(rng.below(4096));
  cfg.src_pitch = uint32_t(rng.below(65536));
  cfg.mesh_base = rng.next() & field_mask(35);
  cfg.mesh_pitch = uint32_t(rng.below(65536)) & ~31u;
  cfg.border_color = uint32_t(rng.next() & field_mask(30));
  cfg.w_min = uint32_t(rng.next());
  cfg.epoch = uint32_t(rng.below(16));
}

struct Counts {
  long jobs = 0, rollovers = 0, slots = 0, flips = 0, replaced = 0, issue_arms = 0;
  long resets = 0, stops = 0, frames_72 = 0, frames_90 = 0, rollover_changes = 0;
  long old_rate_slots = 0, start_skips = 0, swept = 0, directed = 0, directed_taken = 0;
  long swept_frames = 0;
  long starts = 0, start_arms = 0, start_cycle_arms = 0, start_cycle_later_bands = 0;
  uint32_t start_offsets = 0;
};

// An arm planned for a given cycle, and what it must give when directed
struct PlannedArm {
  bool directed = false;
  uint32_t band = 0;
  uint32_t frame = 0;
  bool start = false;
};

void compare(const Vvgm_timing& dut, const TimingOutputs& want, Checker& check, uint64_t cycle) {
  check.expect(dut.timing_slot_valid, want.slot_valid, "slot_valid", cycle);
  if (want.slot_valid) {
    const FieldMap& map = encode_slot_map();
    uint32_t words[2] = {uint32_t(dut.timing_slot), uint32_t(uint64_t(dut.timing_slot) >> 32)};
    check.expect(map.get(words, "line"), want.slot_line, "slot.line", cycle);
    check.expect(map.get(words, "first_line"), want.slot_first, "slot.first_line", cycle);
    check.expect(map.get(words, "last_line"), want.slot_last, "slot.last_line", cycle);
    check.expect(map.get(words, "frame_tag"), want.slot_tag, "slot.frame_tag", cycle);
    check.expect(map.get(words, "bpp10"), want.slot_bpp10, "slot.bpp10", cycle);
    check.expect(map.get(words, "epoch"), want.slot_epoch, "slot.epoch", cycle);
    check.expect(map.get(words, "h_active"), want.slot_h_active, "slot.h_active", cycle);
  }
  check.expect(dut.timing_vblank_start, want.vblank_start, "vblank_start", cycle);
  check.expect(dut.timing_job_valid, want.job_valid, "job_valid", cycle);
  if (want.job_valid) {
    const FieldMap& map = band_job_map();
    const uint32_t* words = dut.timing_job.data();
    check.expect(map.get(words, "band"), want.job.band, "job.band", cycle);
    check.expect(map.get(words, "last_band"), want.job.last_band, "job.last_band", cycle);
    check.expect(map.get(words, "frame_tag"), want.job.frame_tag, "job.frame_tag", cycle);
    check.expect(map.get(words, "epoch"), want.job.epoch, "job.epoch", cycle);
    check.expect(map.get(words, "flip"), want.job.flip, "job.flip", cycle);
    check.expect(map.get(words, "h_active"), want.job.h_active, "job.h_active", cycle);
    check.expect(map.get(words, "v_active"), want.job.v_active, "job.v_active", cycle);
    check.expect(map.get(words, "w_min"), want.job.w_min, "job.w_min", cycle);
    check.expect(map.get(words, "base"), want.job.base, "job.src.base", cycle);
    check.expect(map.get(words, "pitch"), want.job.pitch, "job.src.pitch", cycle);
    check.expect(map.get(words, "width"), want.job.width, "job.src.width", cycle);
    check.expect(map.get(words, "height"), want.job.height, "job.src.height", cycle);
    check.expect(map.get(words, "border_mode"), want.job.border_mode, "job.src.border_mode", cycle);
    check.expect(map.get(words, "border_color"), want.job.border_color, "job.src.border_color",
                 cycle);
  }
  check.expect(dut.timing_next_band, want.next_band, "next_band", cycle);
  check.expect(dut.timing_num_bands, want.num_bands, "num_bands", cycle);
  check.expect(dut.timing_rollover, want.rollover, "rollover", cycle);
  if (want.rollover) {
    const FieldMap& map = frame_cfg_map();
    const uint32_t* words = dut.timing_frame_cfg.data();
    check.expect(map.get(words, "frame_tag"), want.frame_tag, "frame_cfg.frame_tag", cycle);
    check.expect(map.get(words, "epoch"), want.frame_epoch, "frame_cfg.epoch", cycle);
    check.expect(map.get(words, "h_active"), want.frame_h_active, "frame_cfg.h_active", cycle);
    check.expect(map.get(words, "v_active"), want.frame_v_active, "frame_cfg.v_active", cycle);
    check.expect(map.get(words, "mesh_base"), want.frame_mesh_base, "frame_cfg.mesh_base", cycle);
    check.expect(map.get(words, "mesh_pitch"), want.frame_mesh_pitch, "frame_cfg.mesh_pitch",
                 cycle);
    check.expect(map.get(words, "w_min"), want.frame_w_min, "frame_cfg.w_min", cycle);
    check.expect(dut.timing_frame_start, want.frame_start, "frame_start", cycle);
    const FieldMap& src = src_desc_map();
    const uint32_t* src_words = dut.timing_frame_src.data();
    check.expect(src.get(src_words, "base"), want.frame_src.base, "frame_src.base", cycle);
    check.expect(src.get(src_words, "pitch"), want.frame_src.pitch, "frame_src.pitch", cycle);
    check.expect(src.get(src_words, "width"), want.frame_src.width, "frame_src.width", cycle);
    check.expect(src.get(src_words, "height"), want.frame_src.height, "frame_src.height", cycle);
    check.expect(src.get(src_words, "border_mode"), want.frame_src.border_mode,
                 "frame_src.border_mode", cycle);
    check.expect(src.get(src_words, "border_color"), want.frame_src.border_color,
                 "frame_src.border_color", cycle);
  }
  check.expect(dut.timing_regs_flip_pending, want.flip_pending, "flip_pending", cycle);
  check.expect(dut.timing_flip_valid, want.flip_pending, "flip_valid", cycle);
  if (want.flip_pending) {
    check.expect(dut.timing_regs_flip_band, want.flip_band, "flip_band", cycle);
    check.expect(dut.timing_flip_band, want.flip_band, "timing_flip_band", cycle);
    const FieldMap& map = src_desc_map();
    const uint32_t* words = dut.timing_flip_src.data();
    check.expect(map.get(words, "base"), want.flip_src.base, "flip_src.base", cycle);
    check.expect(map.get(words, "pitch"), want.flip_src.pitch, "flip_src.pitch", cycle);
    check.expect(map.get(words, "width"), want.flip_src.width, "flip_src.width", cycle);
    check.expect(map.get(words, "height"), want.flip_src.height, "flip_src.height", cycle);
    check.expect(map.get(words, "border_mode"), want.flip_src.border_mode,
                 "flip_src.border_mode", cycle);
    check.expect(map.get(words, "border_color"), want.flip_src.border_color,
                 "flip_src.border_color", cycle);
  }
  check.expect(dut.timing_regs_flip_replaced, want.flip_replaced, "flip_replaced", cycle);
  check.expect(dut.timing_axi_slack, want.slack, "axi_slack", cycle);
}

// Arms of a start sweep land 1 to kStartWindow cycles after the start cycle.
constexpr uint32_t kStartWindow = 16;

// Arms for rollover `index`, due at `rollover`. A boundary window is placed
// from the frame gap of a steady raster, (v_total - v_active + 16) lines.
// Window offsets advance by one for every frame that is armed.
void plan_arms(const Scenario& scenario, const EyeConfig& cfg, uint32_t index, uint64_t rollover,
               uint64_t now, std::map<uint64_t, PlannedArm>& planned, long& swept_frames) {
  for (const DirectedArm& arm : scenario.arms) {
    if (arm.rollover != index) continue;
    int64_t when = int64_t(rollover) + arm.offset;
    if (when <= int64_t(now)) {
      std::fprintf(stderr, "tb_timing: scenario %s: arm at rollover %u%+lld is already past\n",
                   scenario.name.c_str(), arm.rollover, (long long)arm.offset);
      std::exit(2);
    }
    planned[uint64_t(when)] = {true, arm.band, arm.frame};
  }
  // Every third frame is left alone so that a flip far ahead is taken too
  if (index < 2 || index % 3 == 0 || scenario.windows.empty()) return;
  uint64_t gap = uint64_t(cfg.v_total() - cfg.v_active + 16) * cfg.h_total;
  uint64_t lead = cfg.flip_lead ? cfg.flip_lead : 1;
  for (const Window& window : scenario.windows) {
    int64_t offset = window.lo + swept_frames % (window.hi - window.lo + 1);
    int64_t base = int64_t(rollover);
    if (window.band >= 0) base += int64_t(gap + 16ull * window.band * cfg.h_total) - int64_t(lead);
    int64_t when = base + offset;
    if (when > int64_t(now) && !planned.count(uint64_t(when))) planned[uint64_t(when)] = PlannedArm();
  }
  ++swept_frames;
}

bool run_scenario(const Scenario& scenario, int argc, char** argv, Checker& check) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  auto dut = std::make_unique<Vvgm_timing>(&context);
  TimingModel model;
  Rng rng(scenario.seed);
  Counts counts;

  TimingInputs in;
  size_t config_index = 0;
  in.cfg = scenario.configs[0];
  scramble_live(in.cfg, rng);
  in.cfg.enable = true;
  in.cfg.buf_base = rng.next() & field_mask(34);
  if (scenario.has_bank) {
    in.cfg.epoch = scenario.bank.epoch;
    in.cfg.bpp10 = scenario.bank.bpp10 != 0;
    in.cfg.w_min = scenario.bank.w_min;
  }
  std::vector<FrameExpect> expects = scenario.expects;
  uint64_t start_at = 0;
  bool started_once = false;
  long frame_slots = 0;
  long frame_jobs = 0;

  // Reset with enable already high, so the first cycle after reset starts
  int reset_cycles = 4;
  uint64_t reset_at = scenario.mid_reset ? scenario.cycles / 2 + rng.below(1000) : ~0ull;
  uint64_t next_change = 2000 + rng.below(4000);
  uint64_t enable_at = 0;
  int replace_burst = 0;
  bool change_after_rollover = false;
  uint32_t taken_tag = 0;
  bool taken_bpp10 = false;
  uint64_t watchdog = scenario.cycles + 100000;

  // Timing fields of the previous cycle's bank, for arms in a start cycle
  uint32_t last_cfg_words[10] = {0};
  bool last_in_reset = true;
  bool start_cycle_armed = false;

  // Planned arms by cycle, rollovers since the last reset, and the flip band
  // that the latest directed arm must show and take
  std::map<uint64_t, PlannedArm> planned;
  uint32_t rollovers_seen = 0;
  bool check_directed = false;
  bool directed_live = false;
  PlannedArm last_directed;

  dut->clk = 0;
  dut->rst_n = 0;
  uint64_t cycle = 0;
  for (; cycle < scenario.cycles; ++cycle) {
    if (cycle >= watchdog) {
      std::fprintf(stderr, "tb_timing: watchdog expired\n");
      return false;
    }
    bool in_reset = reset_cycles > 0;
    if (cycle == reset_at) {
      reset_cycles = 3;
      in_reset = true;
      ++counts.resets;
    }

    // Configuration changes between and within frames, some in the cycle of
    // the rollover (sampled there) and some in the cycle after it (left for
    // the next rollover)
    int64_t issue_now = model.next_issue_time();
    bool at_rollover = issue_now >= 0 && uint64_t(issue_now) == model.now() &&
                       model.next_issue_last();
    if (!in_reset && !scenario.quiet && (at_rollover || change_after_rollover) && rng.chance(40)) {
      next_change = cycle;
      ++counts.rollover_changes;
    }
    change_after_rollover = at_rollover && !in_reset;
    if (!in_reset && !scenario.quiet && cycle >= next_change) {
      config_index = (config_index + 1) % scenario.configs.size();
      bool enable = in.cfg.enable;
      uint64_t base = in.cfg.buf_base;
      in.cfg = scenario.configs[config_index];
      scramble_live(in.cfg, rng);
      in.cfg.enable = enable;
      in.cfg.buf_base = base;
      next_change = cycle + 1000 + rng.below(20000);
    }
    if (!in_reset && !scenario.quiet && scenario.stop_percent && in.cfg.enable && rng.below(100000) <
        uint64_t(scenario.stop_percent)) {
      in.cfg.enable = false;
      enable_at = cycle + 5000 + rng.below(20000);
      ++counts.stops;
    }
    if (!in.cfg.enable && cycle >= enable_at) in.cfg.enable = true;

    // Directed bank changes after the start
    for (const BankValues& change : scenario.changes) {
      if (!in_reset && started_once && cycle == start_at + change.offset) {
        in.cfg.epoch = change.epoch;
        in.cfg.bpp10 = change.bpp10 != 0;
        in.cfg.w_min = change.w_min;
      }
    }

    // Planned arms first, then random ones in issue cycles, in replacing
    // bursts and in start cycles. An arm follows a BUF_BASE_HI write, so the
    // bank cannot change in its cycle, and a start cycle takes an arm only
    // where the bank is that of the cycle before (an eye enabled again while
    // it stopped, restarting at its stop).
    EyeConfig timing_fields = in.cfg;
    timing_fields.buf_base = 0;
    uint32_t cfg_words_now[10] = {0};
    pack_cfg(timing_fields, cfg_words_now);
    bool steady = !last_in_reset && std::equal(cfg_words_now, cfg_words_now + 10, last_cfg_words);
    std::copy(cfg_words_now, cfg_words_now + 10, last_cfg_words);
    last_in_reset = in_reset;

    in.flip_arm = false;
    bool start_cycle = !model.running() && in.cfg.enable;
    PlannedArm arm_now;
    auto found = planned.find(cycle);
    if (!in_reset && found != planned.end()) {
      arm_now = found->second;
      planned.erase(found);
      in.flip_arm = !start_cycle || steady;
      counts.start_skips += !in.flip_arm;
      counts.swept += in.flip_arm && !arm_now.directed;
    } else if (!in_reset && !scenario.quiet) {
      int64_t issue_time = model.next_issue_time();
      bool at_issue = issue_time >= 0 && uint64_t(issue_time) == model.now();
      if (start_cycle && steady) {
        in.flip_arm = true;
      } else if (at_issue && rng.chance(25)) {
        in.flip_arm = true;
        ++counts.issue_arms;
      } else if (replace_burst > 0 && rng.chance(2)) {
        in.flip_arm = true;
        --replace_burst;
      } else if (rng.below(4000) == 0) {
        in.flip_arm = true;
        replace_burst = int(rng.below(3));
      }
    }
    if (in.flip_arm && start_cycle && !steady && !arm_now.directed) {
      in.flip_arm = false;
      ++counts.start_skips;
    }
    counts.start_cycle_arms += in.flip_arm && start_cycle;
    if (in.flip_arm) in.cfg.buf_base = rng.next() & field_mask(34);

    // Warp line, usually just ahead of the raster
    if (rng.chance(1)) in.line_valid = !in.line_valid;
    if (rng.chance(2)) {
      uint32_t active = in.cfg.v_active ? in.cfg.v_active : 1;
      in.line = uint32_t(rng.below(active + 2));
    }

    uint32_t cfg_words[10] = {0};
    pack_cfg(in.cfg, cfg_words);
    for (int word = 0; word < 10; ++word) dut->regs_timing_cfg[word] = cfg_words[word];
    dut->regs_timing_flip_arm = in.flip_arm;
    dut->coord_timing_line_valid = in.line_valid;
    dut->coord_timing_line = in.line;
    dut->rst_n = in_reset ? 0 : 1;
    dut->clk = 0;
    dut->eval();

    if (in_reset) {
      model.reset();
      --reset_cycles;
      planned.clear();
      rollovers_seen = 0;
      check_directed = false;
      directed_live = false;
    } else {
      TimingOutputs want = model.outputs(in);
      compare(*dut, want, check, cycle);
      counts.start_cycle_later_bands += start_cycle_armed && want.flip_pending && want.flip_band != 0;

      // Every slot and job of an expected frame against the case file, with
      // frames counted by their slots and jobs from the start
      if (!started_once && want.rollover && start_cycle) {
        started_once = true;
        start_at = cycle;
      }
      if (!expects.empty()) {
        const uint32_t lines = scenario.configs[0].v_active;
        const uint32_t bands = lines / 16;
        if (dut->timing_slot_valid) {
          const FieldMap& map = encode_slot_map();
          uint32_t words[2] = {uint32_t(dut->timing_slot), uint32_t(uint64_t(dut->timing_slot) >> 32)};
          for (FrameExpect& expect : expects) {
            if (uint64_t(expect.frame) != uint64_t(frame_slots / lines)) continue;
            check.expect(map.get(words, "epoch"), expect.values.epoch, "expected slot.epoch", cycle);
            check.expect(map.get(words, "bpp10"), expect.values.bpp10, "expected slot.bpp10", cycle);
            ++expect.slots;
          }
          ++frame_slots;
        }
        if (dut->timing_job_valid) {
          const FieldMap& map = band_job_map();
          const uint32_t* words = dut->timing_job.data();
          for (FrameExpect& expect : expects) {
            if (uint64_t(expect.frame) != uint64_t(frame_jobs / bands)) continue;
            check.expect(map.get(words, "epoch"), expect.values.epoch, "expected job.epoch", cycle);
            check.expect(map.get(words, "w_min"), expect.values.w_min, "expected job.w_min", cycle);
            ++expect.jobs;
          }
          ++frame_jobs;
        }
      }
      start_cycle_armed = in.flip_arm && start_cycle;

      // Directed arms against the band worked out by hand
      if (check_directed) {
        check.expect(dut->timing_regs_flip_band, last_directed.band, "directed flip band", cycle);
        check_directed = false;
      }
      const uint32_t* job_words = dut->timing_job.data();
      if (dut->timing_job_valid && band_job_map().get(job_words, "flip") && directed_live) {
        check.expect(band_job_map().get(job_words, "band"), last_directed.band, "directed flip job band",
                     cycle);
        check.expect(rollovers_seen - 1, last_directed.frame, "directed flip job frame", cycle);
        ++counts.directed_taken;
        directed_live = false;
      }
      if (in.flip_arm) {
        counts.start_arms += arm_now.start;
        directed_live = arm_now.directed;
        check_directed = arm_now.directed;
        last_directed = arm_now;
        counts.directed += arm_now.directed;
      }
      // An eye that is stopping is enabled again before its first blanking line
      if (scenario.restarts && want.rollover && !in.cfg.enable) enable_at = cycle + 1 + rng.below(in.cfg.job_lead);
      counts.jobs += want.job_valid;
      counts.rollovers += want.rollover;
      counts.slots += want.slot_valid;
      counts.flips += want.job_valid && want.job.flip;
      counts.replaced += want.flip_replaced;
      if (want.rollover) {
        counts.frames_72 += in.cfg.refresh72;
        counts.frames_90 += !in.cfg.refresh72;
      }
      // Slots of the old frame after a rollover that took a new bit rate
      if (want.rollover) {
        taken_tag = want.frame_tag;
        taken_bpp10 = in.cfg.bpp10;
      }
      counts.old_rate_slots += want.slot_valid && want.slot_tag != taken_tag &&
                               want.slot_bpp10 != taken_bpp10;
      try {
        model.step(in);
      } catch (const std::exception& error) {
        std::fprintf(stderr, "tb_timing: scenario %s: %s at cycle %llu\n",
                     scenario.name.c_str(), error.what(), (unsigned long long)cycle);
        return false;
      }

      // One arm in the cycles after every start, each start one cycle later
      if (want.rollover && start_cycle) {
        ++counts.starts;
        if (scenario.start_sweep) {
          uint32_t offset = 1 + counts.start_offsets % kStartWindow;
          PlannedArm arm;
          arm.start = true;
          if (!planned.count(cycle + offset)) {
            planned[cycle + offset] = arm;
            ++counts.start_offsets;
          }
        }
      }

      // Arms around the rollover that the model has just scheduled
      if (want.rollover) {
        // Arms after the start, which is rollover 0
        if (rollovers_seen == 0) plan_arms(scenario, in.cfg, 0, cycle, cycle, planned, counts.swept_frames);
        ++rollovers_seen;
        // The model counts cycles out of reset only
        int64_t next_rollover = model.rollover_time();
        next_rollover += int64_t(cycle + 1) - int64_t(model.now());
        if (model.rollover_time() >= 0) {
          plan_arms(scenario, in.cfg, rollovers_seen, uint64_t(next_rollover), cycle, planned,
                    counts.swept_frames);
        }
      }
    }
    dut->clk = 1;
    dut->eval();
    context.timeInc(1);
    if (check.errors > 20) break;
  }
  dut->final();
  std::printf(
      "tb_timing: %-10s %8llu cycles, %5ld slots, %4ld jobs, %3ld rollovers, %3ld flips taken, "
      "%3ld replaced, %3ld arms in issue cycles, %ld stops, %ld resets\n"
      "tb_timing: %-10s frames taken at 90 Hz %ld, at 72 Hz %ld, changes at or right after a "
      "rollover %ld, old-frame slots after a bit-rate change %ld, arms in a start cycle %ld (%ld past "
      "band 0)\n",
      scenario.name.c_str(), (unsigned long long)cycle, counts.slots, counts.jobs,
      counts.rollovers, counts.flips, counts.replaced, counts.issue_arms, counts.stops,
      counts.resets, scenario.name.c_str(), counts.frames_90, counts.frames_72,
      counts.rollover_changes, counts.old_rate_slots, counts.start_cycle_arms, counts.start_cycle_later_bands);

  if (scenario.start_sweep) {
    std::printf("tb_timing: %-10s %ld starts, %ld arms 1 to %u cycles after a start\n",
                scenario.name.c_str(), counts.starts, counts.start_arms, kStartWindow);
  }
  if (!scenario.arms.empty() || !scenario.windows.empty() || counts.start_skips) {
    std::printf("tb_timing: %-10s %ld directed arms, %ld of their flips taken, %ld swept arms, "
                "%ld frames swept, %ld arms left out in a start cycle\n",
                scenario.name.c_str(), counts.directed, counts.directed_taken, counts.swept,
                counts.swept_frames, counts.start_skips);
  }

  // A scenario that never exercised its features is a failure too
  bool exercised = counts.jobs > 0 && counts.rollovers > 1 && counts.flips > 0;
  if (!scenario.quiet) {
    exercised = exercised && counts.frames_90 > 0 && counts.frames_72 > 0 &&
                counts.rollover_changes > 0 && counts.old_rate_slots > 0;
  }
  // Restarts at a stop must have taken arms in their start cycle, some of them
  // past band 0
  exercised = exercised && (!scenario.restarts || (counts.start_cycle_arms >= 5 &&
                                                   counts.start_cycle_later_bands > 0));
  // Every offset of every window must have been armed
  long widest = 0;
  for (const Window& window : scenario.windows) widest = std::max(widest, long(window.hi - window.lo + 1));
  exercised = exercised && counts.swept_frames >= widest;
  // A start sweep must have armed at every offset of the window
  exercised = exercised && (!scenario.start_sweep || counts.start_arms >= long(kStartWindow));
  // Every expected frame must have been seen whole
  for (const FrameExpect& expect : expects) {
    const uint32_t lines = scenario.configs[0].v_active;
    if (expect.slots != long(lines) || expect.jobs != long(lines / 16)) {
      std::fprintf(stderr, "tb_timing: scenario %s: frame %u checked on %ld slots and %ld jobs\n",
                   scenario.name.c_str(), expect.frame, expect.slots, expect.jobs);
      exercised = false;
    }
  }
  exercised = exercised && counts.directed == long(scenario.arms.size()) &&
              counts.directed_taken == long(scenario.arms.size()) &&
              (scenario.windows.empty() || counts.swept > 0);
  if (!exercised) std::fprintf(stderr, "tb_timing: scenario %s exercised too little\n",
                               scenario.name.c_str());
  return exercised;
}

}  // namespace

int main(int argc, char** argv) {
  const char* path = case_path(argc, argv, "dv/tests/cases/timing_scenarios.txt");
  std::vector<Scenario> scenarios = read_scenarios(path);
  if (scenarios.empty()) {
    std::fprintf(stderr, "tb_timing: no scenarios in %s\n", path);
    return 1;
  }
  Checker check;
  bool ok = true;
  for (const Scenario& scenario : scenarios) {
    if (scenario.configs.empty()) {
      std::fprintf(stderr, "tb_timing: scenario %s has no cfg\n", scenario.name.c_str());
      return 1;
    }
    ok = run_scenario(scenario, argc, argv, check) && ok;
  }
  std::printf("tb_timing: %ld checks, %ld mismatches\n", check.checks, check.errors);
  if (!ok || check.errors) {
    std::printf("tb_timing: FAIL\n");
    return 1;
  }
  std::printf("tb_timing: PASS\n");
  return 0;
}
