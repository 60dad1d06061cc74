// =============================================================================
// tb_ctrl.cpp : commits, epochs and live registers through both timing units
// =============================================================================
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "Vvgm_ctrl_harness.h"
#include "tb_common.h"
#include "timing_model.h"
#include "verilated.h"
#include "vgm_regs.h"

namespace {

const int kEyes = 2;
const uint32_t kHTotal = 120, kVTotal90 = 50, kVTotal72 = 60, kHActive = 64, kVActive = 32;
const uint32_t kJobLead = 200, kFlipLead = 700;
const uint32_t kBands = kVActive / 16;

// One accepted COMMIT: what it set in each eye's bank
struct CommitBank {
  uint32_t pitch[kEyes];
  bool enable[kEyes];
  EyeConfig raster[kEyes];
};

// Raster registers of the reset bank
EyeConfig reset_raster() {
  EyeConfig cfg;
  cfg.h_total = VGM_H_TOTAL_RESET;
  cfg.v_total_90 = VGM_V_TOTAL_90_RESET;
  cfg.v_total_72 = VGM_V_TOTAL_72_RESET;
  cfg.h_active = VGM_ACTIVE_RESET & 0xFFFu;
  cfg.v_active = (VGM_ACTIVE_RESET >> 16) & 0xFFFu;
  cfg.job_lead = VGM_JOB_LEAD_RESET;
  cfg.flip_lead = VGM_FLIP_LEAD_RESET;
  return cfg;
}

// Record of the commit rules of the interface specification, section 8.5,
// and of the live registers of section 8.6, kept from the writes that fired
struct Record {
  std::vector<CommitBank> commits;  // commit 0 is the reset bank
  uint32_t active[kEyes] = {0, 0};
  bool pending = false;
  uint32_t pending_commit = 0;
  bool taken[kEyes] = {false, false};
  uint32_t epoch = 0;
  uint32_t refused = 0;
  // Shadow values software wrote
  uint32_t shadow_pitch[kEyes] = {VGM_SRC_PITCH_RESET, VGM_SRC_PITCH_RESET};
  bool shadow_enable[kEyes] = {false, false};
  EyeConfig shadow_raster[kEyes] = {reset_raster(), reset_raster()};
  // Live registers
  uint32_t live_ctrl[kEyes] = {0, 0};
  uint32_t mesh_lo[kEyes] = {0, 0}, mesh_hi[kEyes] = {0, 0};
  uint64_t mesh_base[kEyes] = {0, 0};

  Record() {
    commits.push_back({{VGM_SRC_PITCH_RESET, VGM_SRC_PITCH_RESET}, {false, false}, {reset_raster(), reset_raster()}});
  }

  // The commit whose bank an eye takes at a rollover in this cycle
  uint32_t next_bank(int eye) const { return pending && !taken[eye] ? pending_commit : active[eye]; }

  // One cycle: a commit write firing now and the rollovers of this cycle.
  // Returns whether the commit was refused.
  bool step(bool commit, const bool rollover[kEyes], long& at_once, long& at_rollover) {
    bool refuse = commit && pending;
    refused += refuse;
    if (commit && !pending) {
      commits.push_back({{shadow_pitch[0], shadow_pitch[1]},
                         {shadow_enable[0], shadow_enable[1]},
                         {shadow_raster[0], shadow_raster[1]}});
      pending_commit = uint32_t(commits.size() - 1);
      bool all = true;
      for (int eye = 0; eye < kEyes; ++eye) {
        taken[eye] = !commits[active[eye]].enable[eye];
        if (taken[eye]) {
          active[eye] = pending_commit;
          ++at_once;
        }
        all = all && taken[eye];
      }
      pending = !all;
      if (all) epoch += 1;
    } else if (pending) {
      bool all = true;
      for (int eye = 0; eye < kEyes; ++eye) {
        if (!taken[eye] && rollover[eye]) {
          taken[eye] = true;
          active[eye] = pending_commit;
          ++at_rollover;
        }
        all = all && taken[eye];
      }
      if (all) {
        pending = false;
        epoch += 1;
        taken[0] = taken[1] = false;
      }
    }
    return refuse;
  }
};

struct Write {
  uint32_t addr, data;
  uint64_t at;  // first cycle it is presented
};

struct Counts {
  long jobs = 0, rollovers = 0, slots = 0, commits = 0, refused = 0, at_once = 0, at_rollover = 0;
  long commit_in_rollover = 0, commit_before = 0, commit_after = 0, split_mesh = 0, old_rate_slots = 0;
  long resets = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context) : dut(new Vvgm_ctrl_harness(context)) {}

