// =============================================================================
// tb_regs.cpp : vgm_regs register-access testbench
// =============================================================================
#include <array>
#include <deque>
#include <memory>

#include "Vvgm_regs.h"
#include "Vvgm_regs___024root.h"
#include "tb_util.h"
#include "verilated.h"
#include "vgm_regs.h"

// -----------------------------------------------------------------------------
// Register map as software sees it
// -----------------------------------------------------------------------------
static const unsigned NUM_EYES = 2;
static const unsigned EYE_RW_NUM = 17;
static const unsigned COUNTER_NUM = 7;
static const unsigned EVENT_NUM = 7;

// Single-bit events of eye_event_t; poisoned_pixels is a count of 0 to 2160 per line
enum EventIndex { EV_LINE_MISSED, EV_POSE, EV_FILL, EV_MESH, EV_FLIP_REPL, EV_FRAME_DONE, EV_FRAME_DROPPED };

// Shadowed eye registers, taken through the pending bank at a commit
static bool is_shadowed(uint32_t offset) {
  switch (offset) {
    case VGM_BUF_BASE_LO:
    case VGM_BUF_BASE_HI:
    case VGM_MESH_BASE_LO:
    case VGM_MESH_BASE_HI:
    case VGM_LIVE_CTRL:
    case VGM_BORDER_COLOR: return false;
    default: return true;
  }
}

static const uint32_t EYE_RW_OFFSET[EYE_RW_NUM] = {
    VGM_EYE_CTRL,   VGM_H_TOTAL,      VGM_V_TOTAL_90,   VGM_V_TOTAL_72,   VGM_ACTIVE,  VGM_JOB_LEAD,
    VGM_SRC_SIZE,   VGM_SRC_PITCH,    VGM_BUF_BASE_LO,  VGM_BUF_BASE_HI,  VGM_MESH_BASE_LO,
    VGM_MESH_BASE_HI, VGM_MESH_PITCH, VGM_LIVE_CTRL,    VGM_BORDER_COLOR, VGM_FLIP_LEAD, VGM_LOOKAHEAD};

static const uint32_t EYE_RW_RESET[EYE_RW_NUM] = {
    VGM_EYE_CTRL_RESET,     VGM_H_TOTAL_RESET,      VGM_V_TOTAL_90_RESET,   VGM_V_TOTAL_72_RESET,
    VGM_ACTIVE_RESET,       VGM_JOB_LEAD_RESET,     VGM_SRC_SIZE_RESET,     VGM_SRC_PITCH_RESET,
    VGM_BUF_BASE_LO_RESET,  VGM_BUF_BASE_HI_RESET,  VGM_MESH_BASE_LO_RESET, VGM_MESH_BASE_HI_RESET,
    VGM_MESH_PITCH_RESET,   VGM_LIVE_CTRL_RESET,    VGM_BORDER_COLOR_RESET, VGM_FLIP_LEAD_RESET,
    VGM_LOOKAHEAD_RESET};

static const uint32_t EYE_RW_FIELDS[EYE_RW_NUM] = {
    VGM_EYE_CTRL_ENABLE_MASK | VGM_EYE_CTRL_BORDER_MODE_MASK,
    VGM_H_TOTAL_MASK,
    VGM_V_TOTAL_90_MASK,
    VGM_V_TOTAL_72_MASK,
    VGM_ACTIVE_H_ACTIVE_MASK | VGM_ACTIVE_V_ACTIVE_MASK,
    VGM_JOB_LEAD_MASK,
    VGM_SRC_SIZE_WIDTH_MASK | VGM_SRC_SIZE_HEIGHT_MASK,
    VGM_SRC_PITCH_MASK,
    VGM_BUF_BASE_LO_ADDR_MASK,
    VGM_BUF_BASE_HI_ADDR_MASK,
    VGM_MESH_BASE_LO_ADDR_MASK,
    VGM_MESH_BASE_HI_ADDR_MASK,
    VGM_MESH_PITCH_MASK,
    VGM_LIVE_CTRL_BPP10_MASK | VGM_LIVE_CTRL_REFRESH72_MASK,
    VGM_BORDER_COLOR_R_MASK | VGM_BORDER_COLOR_G_MASK | VGM_BORDER_COLOR_B_MASK,
    VGM_FLIP_LEAD_MASK,
    VGM_LOOKAHEAD_MASK};

static const uint32_t COUNTER_OFFSET[COUNTER_NUM] = {VGM_MISSED_LINES, VGM_POSE_REJECTS, VGM_FILL_ERRORS,
                                                     VGM_MESH_ERRORS,  VGM_FLIP_REPLACED, VGM_POISONED_PIXELS,
                                                     VGM_DROPPED_FRAMES};

struct ResetEntry {
  uint32_t addr;
  uint32_t value;
};

static std::vector<ResetEntry> reset_table() {
  std::vector<ResetEntry> table = {
      {VGM_ID, VGM_ID_RESET},
      {VGM_VERSION, VGM_VERSION_RESET},
      {VGM_CTRL, VGM_CTRL_RESET},
      {VGM_STATUS, VGM_STATUS_RESET},
      {VGM_IRQ_STATUS, VGM_IRQ_STATUS_RESET},
      {VGM_IRQ_ENABLE, VGM_IRQ_ENABLE_RESET},
      {VGM_EPOCH, VGM_EPOCH_RESET},
      {VGM_COMMIT_ERRORS, VGM_COMMIT_ERRORS_RESET},
      {VGM_W_MIN, VGM_W_MIN_RESET},
  };
  for (unsigned e = 0; e < NUM_EYES; ++e) {
    uint32_t base = VGM_EYE_BASE(e);
    for (unsigned i = 0; i < EYE_RW_NUM; ++i) table.push_back({base + EYE_RW_OFFSET[i], EYE_RW_RESET[i]});
    table.push_back({base + VGM_FLIP_STATUS, VGM_FLIP_STATUS_RESET});
    table.push_back({base + VGM_MISSED_LINES, VGM_MISSED_LINES_RESET});
    table.push_back({base + VGM_POSE_REJECTS, VGM_POSE_REJECTS_RESET});
    table.push_back({base + VGM_FILL_ERRORS, VGM_FILL_ERRORS_RESET});
    table.push_back({base + VGM_MESH_ERRORS, VGM_MESH_ERRORS_RESET});
    table.push_back({base + VGM_FLIP_REPLACED, VGM_FLIP_REPLACED_RESET});
    table.push_back({base + VGM_FRAME_CRC, VGM_FRAME_CRC_RESET});
    table.push_back({base + VGM_FRAME_COUNT, VGM_FRAME_COUNT_RESET});
    table.push_back({base + VGM_POISONED_PIXELS, VGM_POISONED_PIXELS_RESET});
    table.push_back({base + VGM_DROPPED_FRAMES, VGM_DROPPED_FRAMES_RESET});
  }
  return table;
}

// -----------------------------------------------------------------------------
// Reference model of the register block
// -----------------------------------------------------------------------------
struct Inputs {
  uint32_t flip_band[NUM_EYES] = {0, 0};
  bool flip_pending[NUM_EYES] = {false, false};
  bool event[NUM_EYES][EVENT_NUM] = {};
  uint32_t poisoned[NUM_EYES] = {0, 0};
  bool rollover[NUM_EYES] = {false, false};
  uint32_t frame_crc[NUM_EYES] = {0, 0};
};

// One eye's shadowed registers as a bank; only the shadowed words are used
struct Bank {
  uint32_t rw[EYE_RW_NUM];
  uint32_t w_min;
  bool enable() const { return rw[0] & VGM_EYE_CTRL_ENABLE_MASK; }
};

struct Model {
  uint32_t eye_rw[NUM_EYES][EYE_RW_NUM];
  uint32_t counter[NUM_EYES][COUNTER_NUM];
  uint32_t frame_count[NUM_EYES];
  uint32_t frame_crc[NUM_EYES];
  uint64_t buf_base[NUM_EYES], mesh_base[NUM_EYES];
  uint32_t irq_status, irq_enable, w_min, epoch, commit_errors;
  bool commit_done, pending;
  bool taken[NUM_EYES];
  Bank pending_bank[NUM_EYES], active[NUM_EYES];
  // Outcome of the last step, for directed checks
  bool last_reject = false, last_applied = false;
  long applied_count = 0, reject_count = 0, at_once_count = 0, at_rollover_count = 0;