  std::unique_ptr<Vvgm_ctrl_harness> dut;
  Record record;
  Checker check;
  Counts counts;
  uint64_t cycle = 0;
  std::deque<Write> writes;
  bool write_open = false;
  Write open_write{};
  // Per eye: commit and frame tag of the frame being prepared, and of every tag
  uint32_t frame_commit[kEyes] = {0, 0};
  uint32_t frame_tag[kEyes] = {3, 3};  // the first rollover gives tag 0
  std::map<uint32_t, uint32_t> tag_commit[kEyes];
  std::map<uint32_t, uint32_t> tag_bpp[kEyes];
  uint64_t band0_time[kEyes] = {0, 0};
  bool band0_seen[kEyes] = {false, false};
  // Raster model of each eye, stepped in every cycle once turned on
  bool model_on = false;
  TimingModel model[kEyes];
  std::vector<uint64_t> rollover_cycles[kEyes];
  long model_band0[kEyes] = {0, 0};

  void write(uint32_t addr, uint32_t data, uint64_t at) { writes.push_back({addr, data, at}); }

  // Raise and drop reset so the asynchronous reset sees an edge
  void reset() {
    dut->clk = 0;
    dut->rst_n = 1;
    dut->eval();
    dut->rst_n = 0;
    dut->s_axil_awvalid = dut->s_axil_wvalid = dut->s_axil_arvalid = 0;
    dut->s_axil_bready = 1;
    dut->s_axil_rready = 1;
    dut->s_axil_wstrb = 0xF;
    dut->eval();
    for (int i = 0; i < 4; ++i) {
      dut->clk = 1;
      dut->eval();
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
    dut->eval();
  }

  // Expected bits of the commit and live-register writes taking effect now
  void apply_write(const Write& w, bool rollover[kEyes]) {
    bool commit = w.addr == VGM_CTRL && (w.data & VGM_CTRL_COMMIT_MASK);
    bool refused = record.step(commit, rollover, counts.at_once, counts.at_rollover);
    if (commit) {
      ++counts.commits;
      counts.refused += refused;
      pending_bresp = refused ? 2 : 0;
    } else {
      pending_bresp = 0;
    }
    for (int eye = 0; eye < kEyes; ++eye) {
      uint32_t base = VGM_EYE_BASE(eye);
      EyeConfig& raster = record.shadow_raster[eye];
      if (w.addr == base + VGM_H_TOTAL) raster.h_total = w.data & 0xFFFu;
      if (w.addr == base + VGM_V_TOTAL_90) raster.v_total_90 = w.data & 0xFFFu;
      if (w.addr == base + VGM_V_TOTAL_72) raster.v_total_72 = w.data & 0xFFFu;
      if (w.addr == base + VGM_ACTIVE) {
        raster.h_active = w.data & 0xFFFu;
        raster.v_active = (w.data >> 16) & 0xFFFu;
      }
      if (w.addr == base + VGM_JOB_LEAD) raster.job_lead = w.data & 0xFFFFu;
      if (w.addr == base + VGM_FLIP_LEAD) raster.flip_lead = w.data & 0xFFFFFFu;
      if (w.addr == base + VGM_SRC_PITCH) record.shadow_pitch[eye] = w.data & VGM_SRC_PITCH_MASK;
      if (w.addr == base + VGM_EYE_CTRL) record.shadow_enable[eye] = w.data & VGM_EYE_CTRL_ENABLE_MASK;
      if (w.addr == base + VGM_LIVE_CTRL) record.live_ctrl[eye] = w.data & 3u;
      if (w.addr == base + VGM_MESH_BASE_LO) record.mesh_lo[eye] = w.data & VGM_MESH_BASE_LO_ADDR_MASK;
      if (w.addr == base + VGM_MESH_BASE_HI) {
        record.mesh_hi[eye] = w.data & VGM_MESH_BASE_HI_ADDR_MASK;
        record.mesh_base[eye] = (uint64_t(record.mesh_hi[eye]) << 27) | (record.mesh_lo[eye] >> 5);
      }
    }
  }

  int pending_bresp = 0;
  int expect_bresp = -1;

  void tick() {
    // AXI4-Lite master: one write at a time, address and data together
    if (!write_open && !writes.empty() && writes.front().at <= cycle) {
      open_write = writes.front();
      writes.pop_front();
      write_open = true;
    }
    dut->s_axil_awvalid = write_open;
    dut->s_axil_wvalid = write_open;
    dut->s_axil_awaddr = open_write.addr;
    dut->s_axil_wdata = open_write.data;
    dut->clk = 0;
    dut->eval();

    bool fire = write_open && dut->s_axil_awready && dut->s_axil_wready;
    bool rollover[kEyes];
    for (int eye = 0; eye < kEyes; ++eye) rollover[eye] = (dut->timing_rollover >> eye) & 1u;

    check_outputs(rollover);
    if (model_on) check_model();

    // Commits that fired next to one of eye 0's rollovers
    bool commit_fire = fire && open_write.addr == VGM_CTRL;
    if (commit_fire && rollover[0]) ++counts.commit_in_rollover;
    if (commit_fire && last_rollover + 1 == cycle) ++counts.commit_after;
    if (rollover[0] && last_commit + 1 == cycle) ++counts.commit_before;
    if (rollover[0]) last_rollover = cycle;
    if (commit_fire) last_commit = cycle;

    // Record of the commit sequencer for this cycle
    if (fire) {
      apply_write(open_write, rollover);
      write_open = false;
      expect_bresp = pending_bresp;
    } else {
      long unused_once = 0, unused_rollover = 0;
      record.step(false, rollover, unused_once, unused_rollover);
      counts.at_once += unused_once;
      counts.at_rollover += unused_rollover;
    }

    dut->clk = 1;
    dut->eval();
    ++cycle;
    if (dut->s_axil_bvalid) {
      check.expect(dut->s_axil_bresp, expect_bresp, "bresp", cycle);
    }
  }

  uint64_t last_rollover = ~0ull - 1, last_commit = ~0ull - 1;

  // A disabled eye that takes an enabling COMMIT starts its raster, with a
  // rollover, in the next cycle
  void check_start(int eye, uint64_t commit) {
    uint64_t first = ~0ull;
    for (uint64_t at : rollover_cycles[eye]) {
      if (at > commit) {
        first = at;
        break;
      }
    }
    check.expect(first, commit + 1, eye ? "eye 1 start rollover" : "eye 0 start rollover", commit);
  }

  void check_outputs(const bool rollover[kEyes]) {
    const FieldMap& job_map = band_job_map();
    const FieldMap& frame_map = frame_cfg_map();
    const FieldMap& slot_map = encode_slot_map();
    static const char* const enable_name[kEyes] = {"eye 0 pose enable", "eye 1 pose enable"};
    for (int eye = 0; eye < kEyes; ++eye) {
      // The pose enable follows ENABLE of the bank the eye runs now
      check.expect((dut->regs_pose_enable >> eye) & 1u, record.commits[record.active[eye]].enable[eye],
                   enable_name[eye], cycle);
      if ((dut->timing_job_valid >> eye) & 1u) {
        const uint32_t* words = dut->timing_job.data();
        uint32_t k = frame_commit[eye];
        check.expect(job_map.get(words, eye, "epoch"), k & 15u, "job.epoch", cycle);
        check.expect(job_map.get(words, eye, "pitch"), record.commits[k].pitch[eye], "job.src.pitch", cycle);
        check.expect(job_map.get(words, eye, "frame_tag"), frame_tag[eye], "job.frame_tag", cycle);
        if (job_map.get(words, eye, "band") == 0) {
          band0_time[eye] = cycle;
          band0_seen[eye] = true;
        }
        ++counts.jobs;
      }
      if (rollover[eye]) {
        rollover_cycles[eye].push_back(cycle);
        const uint32_t* words = dut->timing_frame_cfg.data();
        uint32_t k = record.next_bank(eye);
        uint32_t tag = uint32_t(frame_map.get(words, eye, "frame_tag"));
        check.expect(frame_map.get(words, eye, "epoch"), k & 15u, "frame_cfg.epoch", cycle);
        check.expect(frame_map.get(words, eye, "mesh_base"), record.mesh_base[eye], "frame_cfg.mesh_base",
                     cycle);
        check.expect(tag, (frame_tag[eye] + 1) & 3u, "frame_cfg.frame_tag", cycle);
        frame_commit[eye] = k;
        frame_tag[eye] = tag;
        tag_commit[eye][tag] = k;
        tag_bpp[eye][tag] = record.live_ctrl[eye] & 1u;
        ++counts.rollovers;
      }
      if ((dut->timing_slot_valid >> eye) & 1u) {
        uint32_t words[3] = {uint32_t(dut->timing_slot[0]), uint32_t(dut->timing_slot[1]),
                             uint32_t(dut->timing_slot[2])};
        uint32_t tag = uint32_t(slot_map.get(words, eye, "frame_tag"));
        auto known = tag_commit[eye].find(tag);
        if (known == tag_commit[eye].end()) {
          check.expect(1, 0, "slot of a frame without a rollover", cycle);
        } else {
          check.expect(slot_map.get(words, eye, "epoch"), known->second & 15u, "slot.epoch", cycle);
          check.expect(slot_map.get(words, eye, "bpp10"), tag_bpp[eye][tag], "slot.bpp10", cycle);
          counts.old_rate_slots += tag != frame_tag[eye] && tag_bpp[eye][tag] != (record.live_ctrl[eye] & 1u);
        }
        ++counts.slots;
      }
    }
  }

  // Band jobs, rollovers and band count of each eye against its model, fed
  // with the bank that the eye sees in this cycle
  void check_model() {
    static const char* const job_name[kEyes] = {"eye 0 job_valid", "eye 1 job_valid"};
    static const char* const band_name[kEyes] = {"eye 0 job.band", "eye 1 job.band"};
    static const char* const rollover_name[kEyes] = {"eye 0 rollover", "eye 1 rollover"};
    static const char* const bands_name[kEyes] = {"eye 0 num_bands", "eye 1 num_bands"};
    const FieldMap& job_map = band_job_map();
    for (int eye = 0; eye < kEyes; ++eye) {
      const CommitBank& bank = record.commits[record.next_bank(eye)];
      TimingInputs in;
      in.cfg = bank.raster[eye];
      in.cfg.enable = bank.enable[eye];
      in.cfg.refresh72 = record.live_ctrl[eye] & 2u;
      TimingOutputs want = model[eye].outputs(in);
      bool job = (dut->timing_job_valid >> eye) & 1u;
      check.expect(job, want.job_valid, job_name[eye], cycle);
      if (job && want.job_valid) {
        check.expect(job_map.get(dut->timing_job.data(), eye, "band"), want.job.band, band_name[eye], cycle);
      }
      check.expect((dut->timing_rollover >> eye) & 1u, want.rollover, rollover_name[eye], cycle);
      check.expect((dut->timing_num_bands >> (8 * eye)) & 0xFFu, want.num_bands, bands_name[eye], cycle);
      if (want.job_valid && want.job.band == 0) ++model_band0[eye];
      model[eye].step(in);
    }
  }

  // Reset in the middle of traffic: the master drops what it had queued and
  // the record starts again from the reset bank
  void reset_mid(int cycles) {
    dut->rst_n = 0;
    dut->eval();
    dut->s_axil_awvalid = dut->s_axil_wvalid = dut->s_axil_arvalid = 0;
    for (int i = 0; i < cycles; ++i) {
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      ++cycle;
    }
    dut->clk = 0;
    dut->rst_n = 1;
    dut->eval();
    record = Record();
    writes.clear();
    write_open = false;
    expect_bresp = -1;
    for (int eye = 0; eye < kEyes; ++eye) {
      frame_commit[eye] = 0;
      frame_tag[eye] = 3;
      tag_commit[eye].clear();
      tag_bpp[eye].clear();
      band0_seen[eye] = false;
    }
    ++counts.resets;
  }

  void run(uint64_t cycles) {
    for (uint64_t end = cycle + cycles; cycle < end;) tick();
  }

  // Cycle of eye 0's next rollover, from its band-0 issue
  uint64_t next_rollover(int eye) const { return band0_time[eye] + uint64_t(16) * kHTotal * (kBands - 1); }

  uint32_t read(uint32_t addr) {
    dut->s_axil_arvalid = 1;
    dut->s_axil_araddr = addr;
    uint32_t value = 0xBADBADBA;
    for (int i = 0; i < 20; ++i) {
      bool take = dut->s_axil_arready;
      tick();
      if (take) dut->s_axil_arvalid = 0;
      if (dut->s_axil_rvalid) {
        value = dut->s_axil_rdata;
        break;
      }
    }
    dut->s_axil_arvalid = 0;
    return value;
  }
};

bool run(uint64_t seed, int frames, int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Bench tb(&context);
  Rng rng(seed);
  tb.reset();

  // Raster of both eyes, eye 0 enabled by the first commit. The first write
  // is presented in the first cycle out of reset.
  auto setup = [&tb]() {
    for (int eye = 0; eye < kEyes; ++eye) {
      uint32_t base = VGM_EYE_BASE(eye);
      tb.write(base + VGM_H_TOTAL, kHTotal, 0);
      tb.write(base + VGM_V_TOTAL_90, kVTotal90, 0);
      tb.write(base + VGM_V_TOTAL_72, kVTotal72, 0);
      tb.write(base + VGM_ACTIVE, (kVActive << 16) | kHActive, 0);
      tb.write(base + VGM_JOB_LEAD, kJobLead, 0);
      tb.write(base + VGM_FLIP_LEAD, kFlipLead, 0);
      tb.write(base + VGM_SRC_PITCH, 1 + eye, 0);
    }
    tb.write(VGM_EYE_BASE(0) + VGM_EYE_CTRL, VGM_EYE_CTRL_ENABLE_MASK, 0);
    tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK, 0);
    tb.run(200);
    for (int i = 0; i < 12000 && !tb.band0_seen[0]; ++i) tb.tick();
  };
  setup();