  void reset() {
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      for (unsigned i = 0; i < EYE_RW_NUM; ++i) eye_rw[e][i] = EYE_RW_RESET[i];
      for (unsigned c = 0; c < COUNTER_NUM; ++c) counter[e][c] = 0;
      frame_count[e] = 0;
      frame_crc[e] = 0;
      buf_base[e] = 0;
      mesh_base[e] = 0;
      taken[e] = false;
    }
    irq_status = VGM_IRQ_STATUS_RESET;
    irq_enable = VGM_IRQ_ENABLE_RESET;
    w_min = VGM_W_MIN_RESET;
    epoch = VGM_EPOCH_RESET;
    commit_errors = VGM_COMMIT_ERRORS_RESET;
    commit_done = false;
    pending = false;
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      pending_bank[e] = shadow(e);
      active[e] = shadow(e);
    }
  }

  Bank shadow(unsigned e) const {
    Bank bank;
    for (unsigned i = 0; i < EYE_RW_NUM; ++i) bank.rw[i] = eye_rw[e][i];
    bank.w_min = w_min;
    return bank;
  }

  // The bank an eye takes at its next rollover
  const Bank &next(unsigned e) const { return pending && !taken[e] ? pending_bank[e] : active[e]; }
  uint32_t next_epoch() const { return (epoch + (pending ? 1 : 0)) & 0xFu; }

  // Decode: -1 unmapped, otherwise eye (0, 1) or 2 for global, with offset
  static bool decode(uint32_t addr, int &eye, uint32_t &offset) {
    addr &= 0xFFCu;
    if (addr < 0x100u) {
      eye = 2;
      offset = addr;
      return addr <= VGM_W_MIN;
    }
    if (addr < 0x300u) {
      eye = int(addr / 0x100u) - 1;
      offset = addr & 0xFFu;
      return offset <= VGM_DROPPED_FRAMES;
    }
    return false;
  }

  static bool is_commit(uint32_t addr, uint32_t data, uint8_t strb) {
    int eye;
    uint32_t offset;
    return decode(addr, eye, offset) && eye == 2 && offset == VGM_CTRL && (strb & 1u) &&
           (data & VGM_CTRL_COMMIT_MASK);
  }

  // Response of a write taking effect now
  bool write_slverr(uint32_t addr, uint32_t data, uint8_t strb) const {
    int eye;
    uint32_t offset;
    if (!decode(addr, eye, offset)) return true;
    return is_commit(addr, data, strb) && pending;
  }

  uint32_t read(uint32_t addr, const Inputs &in, bool &slverr) const {
    int eye;
    uint32_t offset;
    slverr = !decode(addr, eye, offset);
    if (slverr) return 0;
    if (eye == 2) {
      switch (offset) {
        case VGM_ID: return VGM_ID_RESET;
        case VGM_VERSION: return VGM_VERSION_RESET;
        case VGM_CTRL: return 0;
        case VGM_STATUS:
          return (commit_done ? VGM_STATUS_COMMIT_DONE_MASK : 0) | (pending ? VGM_STATUS_COMMIT_PENDING_MASK : 0);
        case VGM_IRQ_STATUS: return irq_status;
        case VGM_IRQ_ENABLE: return irq_enable;
        case VGM_EPOCH: return epoch;
        case VGM_COMMIT_ERRORS: return commit_errors;
        case VGM_W_MIN: return w_min;
      }
      return 0xDEADBEEF;
    }
    for (unsigned i = 0; i < EYE_RW_NUM; ++i) {
      if (offset == EYE_RW_OFFSET[i]) return eye_rw[eye][i];
    }
    for (unsigned c = 0; c < COUNTER_NUM; ++c) {
      if (offset == COUNTER_OFFSET[c]) return counter[eye][c];
    }
    if (offset == VGM_FLIP_STATUS) {
      return ((in.flip_band[eye] << VGM_FLIP_STATUS_BAND_SHIFT) & VGM_FLIP_STATUS_BAND_MASK) |
             (in.flip_pending[eye] ? VGM_FLIP_STATUS_PENDING_MASK : 0);
    }
    if (offset == VGM_FRAME_CRC) return frame_crc[eye];
    if (offset == VGM_FRAME_COUNT) return frame_count[eye];
    return 0xDEADBEEF;
  }

  static uint32_t saturate(uint32_t count, uint32_t step) {
    uint64_t sum = uint64_t(count) + step;
    return sum > VGM_COUNTER_MAX ? VGM_COUNTER_MAX : uint32_t(sum);
  }

  // Commit sequencer: a COMMIT copies the shadow registers into the pending
  // bank; a disabled eye takes it at once, an enabled one at its next
  // rollover after the COMMIT's cycle; EPOCH counts commits both eyes took.
  void step_commit(bool commit, const Inputs &in) {
    last_reject = commit && pending;
    last_applied = false;
    bool all = true;
    if (commit && !pending) {
      for (unsigned e = 0; e < NUM_EYES; ++e) {
        pending_bank[e] = shadow(e);
        taken[e] = !active[e].enable();
        if (taken[e]) {
          active[e] = pending_bank[e];
          ++at_once_count;
        }
        all = all && taken[e];
      }
      pending = !all;
      last_applied = all;
      commit_done = all;
    } else if (pending) {
      for (unsigned e = 0; e < NUM_EYES; ++e) {
        if (!taken[e] && in.rollover[e]) {
          taken[e] = true;
          active[e] = pending_bank[e];
          ++at_rollover_count;
        }
        all = all && taken[e];
      }
      if (all) {
        pending = false;
        last_applied = true;
        commit_done = true;
        for (unsigned e = 0; e < NUM_EYES; ++e) taken[e] = false;
      }
    }
    if (last_applied) {
      epoch += 1;
      ++applied_count;
    }
    if (last_reject) {
      commit_errors = saturate(commit_errors, 1);
      ++reject_count;
    }
  }

  // One clock edge: an optional write and the cycle's events
  void step(bool wr, uint32_t addr, uint32_t data, uint8_t strb, const Inputs &in) {
    uint32_t byte_mask = 0;
    for (unsigned b = 0; b < 4; ++b) {
      if ((strb >> b) & 1u) byte_mask |= 0xFFu << (8 * b);
    }
    int eye = -1;
    uint32_t offset = 0;
    bool mapped = wr && decode(addr, eye, offset);

    bool commit = mapped && is_commit(addr, data, strb);
    step_commit(commit, in);

    uint32_t set = 0;
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      if (in.event[e][EV_LINE_MISSED]) set |= VGM_IRQ_LINE_MISSED_MASK(e);
      if (in.event[e][EV_POSE]) set |= VGM_IRQ_POSE_REJECTED_MASK(e);
      if (in.event[e][EV_FILL]) set |= VGM_IRQ_FILL_ERROR_MASK(e);
      if (in.event[e][EV_MESH]) set |= VGM_IRQ_MESH_ERROR_MASK(e);
    }
    if (last_applied) set |= VGM_IRQ_COMMIT_DONE_MASK;
    if (last_reject) set |= VGM_IRQ_COMMIT_ERROR_MASK;
    uint32_t clear = 0;
    if (mapped && eye == 2 && offset == VGM_IRQ_STATUS) clear = data & byte_mask & VGM_IRQ_ALL_MASK;
    irq_status = (irq_status & ~clear) | set;

    if (mapped && eye == 2 && offset == VGM_IRQ_ENABLE) {
      irq_enable = (irq_enable & ~byte_mask) | (data & byte_mask & VGM_IRQ_ALL_MASK);
    }
    if (mapped && eye == 2 && offset == VGM_W_MIN) w_min = (w_min & ~byte_mask) | (data & byte_mask);
    if (mapped && eye == 2 && offset == VGM_COMMIT_ERRORS) commit_errors = 0;

    for (unsigned e = 0; e < NUM_EYES; ++e) {
      // Counters in address order; POISONED_PIXELS (-1) steps by up to 2160 a cycle
      static const int counter_event[COUNTER_NUM] = {EV_LINE_MISSED, EV_POSE, EV_FILL,         EV_MESH,
                                                     EV_FLIP_REPL,   -1,      EV_FRAME_DROPPED};
      for (unsigned c = 0; c < COUNTER_NUM; ++c) {
        uint32_t step = counter_event[c] < 0 ? in.poisoned[e] : uint32_t(in.event[e][counter_event[c]]);
        if (mapped && eye == int(e) && offset == COUNTER_OFFSET[c]) {
          counter[e][c] = 0;
        } else {
          counter[e][c] = saturate(counter[e][c], step);
        }
      }
      if (in.event[e][EV_FRAME_DONE] && frame_count[e] != VGM_COUNTER_MAX) frame_count[e] += 1;
      if (in.event[e][EV_FRAME_DONE]) frame_crc[e] = in.frame_crc[e];
      for (unsigned i = 0; i < EYE_RW_NUM; ++i) {
        if (mapped && eye == int(e) && offset == EYE_RW_OFFSET[i]) {
          uint32_t mask = byte_mask & EYE_RW_FIELDS[i];
          eye_rw[e][i] = (eye_rw[e][i] & ~mask) | (data & mask);
        }
      }
      // A 40-bit address takes effect whole at the write of its upper word
      if (mapped && eye == int(e) && offset == VGM_BUF_BASE_HI) {
        buf_base[e] = (uint64_t(rw(e, VGM_BUF_BASE_HI) & VGM_BUF_BASE_HI_ADDR_MASK) << 26) |
                      ((rw(e, VGM_BUF_BASE_LO) & VGM_BUF_BASE_LO_ADDR_MASK) >> VGM_BUF_BASE_LO_ADDR_SHIFT);
      }
      if (mapped && eye == int(e) && offset == VGM_MESH_BASE_HI) {
        mesh_base[e] = (uint64_t(rw(e, VGM_MESH_BASE_HI) & VGM_MESH_BASE_HI_ADDR_MASK) << 27) |
                       ((rw(e, VGM_MESH_BASE_LO) & VGM_MESH_BASE_LO_ADDR_MASK) >> VGM_MESH_BASE_LO_ADDR_SHIFT);
      }
    }
  }

  uint32_t rw(unsigned e, uint32_t offset) const {
    for (unsigned i = 0; i < EYE_RW_NUM; ++i) {
      if (EYE_RW_OFFSET[i] == offset) return eye_rw[e][i];
    }
    return 0;
  }

  bool flip_write(uint32_t addr, unsigned e) const {
    int eye;
    uint32_t offset;
    return decode(addr, eye, offset) && eye == int(e) && offset == VGM_BUF_BASE_HI;
  }
};

// -----------------------------------------------------------------------------
// Expected eye configuration, fields of eye_cfg_t
// -----------------------------------------------------------------------------
static uint32_t bank_word(const Bank &bank, uint32_t offset) {
  for (unsigned i = 0; i < EYE_RW_NUM; ++i) {
    if (EYE_RW_OFFSET[i] == offset) return bank.rw[i];
  }
  return 0;
}

// Shadowed fields come from the bank of the eye's next frame, the live ones
// from the registers and the held addresses.
static std::vector<std::pair<std::string, uint64_t>> expected_cfg(const Model &m, unsigned e) {
  const Bank &bank = m.next(e);
  auto field = [&](uint32_t offset, uint32_t mask, uint32_t shift) -> uint64_t {
    uint32_t word = is_shadowed(offset) ? bank_word(bank, offset) : m.rw(e, offset);
    return (word & mask) >> shift;
  };
  return {
      {"enable", field(VGM_EYE_CTRL, VGM_EYE_CTRL_ENABLE_MASK, VGM_EYE_CTRL_ENABLE_SHIFT)},
      {"border_mode", field(VGM_EYE_CTRL, VGM_EYE_CTRL_BORDER_MODE_MASK, VGM_EYE_CTRL_BORDER_MODE_SHIFT)},
      {"bpp10", field(VGM_LIVE_CTRL, VGM_LIVE_CTRL_BPP10_MASK, VGM_LIVE_CTRL_BPP10_SHIFT)},
      {"refresh72", field(VGM_LIVE_CTRL, VGM_LIVE_CTRL_REFRESH72_MASK, VGM_LIVE_CTRL_REFRESH72_SHIFT)},
      {"h_total", field(VGM_H_TOTAL, VGM_H_TOTAL_MASK, VGM_H_TOTAL_SHIFT)},
      {"v_total_90", field(VGM_V_TOTAL_90, VGM_V_TOTAL_90_MASK, VGM_V_TOTAL_90_SHIFT)},
      {"v_total_72", field(VGM_V_TOTAL_72, VGM_V_TOTAL_72_MASK, VGM_V_TOTAL_72_SHIFT)},
      {"h_active", field(VGM_ACTIVE, VGM_ACTIVE_H_ACTIVE_MASK, VGM_ACTIVE_H_ACTIVE_SHIFT)},
      {"v_active", field(VGM_ACTIVE, VGM_ACTIVE_V_ACTIVE_MASK, VGM_ACTIVE_V_ACTIVE_SHIFT)},
      {"job_lead", field(VGM_JOB_LEAD, VGM_JOB_LEAD_MASK, VGM_JOB_LEAD_SHIFT)},
      {"flip_lead", field(VGM_FLIP_LEAD, VGM_FLIP_LEAD_MASK, VGM_FLIP_LEAD_SHIFT)},
      {"lookahead_lines", field(VGM_LOOKAHEAD, VGM_LOOKAHEAD_MASK, VGM_LOOKAHEAD_SHIFT)},
      {"src_width", field(VGM_SRC_SIZE, VGM_SRC_SIZE_WIDTH_MASK, VGM_SRC_SIZE_WIDTH_SHIFT)},
      {"src_height", field(VGM_SRC_SIZE, VGM_SRC_SIZE_HEIGHT_MASK, VGM_SRC_SIZE_HEIGHT_SHIFT)},
      {"src_pitch", field(VGM_SRC_PITCH, VGM_SRC_PITCH_MASK, VGM_SRC_PITCH_SHIFT)},
      {"buf_base", m.buf_base[e]},
      {"mesh_base", m.mesh_base[e]},
      {"mesh_pitch", field(VGM_MESH_PITCH, VGM_MESH_PITCH_MASK, 0)},
      {"border_color", field(VGM_BORDER_COLOR, VGM_BORDER_COLOR_MASK, 0)},
      {"w_min", bank.w_min},
      {"epoch", m.next_epoch()},
  };
}

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
struct WriteReq {
  uint32_t addr, data;
  uint8_t strb;
  int aw_delay, w_delay;
};

struct ReadReq {
  uint32_t addr;
  int delay;
};

// An accepted read and the value and response of its address in the cycle it
// was accepted
struct ReadOpen {
  uint32_t addr, expect;
  bool slverr;
};

class RegsBench {
 public:
  RegsBench(VerilatedContext *context) : dut(new Vvgm_regs(context)) {}

  std::unique_ptr<Vvgm_regs> dut;
  const FieldMap &layout = eye_cfg_map();
  TbErrors errors;
  Model model;
  std::mt19937_64 rng;
  Inputs in;
  long cycle = 0;

  // Master state
  std::deque<WriteReq> aw_queue, w_queue;
  std::deque<ReadReq> ar_queue;
  std::deque<WriteReq> writes_open;
  std::deque<ReadOpen> reads_open;
  int aw_wait = -1, w_wait = -1, ar_wait = -1;
  int bready_percent = 100, rready_percent = 100;
  int event_permille = 0;
  int rollover_permille = 0;
  bool force_rollover[NUM_EYES] = {false, false};
  // The next cycle is the first after a reset release
  bool first_after_reset = false;
  // Response of the last completed write, for directed checks
  int last_bresp = -1;
  long last_write_cycle = -1;
  long last_rollover_cycle[NUM_EYES] = {-1, -1};

  uint64_t cfg_field(unsigned e, const char *name) {
    return layout.get(dut->regs_eye_cfg, int(e), name);
  }

  // Read one register to completion and return its value
  uint32_t read_now(uint32_t addr) {
    read(addr);
    size_t mark = read_log.size();
    drain();
    return read_log.size() > mark ? read_log[mark] : 0xBADBADBAu;
  }