  uint32_t pitch = 100;
  bool eye1_on = false;
  for (int frame = 0; frame < frames && tb.check.errors == 0; ++frame) {
    // One reset in the middle of the run, with writes still queued
    if (frame == frames / 2) {
      tb.run(rng.below(3000));
      tb.reset_mid(1 + int(rng.below(3)));
      eye1_on = false;
      setup();
    }

    // Wait for eye 0's band 0, then aim writes at its coming rollover
    uint64_t seen = tb.band0_time[0];
    for (int i = 0; i < 20000 && tb.band0_time[0] == seen; ++i) tb.tick();
    uint64_t roll = tb.next_rollover(0);
    int mode = int(rng.below(4));
    int offset = mode == 0 ? 0 : mode == 1 ? -1 : mode == 2 ? 1 : -int(rng.below(600)) - 2;

    // New shadow values well before, the COMMIT at the chosen cycle
    for (int eye = 0; eye < kEyes; ++eye) tb.write(VGM_EYE_BASE(eye) + VGM_SRC_PITCH, pitch++, roll - 900);
    if ((frame == frames / 3 || frame == frames / 2 + frames / 6) && !eye1_on) {
      tb.write(VGM_EYE_BASE(1) + VGM_EYE_CTRL, VGM_EYE_CTRL_ENABLE_MASK, roll - 900);
      eye1_on = true;
    }
    tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK, uint64_t(int64_t(roll) + offset));