  // Write one register to completion and return its response
  int write_now(uint32_t addr, uint32_t data) {
    write(addr, data);
    drain();
    return last_bresp;
  }
  long last_progress = 0;
  long writes_done = 0, reads_done = 0;
  std::vector<uint32_t> read_log;

  uint32_t rand32() { return uint32_t(rng()); }
  int chance(int percent) { return int(rng() % 100) < percent; }

  void drive_idle() {
    dut->s_axil_awvalid = 0;
    dut->s_axil_wvalid = 0;
    dut->s_axil_arvalid = 0;
    dut->s_axil_bready = 0;
    dut->s_axil_rready = 0;
    dut->s_axil_awaddr = rand32() & 0xFFF;
    dut->s_axil_wdata = rand32();
    dut->s_axil_wstrb = rand32() & 0xF;
    dut->s_axil_araddr = rand32() & 0xFFF;
    dut->s_axil_awprot = rand32() & 7;
    dut->s_axil_arprot = rand32() & 7;
    dut->eye_regs_flip_band = 0;
    dut->eye_regs_flip_pending = 0;
    dut->eye_regs_event = 0;
    dut->eye_regs_rollover = 0;
    dut->eye_regs_frame_crc = 0;
  }

  void start(uint64_t seed) {
    rng.seed(seed);
    // Raise and drop reset so the asynchronous reset sees an edge
    dut->clk = 0;
    dut->rst_n = 1;
    drive_idle();
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    for (int i = 0; i < 4; ++i) tick_reset();
    dut->rst_n = 1;
    model.reset();
    clear_master();
    first_after_reset = true;
  }

  void clear_master() {
    aw_queue.clear();
    w_queue.clear();
    ar_queue.clear();
    writes_open.clear();
    reads_open.clear();
    aw_wait = w_wait = ar_wait = -1;
  }

  void check_quiet(const char *where) {
    if (dut->s_axil_awready || dut->s_axil_wready || dut->s_axil_bvalid || dut->s_axil_arready ||
        dut->s_axil_rvalid || dut->irq || dut->regs_eye_flip_arm) {
      errors.fail("cycle %ld: handshake or irq output high %s", cycle, where);
    }
  }

  void tick_reset() {
    drive_idle();
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    ++cycle;
    check_quiet("in reset");
  }

  // Reset in the middle of traffic: asserted between edges, held a few cycles
  void reset_now(int cycles) {
    dut->rst_n = 0;
    dut->eval();
    check_quiet("right after reset assertion");
    for (int i = 0; i < cycles; ++i) tick_reset();
    dut->rst_n = 1;
    model.reset();
    clear_master();
    first_after_reset = true;
  }

  void random_inputs() {
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      in.flip_band[e] = rand32() & 0xFF;
      in.flip_pending[e] = rand32() & 1;
      in.frame_crc[e] = rand32();
      for (unsigned k = 0; k < EVENT_NUM; ++k) in.event[e][k] = int(rng() % 1000) < event_permille;
      in.poisoned[e] = int(rng() % 1000) < event_permille ? 1 + uint32_t(rng() % 2160) : 0;
      in.rollover[e] = force_rollover[e] || int(rng() % 1000) < rollover_permille;
      force_rollover[e] = false;
    }
  }

  // eye_event_t per eye, most significant first: frame_dropped, line_missed,
  // pose_rejected, fill_error, poisoned_pixels[11:0], mesh_error, flip_replaced,
  // frame_done
  void apply_inputs() {
    uint32_t band = 0, pending = 0, rollover = 0;
    uint64_t events = 0;
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      band |= in.flip_band[e] << (8 * e);
      pending |= uint32_t(in.flip_pending[e]) << e;
      rollover |= uint32_t(in.rollover[e]) << e;
      uint64_t ev = (uint64_t(in.event[e][EV_FRAME_DROPPED]) << 18) | (uint64_t(in.event[e][EV_LINE_MISSED]) << 17) |
                    (uint64_t(in.event[e][EV_POSE]) << 16) | (uint64_t(in.event[e][EV_FILL]) << 15) |
                    (uint64_t(in.poisoned[e]) << 3) | (uint64_t(in.event[e][EV_MESH]) << 2) |
                    (uint64_t(in.event[e][EV_FLIP_REPL]) << 1) | uint64_t(in.event[e][EV_FRAME_DONE]);
      events |= ev << (19 * e);
    }
    dut->eye_regs_flip_band = band;
    dut->eye_regs_flip_pending = pending;
    dut->eye_regs_event = events;
    dut->eye_regs_rollover = rollover;
    dut->eye_regs_frame_crc = (uint64_t(in.frame_crc[1]) << 32) | in.frame_crc[0];
  }

  // Present the heads of the request queues once their delays have run out
  void drive_master() {
    if (!aw_queue.empty()) {
      if (aw_wait < 0) aw_wait = aw_queue.front().aw_delay;
      if (aw_wait == 0) {
        dut->s_axil_awvalid = 1;
        dut->s_axil_awaddr = aw_queue.front().addr;
      } else {
        dut->s_axil_awvalid = 0;
        dut->s_axil_awaddr = rand32() & 0xFFF;
      }
    } else {
      dut->s_axil_awvalid = 0;
    }
    if (!w_queue.empty()) {
      if (w_wait < 0) w_wait = w_queue.front().w_delay;
      if (w_wait == 0) {
        dut->s_axil_wvalid = 1;
        dut->s_axil_wdata = w_queue.front().data;
        dut->s_axil_wstrb = w_queue.front().strb;
      } else {
        dut->s_axil_wvalid = 0;
        dut->s_axil_wdata = rand32();
      }
    } else {
      dut->s_axil_wvalid = 0;
    }
    if (!ar_queue.empty()) {
      if (ar_wait < 0) ar_wait = ar_queue.front().delay;
      if (ar_wait == 0) {
        dut->s_axil_arvalid = 1;
        dut->s_axil_araddr = ar_queue.front().addr;
      } else {
        dut->s_axil_arvalid = 0;
        dut->s_axil_araddr = rand32() & 0xFFF;
      }
    } else {
      dut->s_axil_arvalid = 0;
    }
    dut->s_axil_bready = chance(bready_percent);
    dut->s_axil_rready = chance(rready_percent);
  }

  void check_outputs(const Model &before, const WriteReq *write) {
    // Configuration and flip arm
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      for (auto &f : expected_cfg(model, e)) {
        uint64_t got = layout.get(dut->regs_eye_cfg, int(e), f.first);
        if (got != f.second) {
          errors.fail("cycle %ld: eye %u cfg.%s = 0x%llx, expected 0x%llx", cycle, e, f.first.c_str(),
                      (unsigned long long)got, (unsigned long long)f.second);
        }
      }
      bool arm = write && model.flip_write(write->addr, e);
      if (bool((dut->regs_eye_flip_arm >> e) & 1u) != arm) {
        errors.fail("cycle %ld: eye %u flip_arm = %d, expected %d", cycle, e, !arm, arm);
      }
    }
    bool irq = (before.irq_status & before.irq_enable) != 0;
    if (bool(dut->irq) != irq) errors.fail("cycle %ld: irq = %d, expected %d", cycle, !irq, irq);
  }

  // One clock cycle with traffic and the model stepped alongside
  void step() {
    random_inputs();
    apply_inputs();
    drive_master();
    dut->eval();

    // No handshake in the first cycle after a reset release
    if (first_after_reset && (dut->s_axil_awready || dut->s_axil_wready || dut->s_axil_arready)) {
      errors.fail("cycle %ld: ready high in the first cycle after the reset release", cycle);
    }
    first_after_reset = false;

    bool aw_fire = dut->s_axil_awvalid && dut->s_axil_awready;
    bool w_fire = dut->s_axil_wvalid && dut->s_axil_wready;
    bool ar_fire = dut->s_axil_arvalid && dut->s_axil_arready;
    bool b_was = dut->s_axil_bvalid, b_ready = dut->s_axil_bready;
    bool r_was = dut->s_axil_rvalid, r_ready = dut->s_axil_rready;
    if (b_was && b_ready) ++writes_done;
    if (r_was && r_ready) ++reads_done;
    Model before = model;
    Inputs in_now = in;

    dut->clk = 1;
    dut->eval();
    ++cycle;

    if (aw_fire) {
      writes_open.push_back(aw_queue.front());
      aw_queue.pop_front();
      aw_wait = -1;
      last_progress = cycle;
    } else if (aw_wait > 0) {
      --aw_wait;
    }
    if (w_fire) {
      w_queue.pop_front();
      w_wait = -1;
      last_progress = cycle;
    } else if (w_wait > 0) {
      --w_wait;
    }
    if (ar_fire) {
      ReadOpen open{ar_queue.front().addr, 0, false};
      open.expect = before.read(open.addr, in_now, open.slverr);
      reads_open.push_back(open);
      ar_queue.pop_front();
      ar_wait = -1;
      last_progress = cycle;
    } else if (ar_wait > 0) {
      --ar_wait;
    }

    // A new response means the access took effect in the cycle before
    bool new_b = dut->s_axil_bvalid && (!b_was || b_ready);
    bool new_r = dut->s_axil_rvalid && (!r_was || r_ready);
    WriteReq write{};
    if (new_b) last_write_cycle = cycle - 1;
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      if (in_now.rollover[e]) last_rollover_cycle[e] = cycle - 1;
    }
    if (new_b) {
      if (writes_open.empty()) {
        errors.fail("cycle %ld: write response without a request", cycle);
      } else {
        write = writes_open.front();
        writes_open.pop_front();
        bool slverr = before.write_slverr(write.addr, write.data, write.strb);
        last_bresp = dut->s_axil_bresp;
        if (dut->s_axil_bresp != (slverr ? 2 : 0)) {
          errors.fail("cycle %ld: write 0x%03x bresp %d, expected %d", cycle, write.addr, dut->s_axil_bresp,
                      slverr ? 2 : 0);
        }
      }
      last_progress = cycle;
    }
    if (new_r) {
      if (reads_open.empty()) {
        errors.fail("cycle %ld: read response without a request", cycle);
      } else {
        uint32_t addr = reads_open.front().addr;
        uint32_t expect = reads_open.front().expect;
        bool slverr = reads_open.front().slverr;
        reads_open.pop_front();
        read_log.push_back(dut->s_axil_rdata);
        if (dut->s_axil_rdata != expect || dut->s_axil_rresp != (slverr ? 2 : 0)) {
          errors.fail("cycle %ld: read 0x%03x = 0x%08x resp %d, expected 0x%08x resp %d", cycle, addr,
                      dut->s_axil_rdata, dut->s_axil_rresp, expect, slverr ? 2 : 0);
        }
      }
      last_progress = cycle;
    }
    model.step(new_b, write.addr, write.data, write.strb, in_now);
    check_outputs(before, new_b ? &write : nullptr);
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      bool enable = (dut->regs_pose_enable >> e) & 1u;
      if (enable != model.active[e].enable()) {
        errors.fail("cycle %ld: eye %u pose enable = %d, active bank ENABLE %d", cycle, e, enable,
                    model.active[e].enable());
      }
    }

    dut->clk = 0;
    dut->eval();
  }

  bool idle() const {
    return aw_queue.empty() && w_queue.empty() && ar_queue.empty() && writes_open.empty() && reads_open.empty();
  }

  // Run until every queued access has completed, with a watchdog
  void drain(long limit = 2000) {
    long start = cycle;
    last_progress = cycle;
    while (!idle() || dut->s_axil_bvalid || dut->s_axil_rvalid) {
      step();
      if (cycle - last_progress > 200 || cycle - start > limit) {
        errors.fail("cycle %ld: watchdog, accesses stuck (aw %zu w %zu ar %zu open w %zu r %zu)", cycle,
                    aw_queue.size(), w_queue.size(), ar_queue.size(), writes_open.size(), reads_open.size());
        return;
      }
    }
  }

  void write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, int aw_delay = 0, int w_delay = 0) {
    WriteReq req{addr, data, strb, aw_delay, w_delay};
    aw_queue.push_back(req);
    w_queue.push_back(req);
  }

  void read(uint32_t addr, int delay = 0) { ar_queue.push_back({addr, delay}); }

  // Address mix: mostly mapped registers, some unmapped, random low bits
  uint32_t random_addr(int unmapped_percent) {
    static const std::vector<ResetEntry> table = reset_table();
    if (chance(unmapped_percent)) {
      for (;;) {
        uint32_t addr = rand32() & 0xFFF;
        int eye;
        uint32_t offset;
        if (!Model::decode(addr, eye, offset)) return addr;
      }
    }
    return table[rng() % table.size()].addr | (rand32() & 3);
  }
};

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------

// Reset values of every register against the header
static void case_reset_values(RegsBench &tb) {
  tb.event_permille = 0;
  auto table = reset_table();
  for (auto &entry : table) tb.read(entry.addr);
  tb.drain();
  if (tb.read_log.size() != table.size()) {
    tb.errors.fail("reset values: %zu reads completed of %zu", tb.read_log.size(), table.size());
    return;
  }
  for (size_t i = 0; i < table.size(); ++i) {
    if (table[i].addr % 0x100 == VGM_FLIP_STATUS && table[i].addr >= 0x100) continue;
    if (tb.read_log[i] != table[i].value) {
      tb.errors.fail("reset value of 0x%03x = 0x%08x, header 0x%08x", table[i].addr, tb.read_log[i], table[i].value);
    }
  }
}

// Every RW field written with random data and read back
static void case_rw_sweep(RegsBench &tb, int rounds) {
  tb.event_permille = 0;
  for (int r = 0; r < rounds; ++r) {
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      for (unsigned i = 0; i < EYE_RW_NUM; ++i) {
        uint32_t addr = VGM_EYE_BASE(e) + EYE_RW_OFFSET[i];
        tb.write(addr, tb.rand32());
        tb.read(addr, 3);
      }
    }
    tb.write(VGM_W_MIN, tb.rand32());
    tb.read(VGM_W_MIN, 3);
    tb.write(VGM_IRQ_ENABLE, tb.rand32());
    tb.read(VGM_IRQ_ENABLE, 3);
    tb.drain(20000);
  }
}

// Random traffic: order mode 0 random, 1 AW first, 2 W first, 3 together
static void case_traffic(RegsBench &tb, long count, int order, int event_permille, int ready_percent,
                         int unmapped_percent, int strobe_percent, int reset_percent) {
  tb.event_permille = event_permille;
  tb.bready_percent = ready_percent;
  tb.rready_percent = ready_percent;
  for (long n = 0; n < count; ++n) {
    if (tb.chance(reset_percent)) {
      // Leave some accesses mid-flight, reset, then access in the first cycle
      for (int i = int(tb.rng() % 4); i > 0; --i) tb.step();
      tb.reset_now(1 + int(tb.rng() % 3));
    }
    if (tb.chance(50)) {
      int aw_delay = 0, w_delay = 0;
      int spread = int(tb.rng() % 4);
      switch (order == 0 ? int(tb.rng() % 3) + 1 : order) {
        case 1: w_delay = spread; break;
        case 2: aw_delay = spread; break;
        default: break;
      }
      uint8_t strb = tb.chance(strobe_percent) ? uint8_t(tb.rng() & 0xF) : 0xF;
      tb.write(tb.random_addr(unmapped_percent), tb.rand32(), strb, aw_delay, w_delay);
    } else {
      tb.read(tb.random_addr(unmapped_percent), int(tb.rng() % 3));
    }
    while (tb.aw_queue.size() + tb.ar_queue.size() > 2) {
      tb.step();
      if (tb.cycle - tb.last_progress > 200) {
        tb.errors.fail("cycle %ld: watchdog in traffic", tb.cycle);
        return;
      }
    }
  }
  tb.drain(100000);
}

// Back-to-back accesses with every ready high: one write and one read per cycle
static void case_back_to_back(RegsBench &tb, long count) {
  tb.event_permille = 0;
  tb.bready_percent = 100;
  tb.rready_percent = 100;
  for (long n = 0; n < count; ++n) {
    uint32_t addr = VGM_EYE_BASE(n % 2) + EYE_RW_OFFSET[tb.rng() % EYE_RW_NUM];
    tb.write(addr, tb.rand32());
    tb.read(VGM_EYE_BASE(1 - n % 2) + EYE_RW_OFFSET[tb.rng() % EYE_RW_NUM]);
  }
  long start = tb.cycle;
  long writes = tb.writes_done, reads = tb.reads_done;
  tb.drain(count * 4 + 100);
  long cycles = tb.cycle - start;
  if (cycles > count + 8) {
    tb.errors.fail("back to back: %ld writes and reads took %ld cycles", count, cycles);
  }
  if (tb.writes_done - writes != count || tb.reads_done - reads != count) {
    tb.errors.fail("back to back: %ld writes and %ld reads completed of %ld", tb.writes_done - writes,
                   tb.reads_done - reads, count);
  }
}