    // A second COMMIT soon after meets the first one pending while an eye waits
    if (rng.chance(30)) tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK, roll + 40);

    // Live registers: bit rate and refresh toggled, mesh base split around the
    // rollover with its low word before and its upper word after
    int eye = int(rng.below(kEyes));
    tb.write(VGM_EYE_BASE(eye) + VGM_LIVE_CTRL, uint32_t(rng.below(4)), roll - 300);
    if (rng.chance(50)) {
      tb.write(VGM_EYE_BASE(0) + VGM_MESH_BASE_LO, uint32_t(rng.next()) & VGM_MESH_BASE_LO_ADDR_MASK, roll - 200);
      tb.write(VGM_EYE_BASE(0) + VGM_MESH_BASE_HI, uint32_t(rng.below(256)), roll + 60);
      ++tb.counts.split_mesh;
    }
    tb.run(roll + 100 - tb.cycle);
  }
  tb.run(20000);

  uint32_t epoch = tb.read(VGM_EPOCH);
  tb.check.expect(epoch, tb.record.epoch, "EPOCH", tb.cycle);
  uint32_t errors = tb.read(VGM_COMMIT_ERRORS);
  tb.check.expect(errors, tb.record.refused, "COMMIT_ERRORS", tb.cycle);
  tb.dut->final();

  const Counts& c = tb.counts;
  std::printf("tb_ctrl: seed %llu, %llu cycles, %ld jobs, %ld rollovers, %ld slots, %ld commits (%ld refused, "
              "%ld taken at once, %ld at a rollover), EPOCH %u\n",
              (unsigned long long)seed, (unsigned long long)tb.cycle, c.jobs, c.rollovers, c.slots, c.commits,
              c.refused, c.at_once, c.at_rollover, epoch);
  std::printf("tb_ctrl: COMMIT in the rollover cycle %ld, one cycle before %ld, one cycle after %ld, mesh base "
              "split around a rollover %ld, old-frame slots after a bit-rate change %ld, resets %ld, %ld checks, "
              "%ld mismatches\n",
              c.commit_in_rollover, c.commit_before, c.commit_after, c.split_mesh, c.old_rate_slots, c.resets,
              tb.check.checks, tb.check.errors);
  bool exercised = c.commit_in_rollover > 0 && c.commit_before > 0 && c.commit_after > 0 && c.refused > 0 &&
                   c.at_once > 0 && c.at_rollover > 0 && c.split_mesh > 0 && c.old_rate_slots > 0 && c.resets > 0;
  if (!exercised) std::printf("tb_ctrl: run exercised too little\n");
  return exercised && tb.check.errors == 0;
}