// Write and read of one register in the same cycle return the old value
static void case_same_cycle(RegsBench &tb, long count) {
  tb.event_permille = 0;
  tb.bready_percent = 100;
  tb.rready_percent = 100;
  for (long n = 0; n < count; ++n) {
    uint32_t addr = VGM_EYE_BASE(n % 2) + EYE_RW_OFFSET[tb.rng() % EYE_RW_NUM];
    Model before = tb.model;
    Inputs none;
    bool slverr;
    uint32_t old_value = before.read(addr, none, slverr);
    tb.write(addr, tb.rand32());
    tb.read(addr);
    size_t mark = tb.read_log.size();
    tb.drain();
    if (tb.read_log.size() != mark + 1 || tb.read_log[mark] != old_value) {
      tb.errors.fail("same cycle: read of 0x%03x did not return the old value 0x%08x", addr, old_value);
    }
  }
}

// Counter clear and W1C against events in the same cycle
static void case_clear_race(RegsBench &tb, long count) {
  tb.bready_percent = 100;
  tb.rready_percent = 100;
  tb.write(VGM_IRQ_ENABLE, VGM_IRQ_ALL_MASK);
  tb.drain();
  for (long n = 0; n < count; ++n) {
    tb.event_permille = 300;
    for (int i = 0; i < 20; ++i) tb.step();
    // Events forced in the cycle of the write, which fires at once when idle
    unsigned e = n % 2;
    uint32_t target = (n / 2) % 2 ? VGM_IRQ_STATUS : VGM_EYE_BASE(e) + COUNTER_OFFSET[tb.rng() % COUNTER_NUM];
    tb.event_permille = 1000;
    tb.write(target, 0xFFFFFFFFu);
    tb.step();
    tb.event_permille = 0;
    tb.drain();
    tb.read(target);
    tb.drain();
  }
}

// Saturation: the counters are preloaded near all ones through the simulator,
// because events alone would take 2^32 cycles to get there.
static void case_saturate(RegsBench &tb, long rounds) {
  tb.bready_percent = 100;
  tb.rready_percent = 100;
  for (long n = 0; n < rounds; ++n) {
    tb.event_permille = 0;
    tb.drain();
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      for (unsigned c = 0; c < COUNTER_NUM; ++c) {
        uint32_t start = VGM_COUNTER_MAX - uint32_t(tb.rng() % 4);
        tb.dut->rootp->vgm_regs__DOT__eye_count_q[e * COUNTER_NUM + c] = start;
        tb.model.counter[e][c] = start;
      }
      uint32_t frames = VGM_COUNTER_MAX - uint32_t(tb.rng() % 4);
      uint64_t both = tb.dut->rootp->vgm_regs__DOT__frame_count_q;
      both = (both & ~(0xFFFFFFFFull << (32 * e))) | (uint64_t(frames) << (32 * e));
      tb.dut->rootp->vgm_regs__DOT__frame_count_q = both;
      tb.model.frame_count[e] = frames;
    }
    tb.event_permille = 500;
    for (int i = 0; i < 60; ++i) tb.step();
    tb.event_permille = 0;
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      for (unsigned c = 0; c < COUNTER_NUM; ++c) tb.read(VGM_EYE_BASE(e) + COUNTER_OFFSET[c]);
      tb.read(VGM_EYE_BASE(e) + VGM_FRAME_COUNT);
    }
    size_t mark = tb.read_log.size();
    tb.drain();
    for (size_t i = mark; i < tb.read_log.size(); ++i) {
      if (tb.read_log[i] != VGM_COUNTER_MAX) tb.errors.fail("counter read 0x%08x after saturation", tb.read_log[i]);
    }
    // Clearing from saturation
    tb.write(VGM_EYE_BASE(n % 2) + COUNTER_OFFSET[n % COUNTER_NUM], 0);
    tb.drain();
  }
}

// Directed commit sequence with expected values from the register map rules
static void expect_value(RegsBench &tb, const char *what, uint64_t got, uint64_t want) {
  if (got != want) {
    tb.errors.fail("commit: %s = 0x%llx, expected 0x%llx", what, (unsigned long long)got, (unsigned long long)want);
  }
}

static void case_commit(RegsBench &tb, long rounds) {
  tb.event_permille = 0;
  tb.rollover_permille = 0;
  tb.bready_percent = 100;
  tb.rready_percent = 100;
  const uint32_t status_pending = VGM_STATUS_COMMIT_PENDING_MASK;
  const uint32_t status_done = VGM_STATUS_COMMIT_DONE_MASK;
  for (long n = 0; n < rounds; ++n) {
    uint32_t epoch = tb.read_now(VGM_EPOCH);

    // Disable both eyes; eye 0, enabled from the round before, takes that
    // commit at its rollover
    uint32_t h0 = 0x100 + uint32_t(tb.rng() % 0x800), h1 = 0x100 + uint32_t(tb.rng() % 0x800);
    tb.write_now(VGM_EYE_BASE(0) + VGM_EYE_CTRL, 0);
    tb.write_now(VGM_EYE_BASE(1) + VGM_EYE_CTRL, 0);
    tb.write_now(VGM_CTRL, VGM_CTRL_COMMIT_MASK);
    expect_value(tb, "STATUS after disabling", tb.read_now(VGM_STATUS), n == 0 ? status_done : status_pending);
    tb.force_rollover[0] = true;
    tb.step();
    tb.drain();
    expect_value(tb, "EPOCH after disabling", tb.read_now(VGM_EPOCH), epoch + 1);
    epoch += 1;

    // Both eyes disabled: each takes the bank at once
    tb.write_now(VGM_EYE_BASE(0) + VGM_H_TOTAL, h0);
    tb.write_now(VGM_EYE_BASE(1) + VGM_H_TOTAL, h1);
    expect_value(tb, "bresp of a commit with both eyes disabled", tb.write_now(VGM_CTRL, VGM_CTRL_COMMIT_MASK), 0);
    expect_value(tb, "STATUS after a commit to disabled eyes", tb.read_now(VGM_STATUS), status_done);
    expect_value(tb, "EPOCH after a commit to disabled eyes", tb.read_now(VGM_EPOCH), epoch + 1);
    expect_value(tb, "eye 0 h_total taken at once", tb.cfg_field(0, "h_total"), h0);
    expect_value(tb, "eye 1 h_total taken at once", tb.cfg_field(1, "h_total"), h1);
    epoch += 1;

    // Enable eye 0; it is still disabled at the commit and takes it at once
    tb.write_now(VGM_EYE_BASE(0) + VGM_EYE_CTRL, VGM_EYE_CTRL_ENABLE_MASK);
    tb.write_now(VGM_CTRL, VGM_CTRL_COMMIT_MASK);
    epoch += 1;
    expect_value(tb, "EPOCH after enabling eye 0", tb.read_now(VGM_EPOCH), epoch);
    expect_value(tb, "eye 0 enable", tb.cfg_field(0, "enable"), 1);

    // An enabled eye waits for its rollover and shows the pending bank
    uint32_t h0_next = 0x100 + uint32_t(tb.rng() % 0x800);
    tb.write_now(VGM_EYE_BASE(0) + VGM_H_TOTAL, h0_next);
    tb.write_now(VGM_CTRL, VGM_CTRL_COMMIT_MASK);
    for (int i = 0; i < int(tb.rng() % 20); ++i) tb.step();
    expect_value(tb, "STATUS while eye 0 waits", tb.read_now(VGM_STATUS), status_pending);
    expect_value(tb, "EPOCH while eye 0 waits", tb.read_now(VGM_EPOCH), epoch);
    expect_value(tb, "eye 0 next-frame h_total while pending", tb.cfg_field(0, "h_total"), h0_next);
    expect_value(tb, "eye 0 epoch tag while pending", tb.cfg_field(0, "epoch"), (epoch + 1) & 15);

    // COMMIT while pending: SLVERR, counted, nothing changes
    uint32_t errors = tb.read_now(VGM_COMMIT_ERRORS);
    tb.write_now(VGM_EYE_BASE(0) + VGM_H_TOTAL, 0x7FF);
    expect_value(tb, "bresp of a commit while pending", tb.write_now(VGM_CTRL, VGM_CTRL_COMMIT_MASK), 2);
    expect_value(tb, "COMMIT_ERRORS after a refused commit", tb.read_now(VGM_COMMIT_ERRORS), errors + 1);
    expect_value(tb, "commit error interrupt bit", tb.read_now(VGM_IRQ_STATUS) & VGM_IRQ_COMMIT_ERROR_MASK,
                 VGM_IRQ_COMMIT_ERROR_MASK);
    expect_value(tb, "STATUS after a refused commit", tb.read_now(VGM_STATUS), status_pending);
    expect_value(tb, "eye 0 pending h_total after a refused commit", tb.cfg_field(0, "h_total"), h0_next);
    tb.write_now(VGM_IRQ_STATUS, VGM_IRQ_ALL_MASK);

    // The rollover applies it
    tb.force_rollover[0] = true;
    tb.step();
    tb.drain();
    epoch += 1;
    expect_value(tb, "EPOCH after the rollover", tb.read_now(VGM_EPOCH), epoch);
    expect_value(tb, "STATUS after the rollover", tb.read_now(VGM_STATUS), status_done);
    expect_value(tb, "commit done interrupt bit", tb.read_now(VGM_IRQ_STATUS) & VGM_IRQ_COMMIT_DONE_MASK,
                 VGM_IRQ_COMMIT_DONE_MASK);

    // COMMIT in the cycle of a rollover is taken at the next rollover
    uint32_t h0_late = 0x100 + uint32_t(tb.rng() % 0x800);
    tb.write_now(VGM_EYE_BASE(0) + VGM_H_TOTAL, h0_late);
    tb.force_rollover[0] = true;
    tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK);
    tb.drain();
    expect_value(tb, "commit and rollover in one cycle", tb.last_write_cycle, tb.last_rollover_cycle[0]);
    expect_value(tb, "STATUS after a commit in the rollover cycle", tb.read_now(VGM_STATUS), status_pending);
    expect_value(tb, "EPOCH after a commit in the rollover cycle", tb.read_now(VGM_EPOCH), epoch);
    tb.force_rollover[0] = true;
    tb.step();
    tb.drain();
    epoch += 1;
    expect_value(tb, "EPOCH at the following rollover", tb.read_now(VGM_EPOCH), epoch);
    expect_value(tb, "eye 0 h_total at the following rollover", tb.cfg_field(0, "h_total"), h0_late);

    // COMMIT_ERRORS saturates and clears
    tb.dut->rootp->vgm_regs__DOT__commit_errors_q = VGM_COUNTER_MAX - 1;
    tb.model.commit_errors = VGM_COUNTER_MAX - 1;
    tb.write_now(VGM_CTRL, VGM_CTRL_COMMIT_MASK);
    for (int i = 0; i < 3; ++i) tb.write_now(VGM_CTRL, VGM_CTRL_COMMIT_MASK);
    expect_value(tb, "COMMIT_ERRORS saturated", tb.read_now(VGM_COMMIT_ERRORS), VGM_COUNTER_MAX);
    tb.write_now(VGM_COMMIT_ERRORS, 0x12345678u);
    expect_value(tb, "COMMIT_ERRORS cleared", tb.read_now(VGM_COMMIT_ERRORS), 0);
    tb.force_rollover[0] = true;
    tb.step();
    tb.drain();
    epoch += 1;

    // A rollover between the two words of a 40-bit address sees the old one
    for (unsigned e = 0; e < NUM_EYES; ++e) {
      uint64_t mesh_old = tb.cfg_field(e, "mesh_base"), buf_old = tb.cfg_field(e, "buf_base");
      uint32_t mesh_lo = tb.rand32() & VGM_MESH_BASE_LO_ADDR_MASK, mesh_hi = tb.rand32() & 0xFF;
      uint32_t buf_lo = tb.rand32() & VGM_BUF_BASE_LO_ADDR_MASK, buf_hi = tb.rand32() & 0xFF;
      tb.write_now(VGM_EYE_BASE(e) + VGM_MESH_BASE_LO, mesh_lo);
      tb.write_now(VGM_EYE_BASE(e) + VGM_BUF_BASE_LO, buf_lo);
      tb.force_rollover[e] = true;
      tb.step();
      expect_value(tb, "mesh base between its two words", tb.cfg_field(e, "mesh_base"), mesh_old);
      expect_value(tb, "buffer base between its two words", tb.cfg_field(e, "buf_base"), buf_old);
      tb.write_now(VGM_EYE_BASE(e) + VGM_MESH_BASE_HI, mesh_hi);
      tb.write_now(VGM_EYE_BASE(e) + VGM_BUF_BASE_HI, buf_hi);
      expect_value(tb, "mesh base after its upper word", tb.cfg_field(e, "mesh_base"),
                   (uint64_t(mesh_hi) << 27) | (mesh_lo >> 5));
      expect_value(tb, "buffer base after its upper word", tb.cfg_field(e, "buf_base"),
                   (uint64_t(buf_hi) << 26) | (buf_lo >> 6));
    }
    expect_value(tb, "EPOCH at the end of the round", tb.read_now(VGM_EPOCH), epoch);
  }
}

// Random traffic weighted to CTRL, enables and rollovers
static void case_commit_traffic(RegsBench &tb, long count, int rollover_permille, int reset_percent) {
  tb.event_permille = 20;
  tb.rollover_permille = rollover_permille;
  tb.bready_percent = 80;
  tb.rready_percent = 80;
  static const uint32_t targets[] = {VGM_CTRL, VGM_CTRL, VGM_STATUS, VGM_EPOCH, VGM_COMMIT_ERRORS, VGM_W_MIN};
  for (long n = 0; n < count; ++n) {
    if (tb.chance(reset_percent)) {
      for (int i = int(tb.rng() % 4); i > 0; --i) tb.step();
      tb.reset_now(1 + int(tb.rng() % 3));
    }
    int pick = int(tb.rng() % 10);
    uint32_t addr;
    uint32_t data = tb.rand32();
    if (pick < 4) {
      addr = targets[tb.rng() % (sizeof(targets) / sizeof(targets[0]))];
    } else if (pick < 6) {
      addr = VGM_EYE_BASE(tb.rng() % 2) + VGM_EYE_CTRL;
    } else {
      addr = tb.random_addr(2);
    }
    if (tb.chance(60)) {
      tb.write(addr, data, 0xF, int(tb.rng() % 3), int(tb.rng() % 3));
    } else {
      tb.read(addr, int(tb.rng() % 3));
    }
    while (tb.aw_queue.size() + tb.ar_queue.size() > 2) {
      tb.step();
      if (tb.cycle - tb.last_progress > 200) {
        tb.errors.fail("cycle %ld: watchdog in commit traffic", tb.cycle);
        return;
      }
    }
  }
  tb.drain(100000);
}

// Reset in the middle of accesses, then an access in the first cycle after it
static void case_reset_first(RegsBench &tb, long rounds) {
  tb.event_permille = 20;
  tb.bready_percent = 70;
  tb.rready_percent = 70;
  for (long n = 0; n < rounds; ++n) {
    for (int i = 0; i < 3; ++i) {
      tb.write(tb.random_addr(5), tb.rand32(), 0xF, int(tb.rng() % 3), int(tb.rng() % 3));
      tb.read(tb.random_addr(5), int(tb.rng() % 3));
    }
    for (int i = int(tb.rng() % 6); i > 0; --i) tb.step();
    tb.reset_now(1 + int(tb.rng() % 3));
    uint32_t addr = VGM_EYE_BASE(n % 2) + EYE_RW_OFFSET[tb.rng() % EYE_RW_NUM];
    if (n % 3 == 0) {
      tb.read(addr);
    } else {
      tb.write(addr, tb.rand32(), 0xF, 0, int(n % 2));
      tb.read(addr, 2);
    }
    tb.drain();
  }
}