// Both eyes enabled by one COMMIT after each was programmed by a COMMIT of
// its own, then stopped together and started again on a taller raster. The
// band count is checked in the start cycle too, because the pose unit checks
// the band of a transfer arriving there against it.
bool run_together(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Bench tb(&context);
  tb.reset();
  tb.model_on = true;

  const uint32_t job_lead[kEyes] = {1500, 500};
  auto raster = [&tb, &job_lead](int eye, uint32_t v_active, uint32_t v_total, bool enable) {
    uint32_t base = VGM_EYE_BASE(eye);
    tb.write(base + VGM_H_TOTAL, kHTotal, 0);
    tb.write(base + VGM_V_TOTAL_90, v_total, 0);
    tb.write(base + VGM_ACTIVE, (v_active << 16) | kHActive, 0);
    tb.write(base + VGM_JOB_LEAD, job_lead[eye], 0);
    tb.write(base + VGM_FLIP_LEAD, kFlipLead, 0);
    tb.write(base + VGM_EYE_CTRL, enable ? VGM_EYE_CTRL_ENABLE_MASK : 0u, 0);
  };
  auto both_started = [&tb]() { return tb.model[0].running() && tb.model[1].running(); };
  auto both_stopped = [&tb]() { return !tb.model[0].running() && !tb.model[1].running(); };
  auto run_while = [&tb](uint64_t limit, const std::function<bool()>& busy) {
    for (uint64_t end = tb.cycle + limit; tb.cycle < end && busy();) tb.tick();
  };

  // First start, from the reset copy of the frame configuration
  for (int eye = 0; eye < kEyes; ++eye) {
    raster(eye, 32, 90, false);
    tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK, 0);
  }
  for (int eye = 0; eye < kEyes; ++eye) tb.write(VGM_EYE_BASE(eye) + VGM_EYE_CTRL, VGM_EYE_CTRL_ENABLE_MASK, 0);
  tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK, 0);
  run_while(2000, [&] { return !both_started(); });
  uint64_t first_commit = tb.last_commit;
  tb.run(3 * 90 * kHTotal);
  for (int eye = 0; eye < kEyes; ++eye) tb.check_start(eye, first_commit);
  long first_band0[kEyes] = {tb.model_band0[0], tb.model_band0[1]};

  // Stop both, then start both again with the previous frame copy still held
  for (int eye = 0; eye < kEyes; ++eye) tb.write(VGM_EYE_BASE(eye) + VGM_EYE_CTRL, 0, tb.cycle);
  tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK, tb.cycle);
  run_while(3 * 90 * kHTotal, [&] { return !both_stopped(); });
  tb.run(500);
  for (int eye = 0; eye < kEyes; ++eye) raster(eye, 48, 100, true);
  tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK, 0);
  run_while(2000, [&] { return !both_started(); });
  uint64_t second_commit = tb.last_commit;
  tb.run(3 * 100 * kHTotal);
  for (int eye = 0; eye < kEyes; ++eye) tb.check_start(eye, second_commit);

  uint32_t epoch = tb.read(VGM_EPOCH);
  tb.check.expect(epoch, tb.record.epoch, "EPOCH", tb.cycle);
  tb.dut->final();

  std::printf("tb_ctrl: together, enabling commits at %llu and %llu, band-0 issues per eye %ld and %ld, "
              "EPOCH %u, %ld checks, %ld mismatches\n",
              (unsigned long long)first_commit, (unsigned long long)second_commit, tb.model_band0[0],
              tb.model_band0[1], epoch, tb.check.checks, tb.check.errors);
  bool exercised = true;
  for (int eye = 0; eye < kEyes; ++eye) {
    exercised = exercised && first_band0[eye] >= 3 && tb.model_band0[eye] >= first_band0[eye] + 3;
  }
  if (!exercised) std::printf("tb_ctrl: together run exercised too little\n");
  return exercised && tb.check.errors == 0;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int frames = 40;
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], "+seed=", 6) == 0) seed = std::strtoull(argv[index] + 6, nullptr, 10);
    if (std::strncmp(argv[index], "+frames=", 8) == 0) frames = std::atoi(argv[index] + 8);
  }
  bool together = run_together(argc, argv);
  bool ok = run(seed, frames, argc, argv) && together;
  std::printf("tb_ctrl: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