// A read accepted behind a waiting R beat, in the cycle of a write to its
// register, returns the value before the write. The first round is the SRC_PITCH
// case with the reset value.
static void case_read_behind(RegsBench &tb, long rounds) {
  tb.event_permille = 0;
  tb.bready_percent = 100;
  for (long n = 0; n < rounds; ++n) {
    uint32_t addr = VGM_EYE_BASE(n % 2) + (n == 0 ? VGM_SRC_PITCH : EYE_RW_OFFSET[tb.rng() % EYE_RW_NUM]);
    uint32_t data = n == 0 ? 0x4000u : tb.rand32();
    Inputs none;
    bool slverr;
    uint32_t old_value = tb.model.read(addr, none, slverr);
    if (n == 0 && old_value != VGM_SRC_PITCH_RESET) {
      tb.errors.fail("read behind: SRC_PITCH model value 0x%08x is not its reset value", old_value);
    }

    // A read of ID whose R beat waits
    tb.rready_percent = 0;
    tb.read(VGM_ID);
    long start = tb.cycle;
    while (!tb.dut->s_axil_rvalid && tb.cycle - start < 20) tb.step();
    if (!tb.dut->s_axil_rvalid) {
      tb.errors.fail("read behind: no R beat for the read of ID");
      return;
    }

    // Read and write of one register accepted together
    size_t mark = tb.read_log.size();
    tb.write(addr, data);
    tb.read(addr);
    tb.step();
    if (!tb.aw_queue.empty() || !tb.w_queue.empty() || !tb.ar_queue.empty()) {
      tb.errors.fail("read behind: read and write of 0x%03x not accepted in one cycle", addr);
    }
    for (int i = int(tb.rng() % 6); i > 0; --i) tb.step();
    tb.rready_percent = 100;
    tb.drain();
    if (tb.read_log.size() != mark + 1 || tb.read_log[mark] != old_value) {
      tb.errors.fail("read behind: read of 0x%03x returned 0x%08x, the value before the write is 0x%08x", addr,
                     tb.read_log.size() > mark ? tb.read_log[mark] : 0xBADBADBAu, old_value);
    }
  }
}

// After a reset release the ready outputs are low in the first cycle and high
// in the second, with a write and a read of one register waiting from the first
static void case_reset_ready(RegsBench &tb, long rounds) {
  tb.event_permille = 0;
  tb.bready_percent = 100;
  tb.rready_percent = 100;
  for (long n = 0; n < rounds; ++n) {
    for (int i = 0; i < 2; ++i) {
      tb.write(tb.random_addr(5), tb.rand32(), 0xF, int(tb.rng() % 3), int(tb.rng() % 3));
      tb.read(tb.random_addr(5), int(tb.rng() % 3));
    }
    for (int i = int(tb.rng() % 6); i > 0; --i) tb.step();
    tb.reset_now(1 + int(tb.rng() % 3));

    unsigned index = unsigned(tb.rng() % EYE_RW_NUM);
    uint32_t addr = VGM_EYE_BASE(n % 2) + EYE_RW_OFFSET[index];
    size_t mark = tb.read_log.size();
    tb.write(addr, tb.rand32());
    tb.read(addr);
    tb.step();
    if (tb.aw_queue.empty() || tb.w_queue.empty() || tb.ar_queue.empty()) {
      tb.errors.fail("reset ready: access accepted in the first cycle after the release");
    }
    tb.step();
    if (!tb.aw_queue.empty() || !tb.w_queue.empty() || !tb.ar_queue.empty()) {
      tb.errors.fail("reset ready: access not accepted in the second cycle after the release");
    }
    tb.drain();
    if (tb.read_log.size() != mark + 1 || tb.read_log[mark] != EYE_RW_RESET[index]) {
      tb.errors.fail("reset ready: first read of 0x%03x is not its reset value 0x%08x", addr, EYE_RW_RESET[index]);
    }
  }
}

// The pose enable follows ENABLE of the bank each eye runs now. A COMMIT that
// sets it on a stopped eye applies at once, one that clears it on a running
// eye at that eye's next rollover.
static void case_pose_enable(RegsBench &tb, long rounds) {
  tb.event_permille = 0;
  tb.rollover_permille = 0;
  tb.bready_percent = 100;
  tb.rready_percent = 100;
  for (long n = 0; n < rounds; ++n) {
    unsigned e = unsigned(n % 2);
    uint32_t ctrl = VGM_EYE_BASE(e) + VGM_EYE_CTRL;

    // Enabling COMMIT on a stopped eye: high from the cycle after it
    tb.write_now(ctrl, VGM_EYE_CTRL_ENABLE_MASK);
    tb.write(VGM_CTRL, VGM_CTRL_COMMIT_MASK);
    long start = tb.cycle;
    while ((!tb.aw_queue.empty() || !tb.writes_open.empty()) && tb.cycle - start < 20) tb.step();
    expect_value(tb, "pose enable in the cycle after an enabling COMMIT", (tb.dut->regs_pose_enable >> e) & 1u, 1);
    tb.drain();

    // Disabling COMMIT: still high until the eye's rollover, low after it
    tb.write_now(ctrl, 0);
    tb.write_now(VGM_CTRL, VGM_CTRL_COMMIT_MASK);
    for (int i = int(tb.rng() % 40); i >= 0; --i) {
      tb.step();
      expect_value(tb, "next-frame ENABLE after a disabling COMMIT", tb.cfg_field(e, "enable"), 0);
      expect_value(tb, "pose enable before the rollover", (tb.dut->regs_pose_enable >> e) & 1u, 1);
    }
    tb.force_rollover[e] = true;
    tb.step();
    expect_value(tb, "pose enable after the rollover", (tb.dut->regs_pose_enable >> e) & 1u, 0);
    tb.drain();
  }
}

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  return run_case_file(argc, argv, "tb_regs", [&context](const TestCase &tc) {
    RegsBench tb(context.get());
    tb.start(uint64_t(case_arg(tc, 0)));
    if (tc.name == "reset_values") {
      case_reset_values(tb);
    } else if (tc.name == "rw_sweep") {
      case_rw_sweep(tb, int(case_arg(tc, 1)));
    } else if (tc.name == "traffic") {
      case_traffic(tb, case_arg(tc, 1), int(case_arg(tc, 2)), int(case_arg(tc, 3)), int(case_arg(tc, 4)),
                   int(case_arg(tc, 5)), int(case_arg(tc, 6)), int(case_arg(tc, 7)));
    } else if (tc.name == "back_to_back") {
      case_back_to_back(tb, case_arg(tc, 1));
    } else if (tc.name == "same_cycle") {
      case_same_cycle(tb, case_arg(tc, 1));
    } else if (tc.name == "saturate") {
      case_saturate(tb, case_arg(tc, 1));
    } else if (tc.name == "reset_first") {
      case_reset_first(tb, case_arg(tc, 1));
    } else if (tc.name == "reset_ready") {
      case_reset_ready(tb, case_arg(tc, 1));
    } else if (tc.name == "read_behind") {
      case_read_behind(tb, case_arg(tc, 1));
    } else if (tc.name == "pose_enable") {
      case_pose_enable(tb, case_arg(tc, 1));
    } else if (tc.name == "clear_race") {
      case_clear_race(tb, case_arg(tc, 1));
    } else if (tc.name == "commit") {
      case_commit(tb, case_arg(tc, 1));
    } else if (tc.name == "commit_traffic") {
      case_commit_traffic(tb, case_arg(tc, 1), int(case_arg(tc, 2)), int(case_arg(tc, 3)));
    } else {
      unknown_case(tc);
    }
    tb.dut->final();
    std::printf("%-14s seed %-4ld cycles %-7ld writes %-6ld reads %-6ld commits applied %-4ld refused %-4ld "
                "taken at once %-4ld at a rollover %-4ld %s\n",
                tc.name.c_str(), case_arg(tc, 0), tb.cycle, tb.writes_done, tb.reads_done, tb.model.applied_count,
                tb.model.reject_count, tb.model.at_once_count, tb.model.at_rollover_count,
                tb.errors.count ? "FAIL" : "ok");
    return tb.errors.count;
  });
}
