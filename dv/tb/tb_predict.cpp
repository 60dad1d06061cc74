// =============================================================================
// tb_predict.cpp : frame predictor and stream scoreboard
// =============================================================================
#include "tb_predict.h"

#include <stdexcept>
#include <algorithm>
#include <cstdlib>

namespace tb {

namespace {

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
uint32_t reset_value(uint32_t address) {
  switch (address) {
    case reg::kId: return 0x56474D4C;
    case reg::kVersion: return 0x00010000;
    case reg::kWMin: return 0x00001000;
    default: break;
  }
  if (address < 0x100 || address >= 0x300) return 0;
  switch (address & 0xFF) {
    case reg::kHTotal: return 0x00000681;
    case reg::kVTotal90: return 0x000008AE;
    case reg::kVTotal72: return 0x00000ADA;
    case reg::kActive: return 0x08700870;
    case reg::kJobLead: return 0x000009C4;
    case reg::kSrcSize: return 0x0A8C0A8C;
    case reg::kSrcPitch: return 0x000002A3;
    case reg::kMeshPitch: return 0x00000460;
    case reg::kFlipLead: return 0x00000000;
    case reg::kLookahead: return 0x00000003;
    default: return 0;
  }
}

bool serial_newer(uint16_t seq, uint16_t last) {
  uint16_t distance = uint16_t(seq - last);
  return distance >= 1 && distance <= 32767;
}

const uint32_t kEyeShadowed[] = {reg::kEyeCtrl,  reg::kHTotal,    reg::kVTotal90,  reg::kVTotal72,
                                 reg::kActive,   reg::kJobLead,   reg::kSrcSize,   reg::kSrcPitch,
                                 reg::kMeshPitch, reg::kFlipLead, reg::kLookahead};

}  // namespace

Predictor::Predictor(Env& env) : env_(env) {
  env_.axil.on_write_accept = [this](const AxiLiteOp& op, uint64_t cycle) {
    on_write(op.address & 0xFFC, op.data, cycle);
  };
  env_.pose.on_accept = [this](const PoseXfer& xfer, uint64_t cycle) {
    vgm::Homography hom;
    for (int i = 0; i < 9; ++i) hom.h[i] = xfer.coeff[i];
    on_pose(xfer.eye, xfer.band, xfer.seq, hom, cycle);
  };
  env_.pose.expect_ready = [this](int eye, int band, uint64_t cycle) {
    if (!check_pose_ready) return env_.pins().pose.ready;
    return pose_ready(eye, band, cycle);
  };
  for (int eye = 0; eye < 2; ++eye) env_.sink(eye).on_chunk = [this](const Chunk& chunk) { on_chunk(chunk); };
}

void Predictor::reset() {
  for (EyeState& eye : eyes_) eye = EyeState();
  commit_ = Commit();
  writes_.clear();
  mesh_pairs_[0].clear();
  mesh_pairs_[1].clear();
  versions_.clear();
  images_.clear();
  meshes_.clear();
  poisons_.clear();
}

// -----------------------------------------------------------------------------
// Register shadow
// -----------------------------------------------------------------------------
uint32_t Predictor::register_at(uint32_t address, uint64_t cycle) const {
  auto found = writes_.find(address);
  uint32_t value = reset_value(address);
  if (found == writes_.end()) return value;
  for (const auto& [effect, data] : found->second)
    if (effect <= cycle) value = data;
  return value;
}

uint64_t Predictor::mesh_base_at(int eye, uint64_t cycle) const {
  uint64_t base = 0;
  for (const auto& [effect, value] : mesh_pairs_[eye])
    if (effect <= cycle) base = value;
  return base;
}

Predictor::Bank Predictor::shadow_bank(uint64_t cycle) const {
  Bank bank;
  bank[reg::kWMin] = register_at(reg::kWMin, cycle);
  for (int eye = 0; eye < 2; ++eye)
    for (uint32_t offset : kEyeShadowed) bank[reg::eye(eye, offset)] = register_at(reg::eye(eye, offset), cycle);
  return bank;
}

FrameConfig Predictor::build_config(int eye, const Bank& bank, uint64_t live_cycle) const {
  auto shadow = [&](uint32_t address) {
    auto found = bank.find(address);
    return found == bank.end() ? reset_value(address) : found->second;
  };
  auto at = [&](uint32_t offset) { return shadow(reg::eye(eye, offset)); };
  // Live-per-frame values are those written before the rollover cycle
  uint64_t live_at = rules.live_write_in_rollover_waits ? live_cycle : live_cycle + 1;
  auto     live = [&](uint32_t offset) { return register_at(reg::eye(eye, offset), live_at); };

  FrameConfig config;
  uint32_t control = at(reg::kEyeCtrl), live_control = live(reg::kLiveCtrl);
  config.enable       = control & 1;
  config.border_mode  = (control >> 1) & 1;
  config.bpp10        = live_control & 1;
  config.refresh72    = (live_control >> 1) & 1;
  config.h_total      = int(at(reg::kHTotal) & 0xFFF);
  config.v_total      = int((config.refresh72 ? at(reg::kVTotal72) : at(reg::kVTotal90)) & 0xFFF);
  config.h_active     = int(at(reg::kActive) & 0xFFF);
  config.v_active     = int((at(reg::kActive) >> 16) & 0xFFF);
  config.job_lead     = int(at(reg::kJobLead) & 0xFFFF);
  config.src_width    = int(at(reg::kSrcSize) & 0xFFF);
  config.src_height   = int((at(reg::kSrcSize) >> 16) & 0xFFF);
  config.src_pitch    = int(at(reg::kSrcPitch) & 0xFFFF);
  config.mesh_base    = mesh_base_at(eye, live_at);
  config.mesh_pitch   = at(reg::kMeshPitch) & 0xFFE0;
  config.border_rgb30 = live(reg::kBorderColor) & 0x3FFFFFFF;
  config.w_min        = shadow(reg::kWMin);
  config.flip_lead    = at(reg::kFlipLead) & 0xFFFFFF;
  config.epoch        = eyes_[eye].epoch;
  return config;
}

// -----------------------------------------------------------------------------
// Commits, rollovers and eye start
// -----------------------------------------------------------------------------
int Predictor::commit_response(uint64_t cycle) const {
  auto found = commit_.responses.find(cycle);
  return found == commit_.responses.end() ? -1 : found->second;
}

void Predictor::take_commit(int eye, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  state.bank  = commit_.bank;
  state.epoch = commit_.applied + 1;
  commit_.taken[eye] = true;
  if (commit_.taken[0] && commit_.taken[1]) {
    ++commit_.applied;
    commit_.pending  = false;
    commit_.taken[0] = commit_.taken[1] = false;
    TB_INFO("predictor: commit %u applied at cycle %llu", commit_.applied, (unsigned long long)cycle);
  }
}

void Predictor::start_eye(int eye, uint64_t cycle) {
  EyeState& state   = eyes_[eye];
  state.started     = true;
  state.start_cycle = cycle + 1;
  state.raster      = build_config(eye, state.bank, state.start_cycle);
  state.raster_v90  = state.bank.count(reg::eye(eye, reg::kVTotal90)) ? state.bank[reg::eye(eye, reg::kVTotal90)]
                                                                       : reset_value(reg::eye(eye, reg::kVTotal90));
  state.raster_v72  = state.bank.count(reg::eye(eye, reg::kVTotal72)) ? state.bank[reg::eye(eye, reg::kVTotal72)]
                                                                       : reset_value(reg::eye(eye, reg::kVTotal72));
  state.enable_due  = true;
  state.enable_seen = state.start_cycle;

  // The eye starts on the last whole address written, whatever FLIP_LEAD says
  if (state.arming.pending) take_arming(eye);
  if (state.flip.pending) {
    state.buffer       = state.flip.address;
    state.flip.pending = false;
  }
  env_.sink(eye).slice_width = state.raster.h_active / 4;
  roll(eye, 0, state.start_cycle);
}

// A stopped eye enabled again starts its raster in the cycle after the given
// one, its COMMIT or its stop, with the frame after the last one it ran. The
// table was emptied in the cycle after the COMMIT, which for an eye enabled
// again before its stop is earlier than its start.
void Predictor::restart_eye(int eye, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  int       frame = state.stop_frame;
  state.stop_frame      = 1 << 30;
  state.restarts[frame] = cycle + 1;
  state.active_start.erase(state.active_start.lower_bound(frame), state.active_start.end());
  if (state.arming.pending) take_arming(eye);
  if (state.flip.pending) {
    state.buffer       = state.flip.address;
    state.flip.pending = false;
  }
  TB_INFO("predictor: eye %d starts again at cycle %llu with frame %d", eye, (unsigned long long)(cycle + 1), frame);
  roll(eye, frame, cycle + 1);
}

uint64_t Predictor::stop_cycle(int eye) {
  EyeState& state = eyes_[eye];
  return slot_cycle(eye, state.stop_frame - 1, frame_config(eye, state.stop_frame - 1).v_active);
}

void Predictor::roll(int eye, int frame, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  if (commit_.pending && !commit_.taken[eye] && commit_.cycle < cycle) take_commit(eye, cycle);
  FrameConfig config = build_config(eye, state.bank, cycle);

  // Raster registers other than the refresh select stay as the eye started
  const FrameConfig& raster = state.raster;
  auto v_total = [&](const Bank& bank, uint32_t offset) {
    auto found = bank.find(reg::eye(eye, offset));
    return found == bank.end() ? reset_value(reg::eye(eye, offset)) : found->second;
  };
  bool moved = config.h_total != raster.h_total || config.h_active != raster.h_active ||
               config.v_active != raster.v_active || config.job_lead != raster.job_lead ||
               v_total(state.bank, reg::kVTotal90) != state.raster_v90 ||
               v_total(state.bank, reg::kVTotal72) != state.raster_v72;
  if (moved && config.enable)
    TB_ERROR(cycle, "predictor: raster change of a running eye %d at frame %d is not modeled", eye, frame);

  // ENABLE taken clear: the frame in flight finishes and no band of this one issues
  if (!config.enable) {
    state.stop_frame = frame;
    TB_INFO("predictor: eye %d takes ENABLE clear at cycle %llu and stops after frame %d", eye,
            (unsigned long long)cycle, frame - 1);
    return;
  }
  state.configs[frame] = config;
}

void Predictor::on_write(uint32_t address, uint32_t data, uint64_t cycle) {
  writes_[address].push_back({cycle + 1, data});

  // COMMIT copies the shadow bank; disabled eyes take it at once
  if (address == reg::kCtrl && (data & 1)) {
    advance(0, cycle);
    advance(1, cycle);
    if (commit_.pending) {
      ++commit_.errors;
      commit_.responses[cycle] = 2;
      return;
    }
    commit_.pending  = true;
    commit_.cycle    = cycle;
    commit_.bank     = shadow_bank(cycle + 1);
    commit_.taken[0] = commit_.taken[1] = false;
    commit_.responses[cycle] = 0;
    bool starting[2] = {false, false}, restarting[2] = {false, false};
    for (int eye = 0; eye < 2; ++eye)
      if (!eyes_[eye].started) {
        take_commit(eye, cycle);
        starting[eye] = eyes_[eye].bank[reg::eye(eye, reg::kEyeCtrl)] & 1;
      } else if (stopping(eye)) {
        take_commit(eye, cycle);
        eyes_[eye].restart_due = false;
        eyes_[eye].enable_due  = false;
        if (!(eyes_[eye].bank[reg::eye(eye, reg::kEyeCtrl)] & 1)) continue;
        eyes_[eye].enable_due  = true;
        eyes_[eye].enable_seen = cycle + 1;
        // An eye enabled again before its stop still stops there and starts in
        // the cycle after it, which advance() reaches. Its transfers are judged
        // and stored from the cycle after the COMMIT.
        if (cycle <= stop_cycle(eye)) {
          eyes_[eye].restart_due   = true;
          eyes_[eye].restart_after = stop_cycle(eye);
        } else {
          restarting[eye] = true;
        }
      }
    for (int eye = 0; eye < 2; ++eye) {
      if (starting[eye]) start_eye(eye, cycle);
      if (restarting[eye]) restart_eye(eye, cycle);
    }
    return;
  }
  if (address < 0x100 || address >= 0x300) return;

  int       eye    = int((address - 0x100) >> 8);
  uint32_t  offset = address & 0xFF;
  EyeState& state  = eyes_[eye];

  // The low word waits for the upper one
  if (offset == reg::kMeshBaseHi)
    mesh_pairs_[eye].push_back(
        {cycle + 1, (uint64_t(data & 0xFF) << 32) | (register_at(reg::eye(eye, reg::kMeshBaseLo), cycle + 1) & 0xFFFFFFE0u)});

  // Arming a flip, in the cycle after the write, with the FLIP_LEAD before a
  // rollover in that cycle
  if (offset == reg::kBufBaseHi) {
    advance(eye, cycle + 1);
    if (state.arming.pending) take_arming(eye);
    auto lead = state.bank.find(reg::eye(eye, reg::kFlipLead));
    state.arming.pending   = true;
    state.arming.arm_cycle = cycle;
    state.arming.lead = (lead == state.bank.end() ? reset_value(reg::eye(eye, reg::kFlipLead)) : lead->second) &
                        0xFFFFFF;
    state.arming.address = (uint64_t(data & 0xFF) << 32) |
                           (register_at(reg::eye(eye, reg::kBufBaseLo), cycle + 1) & 0xFFFFFFC0u);
  }
}

// The flip of a write becomes pending after any issue in its arming cycle, so
// that a pending flip whose band issues there is taken and not counted as
// replaced
void Predictor::take_arming(int eye) {
  EyeState& state = eyes_[eye];
  if (state.flip.pending) ++state.flips_replaced;
  state.flip           = state.arming;
  state.arming.pending = false;
}

// -----------------------------------------------------------------------------
// Schedule
// -----------------------------------------------------------------------------
int Predictor::bands(int eye) const { return eyes_[eye].raster.v_active / vgm::kBandLines; }

const FrameConfig& Predictor::frame_config(int eye, int frame) {
  EyeState& state = eyes_[eye];
  auto found = state.configs.find(frame);
  if (found != state.configs.end()) return found->second;
  // Not rolled yet: what the registers give now
  state.provisional = build_config(eye, state.bank, env_.cycle() + 1);
  return state.provisional;
}

uint64_t Predictor::slot_cycle(int eye, int frame, int line) {
  EyeState&          state  = eyes_[eye];
  const FrameConfig& raster = state.raster;
  uint64_t           ht     = uint64_t(raster.h_total);

  // Timed from the latest raster start at or before the frame
  int      first = 0;
  uint64_t begin = state.start_cycle;
  auto     restart = state.restarts.upper_bound(frame);
  if (restart != state.restarts.begin()) {
    --restart;
    first = restart->first;
    begin = restart->second;
  }

  // Each frame's trailing blanking runs with that frame's refresh select
  auto cached = state.active_start.find(frame);
  uint64_t start;
  if (cached != state.active_start.end()) {
    start = cached->second;
  } else {
    start = begin + uint64_t(frame_config(eye, first).v_total - raster.v_active) * ht;
    for (int f = first + 1; f <= frame; ++f) {
      auto known = state.active_start.find(f);
      if (known != state.active_start.end()) {
        start = known->second;
        continue;
      }
      bool rolled = state.configs.count(f - 1) != 0;
      start += uint64_t(frame_config(eye, f - 1).v_total) * ht;
      if (rolled) state.active_start[f] = start;
    }
    if (frame == first && state.configs.count(first)) state.active_start[first] = start;
  }
  return start + uint64_t(line) * ht;
}

uint64_t Predictor::issue_cycle(int eye, int frame, int band) {
  return slot_cycle(eye, frame, band * vgm::kBandLines) - uint64_t(eyes_[eye].raster.job_lead);
}

uint64_t Predictor::rollover_cycle(int eye, int frame) {
  if (frame == 0) return eyes_[eye].start_cycle;
  auto restart = eyes_[eye].restarts.find(frame);
  if (restart != eyes_[eye].restarts.end()) return restart->second;
  return issue_cycle(eye, frame - 1, bands(eye) - 1);
}

std::pair<int, int> Predictor::flip_band(int eye, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  advance(eye, cycle);
  uint64_t lead  = state.arming.pending && state.arming.arm_cycle == cycle ? state.arming.lead
                   : state.flip.pending && state.flip.arm_cycle == cycle   ? state.flip.lead
                                                                           : state.configs.rbegin()->second.flip_lead;
  int      frame = state.next_frame, band = state.next_band;
  // The flip is armed in the cycle after the write is taken, and a lead of
  // zero is taken as one, so an issue in the arming cycle never counts
  lead = std::max<uint64_t>(lead, 1);
  while (issue_cycle(eye, frame, band) < cycle + 1 + lead) {
    if (++band == bands(eye)) {
      band = 0;
      ++frame;
    }
  }
  return {frame, band};
}

bool Predictor::band_buffer(int eye, int frame, int band, uint64_t* base) const {
  auto found = eyes_[eye].band_buffer.find({frame, band});
  if (found == eyes_[eye].band_buffer.end()) return false;
  if (base) *base = found->second;
  return true;
}

void Predictor::calibrate_issue(int eye, int frame, int band, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  if (std::make_pair(state.next_frame, state.next_band) > std::make_pair(frame, band))
    TB_ERROR(cycle, "predictor: eye %d calibrated on band %d of frame %d after it was processed", eye, band, frame);
  int64_t offset = int64_t(cycle) - int64_t(issue_cycle(eye, frame, band));
  TB_INFO("predictor: eye %d band %d of frame %d issues at %llu, %+lld cycles from the predicted raster", eye, band,
          frame, (unsigned long long)cycle, (long long)offset);
  if (offset != 0)
    TB_ERROR(cycle, "predictor: eye %d raster starts %+lld cycles from the cycle after its enabling commit", eye,
             (long long)offset);

  // Later checks follow the design's raster, so that one late start is reported once
  state.start_cycle = uint64_t(int64_t(state.start_cycle) + offset);
  state.active_start.clear();
}

// -----------------------------------------------------------------------------
// Band issue and pose table
// -----------------------------------------------------------------------------
void Predictor::issue(int eye) {
  EyeState& state = eyes_[eye];
  int       frame = state.next_frame, band = state.next_band;
  uint64_t  cycle = issue_cycle(eye, frame, band);

  if (state.flip.pending && cycle >= state.flip.arm_cycle + 1 + std::max<uint64_t>(state.flip.lead, 1)) {
    state.buffer       = state.flip.address;
    state.flip.pending = false;
    state.restart.insert({frame, band});
  }
  state.band_buffer[{frame, band}] = state.buffer;

  // The band reads the image in memory at its issue
  uint32_t version = buffer_version(state.buffer);
  state.band_version[{frame, band}] = version;
  image(state.buffer, version, frame_config(eye, frame));
  poison(state.buffer, version, frame_config(eye, frame));

  // Newest entry aimed at this band or an earlier one, then retire them all
  for (const PoseEntry& entry : state.table)
    if (entry.band <= band) state.current = entry.hom;
  state.table.erase(std::remove_if(state.table.begin(), state.table.end(),
                                   [band](const PoseEntry& entry) { return entry.band <= band; }),
                    state.table.end());
  state.selected[{frame, band}] = state.current;

  // The last band's issue is the frame rollover
  if (++state.next_band == bands(eye)) {
    state.next_band = 0;
    ++state.next_frame;
    roll(eye, state.next_frame, cycle);
  }
}

// ENABLE seen high after it was low: empty table, sequence number absent
void Predictor::see_enable(int eye, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  if (!state.enable_due || cycle < state.enable_seen) return;
  state.enable_due = false;
  state.has_last   = false;
  state.table.clear();
}

// An eye that takes ENABLE clear at a rollover is seen enabled in that cycle
bool Predictor::seen_enabled(int eye, uint64_t cycle) const {
  const EyeState& state = eyes_[eye];
  if (!state.started || (state.enable_due && cycle < state.enable_seen)) return false;
  return !stopping(eye) || state.restart_due;
}

bool Predictor::issuing_at(int eye, uint64_t cycle) {
  const EyeState& state = eyes_[eye];
  return !stopping(eye) && issue_cycle(eye, state.next_frame, state.next_band) == cycle;
}

void Predictor::advance(int eye, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  if (!state.started) return;
  see_enable(eye, cycle);
  if (state.restart_due && cycle > state.restart_after) {
    state.restart_due = false;
    restart_eye(eye, state.restart_after);
  }
  for (;;) {
    bool     issuing = !stopping(eye) && issue_cycle(eye, state.next_frame, state.next_band) < cycle;
    uint64_t arming  = state.arming.arm_cycle + 1;
    if (state.arming.pending && arming < cycle &&
        (!issuing || issue_cycle(eye, state.next_frame, state.next_band) > arming)) {
      take_arming(eye);
      continue;
    }
    if (!issuing) return;
    issue(eye);
  }
}

bool Predictor::selected(int eye, int frame, int band, vgm::Homography* hom) const {
  auto found = eyes_[eye].selected.find({frame, band});
  if (found == eyes_[eye].selected.end()) return false;
  if (hom) *hom = found->second;
  return true;
}

bool Predictor::restarts(int eye, int frame, int band) const {
  return band == 0 || eyes_[eye].restart.count({frame, band}) != 0;
}

bool Predictor::line_homography(int eye, int frame, int line, vgm::LineHomography* hom) const {
  int             band = line / vgm::kBandLines;
  vgm::Homography now, previous;
  if (!selected(eye, frame, band, &now)) return false;
  previous = now;
  if (!restarts(eye, frame, band) && !selected(eye, frame, band - 1, &previous)) return false;
  if (hom) *hom = vgm::interpolate_line(previous, now, line % vgm::kBandLines);
  return true;
}

bool Predictor::pose_ready(int eye, int band, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  advance(eye, cycle);
  if (!seen_enabled(eye, cycle) || state.table.size() < 8) return true;
  bool removes = std::any_of(state.table.begin(), state.table.end(),
                             [band](const PoseEntry& entry) { return entry.band >= band; });
  if (rules.pose_ready_ignores_checks) return removes;
  bool late = band < state.next_band || issuing_at(eye, cycle);
  return removes && !late && band < bands(eye);
}

void Predictor::on_pose(int eye, int band, uint16_t seq, const vgm::Homography& hom, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  advance(eye, cycle);

  // Taken and dropped while ENABLE is seen low, which includes the cycle of
  // an enabling COMMIT
  if (!seen_enabled(eye, cycle)) {
    ++state.dropped_poses;
    if (!rules.dropped_pose_keeps_sequence) {
      state.has_last = true;
      state.last_seq = seq;
    }
    return;
  }

  // An issue in this cycle goes first and does not see this transfer. At a
  // rollover that takes ENABLE clear the transfer is still judged and stored,
  // and the table is emptied when the eye is enabled again.
  bool issuing      = issuing_at(eye, cycle);
  int  issuing_band = state.next_band;
  bool full         = state.table.size() >= 8;
  if (issuing) issue(eye);

  bool late  = (issuing && band == issuing_band) || band < state.next_band;
  bool stale = state.has_last && !serial_newer(seq, state.last_seq);
  bool range = band >= bands(eye);
  if (late || stale || range) {
    ++state.reject_kinds[late ? 0 : stale ? 1 : 2];
    ++state.rejects;
    return;
  }

  // A new entry replaces every entry aimed at its band or later
  size_t before = state.table.size();
  state.table.erase(std::remove_if(state.table.begin(), state.table.end(),
                                   [band](const PoseEntry& entry) { return entry.band >= band; }),
                    state.table.end());
  if (full && state.table.size() == before)
    TB_ERROR(cycle, "predictor: pose taken by eye %d with a full table and nothing to replace", eye);
  state.table.push_back({band, seq, hom});
  state.has_last = true;
  state.last_seq = seq;
}

// -----------------------------------------------------------------------------
// Expected pixels
// -----------------------------------------------------------------------------
// Bands issued before the change keep their version. The eyes are brought up
// to this cycle first, so that a band issued before it is not read with the
// new image.
void Predictor::forget_buffer(uint64_t base) {
  advance(0, env_.cycle());
  advance(1, env_.cycle());
  ++versions_[base];
  for (EyeState& state : eyes_) state.cached_line = {-1, -1};
}

uint32_t Predictor::buffer_version(uint64_t base) const {
  auto found = versions_.find(base);
  return found == versions_.end() ? 0 : found->second;
}

const vgm::SrcImage& Predictor::image(uint64_t base, uint32_t version, const FrameConfig& config) {
  auto key   = std::make_tuple(base, version, config.src_width, config.src_height, config.src_pitch);
  auto found = images_.find(key);
  if (found != images_.end()) return found->second;

  size_t bytes = size_t(64) * size_t(config.src_pitch) * size_t((config.src_height + 3) / 4);
  std::vector<uint8_t> buffer(bytes);
  for (size_t i = 0; i < bytes; ++i) buffer[i] = env_.memory.read8(base + i);
  return images_[key] =
             vgm::untile_image(buffer.data(), bytes, config.src_width, config.src_height, uint32_t(config.src_pitch));
}

const vgm::PoisonMap* Predictor::poison(uint64_t base, uint32_t version, const FrameConfig& config) {
  auto key   = std::make_tuple(base, version, config.src_width, config.src_height, config.src_pitch);
  auto found = poisons_.find(key);
  if (found == poisons_.end()) {
    // A tile is poisoned when its fill meets an error range, on every fetch
    vgm::PoisonMap map;
    map.columns = (config.src_width + 3) / 4;
    map.rows    = (config.src_height + 3) / 4;
    map.tile.assign(size_t(map.columns) * map.rows, 0);
    map.zero_weight_reads = rules.poison_zero_weight;
    map.count_channels    = rules.poison_counts_channels;
    bool any = false;
    for (int ty = 0; ty < map.rows; ++ty)
      for (int tx = 0; tx < map.columns; ++tx) {
        uint64_t low = base + 64ull * (uint64_t(ty) * uint64_t(config.src_pitch) + uint64_t(tx));
        for (const ErrorRange& range : env_.axi.errors())
          if (low < range.high && low + 64 > range.low) {
            map.tile[size_t(ty) * map.columns + tx] = 1;
            any = true;
          }
      }
    if (!any) map.tile.clear();
    found = poisons_.emplace(key, map).first;
  }
  return found->second.empty() ? nullptr : &found->second;
}

const vgm::Mesh& Predictor::mesh(const FrameConfig& config) {
  int  rows = vgm::mesh_rows(config.v_active), cols = vgm::mesh_columns(config.h_active);
  auto key  = std::make_tuple(config.mesh_base, rows, cols, config.mesh_pitch);
  auto found = meshes_.find(key);
  if (found != meshes_.end()) return found->second;

  size_t bytes = size_t(rows) * config.mesh_pitch;
  std::vector<uint8_t> buffer(bytes);
  for (size_t i = 0; i < bytes; ++i) buffer[i] = env_.memory.read8(config.mesh_base + i);
  vgm::Mesh parsed = vgm::parse_mesh(buffer.data(), bytes, rows, cols, config.mesh_pitch);

  // A row whose vertices meet an error range is read with an error on every fetch
  parsed.row_error.assign(size_t(rows), 0);
  for (int row = 0; row < rows; ++row) {
    uint64_t low = config.mesh_base + uint64_t(row) * config.mesh_pitch, high = low + uint64_t(cols) * 16;
    for (const ErrorRange& range : env_.axi.errors())
      if (low < range.high && high > range.low) parsed.row_error[size_t(row)] = 1;
  }
  return meshes_[key] = parsed;
}

const std::vector<uint32_t>& Predictor::expected_line(int eye, int frame, int line) {
  EyeState& state = eyes_[eye];
  if (state.cached_line == std::make_pair(frame, line)) return state.line_pixels;

  const FrameConfig&  config = frame_config(eye, frame);
  int                 band   = line / vgm::kBandLines;
  vgm::LineHomography hom    = vgm::LineHomography::from(vgm::Homography::identity());
  if (!line_homography(eye, frame, line, &hom))
    TB_ERROR(env_.cycle(), "predictor: eye %d line %d of frame %d arrived before its band issued", eye, line, frame);
  uint64_t base    = state.band_buffer.count({frame, band}) ? state.band_buffer[{frame, band}] : 0;
  uint32_t version = state.band_version.count({frame, band}) ? state.band_version[{frame, band}] : buffer_version(base);

  vgm::WarpConfig warp;
  warp.h_active     = config.h_active;
  warp.v_active     = config.v_active;
  warp.w_min        = config.w_min;
  warp.border_mode  = config.border_mode;
  warp.border_rgb30 = config.border_rgb30;
  warp.poison       = poison(base, version, config);
  state.line_pixels =
      vgm::warp_line(image(base, version, config), mesh(config), hom, line, warp, &state.line_poisoned);
  state.cached_line = {frame, line};
  return state.line_pixels;
}

int Predictor::line_poisoned_pixels(int eye, int frame, int line) {
  expected_line(eye, frame, line);
  return eyes_[eye].line_poisoned;
}

uint64_t Predictor::poisoned_counter(int eye, uint64_t cycle, int frames, bool* undecided) {
  const PredictorStats& stats = eyes_[eye].stats;
  int      lines = eyes_[eye].raster.v_active;
  uint64_t sum   = 0;
  *undecided     = false;
  for (int frame = 0; frame < frames; ++frame)
    for (int line = 0; line < lines; ++line) {
      if (slot_cycle(eye, frame, line) > cycle) continue;
      auto found = stats.line_poison.find({frame, line});
      if (found == stats.line_poison.end()) {
        *undecided = true;
        continue;
      }
      if (found->second.sent) sum += uint64_t(found->second.pixels);
    }
  return sum;
}

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
// After a stall past the bound the stream resumes at a start of frame. The
// frame is found by its epoch and bit rate among those whose rollover passed.
bool Predictor::resync_frame(int eye, const Chunk& chunk) {
  EyeState& state = eyes_[eye];
  int       first = state.frame;
  if (state.line != 0 || state.slice != 0) {
    ++state.stats.cut_frames;
    TB_ERROR(chunk.first_cycle, "stream %d: frame %d cut off at line %d slice %d by a start of frame", eye,
             state.frame, state.line, state.slice);
    ++first;
  }
  for (int frame = first; frame <= state.next_frame; ++frame) {
    const FrameConfig& config = frame_config(eye, frame);
    if (int(config.epoch & 15) != chunk.user.epoch || config.bpp10 != chunk.user.bpp10) continue;
    if (frame == state.frame && state.line == 0 && state.slice == 0) return true;
    int skipped = frame - state.frame;
    state.stats.dropped_frames += uint64_t(skipped);
    TB_INFO("stream %d: resumes at frame %d, %d whole frames dropped before it", eye, frame, skipped);
    state.frame = frame;
    state.line = state.slice = 0;
    return true;
  }
  TB_ERROR(chunk.first_cycle, "stream %d: start of frame with epoch %d and bpp10 %d matches no frame from %d on", eye,
           chunk.user.epoch, chunk.user.bpp10, first);
  return false;
}

void Predictor::on_chunk(const Chunk& chunk) {
  int       eye   = chunk.eye;
  EyeState& state = eyes_[eye];
  uint64_t  cycle = chunk.first_cycle;
  const ChunkUser& user = chunk.user;
  ++state.stats.chunks;

  if (!state.started) {
    TB_ERROR(cycle, "stream %d: chunk from an eye that was never enabled", eye);
    return;
  }
  advance(eye, cycle + 1);

  // Frames dropped whole after a long stall
  if (allow_frame_drops && user.start_of_frame && user.line == 0 && user.slice == 0) {
    const FrameConfig& here = frame_config(eye, state.frame);
    bool expected = state.line == 0 && state.slice == 0 && int(here.epoch & 15) == user.epoch &&
                    here.bpp10 == user.bpp10;
    if (!expected) resync_frame(eye, chunk);
  }

  // Position and markers
  if (user.line != state.line || user.slice != state.slice) {
    TB_ERROR(cycle, "stream %d: chunk of line %d slice %d, expected line %d slice %d of frame %d", eye, user.line,
             user.slice, state.line, state.slice, state.frame);
    if (user.line < state.line && user.start_of_frame) {
      ++state.frame;
      ++state.stats.frames_done;
    }
    state.line  = user.line;
    state.slice = user.slice;
  }
  int  frame = state.frame, line = state.line, slice = state.slice;
  bool first = line == 0;
  if (user.start_of_frame != (first && slice == 0) || user.start_of_line != (slice == 0))
    TB_ERROR(cycle, "stream %d: line %d slice %d start_of_frame %d start_of_line %d", eye, line, slice,
             user.start_of_frame, user.start_of_line);

  const FrameConfig& config = frame_config(eye, frame);
  int epoch = int(config.epoch & 15);
  int width = config.h_active / 4;
  if (user.bpp10 != config.bpp10)
    TB_ERROR(cycle, "stream %d: frame %d line %d bpp10 %d, expected %d", eye, frame, line, user.bpp10, config.bpp10);
  if (user.epoch != epoch)
    TB_ERROR_QUIET(cycle, state.stats.torn_frames.size() > 4, "stream %d: frame %d line %d slice %d epoch %d, expected %d",
                   eye, frame, line, slice, user.epoch, epoch);

  // One epoch per frame on the stream, whatever the model says
  if (first && slice == 0)
    state.frame_epoch_seen = user.epoch;
  else if (user.epoch != state.frame_epoch_seen && state.frame_epoch_seen >= 0) {
    ++state.stats.epoch_splits;
    TB_ERROR(cycle, "stream %d: frame %d line %d carries epoch %d after epoch %d", eye, frame, line, user.epoch,
             state.frame_epoch_seen);
    state.frame_epoch_seen = user.epoch;
  }

  uint32_t tuser = vgm::chunk_user(line, slice, user.copy_above, config.bpp10, epoch).pack();
  if (chunk.tuser != tuser) {
    state.stats.torn_frames.insert(frame);
    TB_ERROR_QUIET(cycle, state.stats.torn_frames.size() > 4, "stream %d: frame %d line %d slice %d TUSER 0x%06x, expected 0x%06x",
                   eye, frame, line, slice, chunk.tuser, tuser);
  }

  // Codec state per slice, rate taken from the frame
  if (state.encoders.size() != 4 || state.encoders[0].slice_width() != width) {
    state.encoders.assign(4, vgm::SliceEncoder(width, config.bpp10));
    state.decoders.assign(4, vgm::SliceDecoder(width, config.bpp10));
  }
  vgm::SliceEncoder& encoder = state.encoders[slice];
  vgm::SliceDecoder& decoder = state.decoders[slice];
  if (first) {
    encoder.set_bpp10(config.bpp10);
    decoder.set_bpp10(config.bpp10);
  }
  size_t size = vgm::chunk_bytes(width, config.bpp10);
  bool   framed = chunk.bytes.size() == size;
  if (!framed)
    TB_ERROR(cycle, "stream %d: frame %d line %d slice %d has %zu bytes, expected %zu", eye, frame, line, slice,
             chunk.bytes.size(), size);

  if (slice == 0)
    state.line_copy = user.copy_above;
  else if (user.copy_above != state.line_copy)
    TB_ERROR(cycle, "stream %d: frame %d line %d copy_above %d on slice %d but %d on slice 0", eye, frame, line,
             user.copy_above, slice, state.line_copy);

  // Expected chunk
  uint64_t slot = slot_cycle(eye, frame, line);
  vgm::SliceDecoder probe = decoder;
  std::vector<uint8_t> expected;
  if (user.copy_above) {
    if (!allow_copy_above && slice == 0)
      TB_ERROR_QUIET(cycle, state.stats.copy_above_lines > 8,
                     "stream %d: frame %d line %d is copy-above in a test without forced misses", eye, frame, line);
    if (slice == 0) {
      ++state.stats.copy_above_lines;
      state.stats.copy_above.push_back({frame, line});
      state.stats.line_poison[{frame, line}] = {slot, 0, false};
    }
    if (state.stats.first_copy_cycle == ~0ull) {
      state.stats.first_copy_cycle = cycle;
      state.stats.first_copy_slot  = slot;
    }
    expected = encoder.copy_above_line(first);
    if (cycle + 8 < slot)
      TB_ERROR(cycle, "stream %d: copy-above line %d presented before its slot at %llu", eye, line,
               (unsigned long long)slot);
  } else {
    const std::vector<uint32_t>& pixels = expected_line(eye, frame, line);
    expected = encoder.encode_line(&pixels[size_t(slice) * width], first);
    if (cycle + 8 < slot + 2 * uint64_t(width))
      TB_ERROR(cycle, "stream %d: line %d slice %d presented at %llu, before slot %llu + 2W", eye, line, slice,
               (unsigned long long)cycle, (unsigned long long)slot);
    if (slice == 3) {
      if (chunk.last_cycle > slot) state.stats.max_latency = std::max(state.stats.max_latency, chunk.last_cycle - slot);
      state.stats.poisoned_pixels += uint64_t(state.line_poisoned);
      state.stats.line_poison[{frame, line}] = {slot, state.line_poisoned, true};
    }
  }
  if (slice == 3) state.stats.line_done[{frame, line}] = chunk.last_cycle;

  if (chunk.bytes == expected) {
    ++state.stats.matched;
  } else {
    ++state.stats.mismatched;
    state.stats.torn_frames.insert(frame);
    size_t at = 0;
    while (at < chunk.bytes.size() && at < expected.size() && chunk.bytes[at] == expected[at]) ++at;
    int got  = at < chunk.bytes.size() ? chunk.bytes[at] : -1;
    int want = at < expected.size() ? expected[at] : -1;

    // Decode both against the same above line to size the pixel error
    int worst = -1, worst_x = -1;
    if (framed && !user.copy_above) {
      vgm::SliceDecoder other = probe;
      std::vector<uint32_t> got_pixels, want_pixels;
      try {
        got_pixels = probe.decode_chunk(chunk.bytes.data(), chunk.bytes.size(), first);
      } catch (const std::runtime_error&) {
        got_pixels.assign(size_t(width), 0);  // undecodable: sized against black
      }
      want_pixels = other.decode_chunk(expected.data(), expected.size(), first);
      for (int x = 0; x < width; ++x)
        for (int channel = 0; channel < 3; ++channel) {
          int difference = std::abs(vgm::component(got_pixels[x], channel) - vgm::component(want_pixels[x], channel));
          if (difference > worst) {
            worst   = difference;
            worst_x = x;
          }
        }
    }
    TB_ERROR_QUIET(cycle, state.stats.mismatched > 12,
                   "stream %d: frame %d line %d slice %d%s differs from the model at byte %zu (0x%02x, expected "
                   "0x%02x), decoded pixels differ by up to %d LSB at slice x %d",
                   eye, frame, line, slice, user.copy_above ? " (copy-above)" : "", at, got, want, worst, worst_x);
  }

  // The model decoder on the design's stream must land on the encoder's reconstruction
  if (framed) {
    // A stream the decoder cannot parse counts as a desync like a wrong one
    bool parsed = true;
    try {
      decoder.decode_chunk(chunk.bytes.data(), chunk.bytes.size(), first);
    } catch (const std::runtime_error&) {
      parsed = false;
    }
    ++state.stats.decode_checks;
    if (!parsed || decoder.recon() != encoder.recon() || decoder.has_above() != encoder.has_above()) {
      ++state.stats.decode_mismatches;
      TB_ERROR_QUIET(cycle, state.stats.decode_mismatches > 4,
                     "stream %d: frame %d line %d slice %d decodes to a reconstruction other than the model's", eye,
                     frame, line, slice);
      static_cast<vgm::SliceState&>(decoder) = encoder;
    }
  }

  // Frame CRC over the model's bytes
  if (first && slice == 0) state.stats.frame_crc = vgm::crc32_begin();
  state.stats.frame_crc = vgm::crc32_update(state.stats.frame_crc, expected.data(), expected.size());

  // Next position
  if (++state.slice == 4) {
    state.slice = 0;
    if (++state.line == config.v_active) {
      state.stats.last_frame_crc = vgm::crc32_end(state.stats.frame_crc);
      TB_INFO("eye %d frame %d complete at cycle %llu, %s, epoch %u, model CRC-32 0x%08x", eye, frame,
              (unsigned long long)chunk.last_cycle, config.bpp10 ? "10 bpp" : "8 bpp", config.epoch,
              state.stats.last_frame_crc);
      state.line = 0;
      ++state.frame;
      ++state.stats.frames_done;
    }
  }
}

void Predictor::final_checks(int frames_expected) {
  for (int eye = 0; eye < 2; ++eye) {
    const EyeState& state = eyes_[eye];
    if (!state.started) continue;
    const PredictorStats& stats = state.stats;
    TB_INFO("eye %d: %d frames, %llu chunks, %llu matched, %llu differ, %llu copy-above lines, "
            "%llu decoder checks, %llu decoder mismatches, %zu torn frames, %llu frames with two epochs, "
            "%llu frames dropped, %llu pose rejects predicted (%llu late, %llu stale, %llu out of range), "
            "%llu poisoned pixels predicted, slot to last chunk %llu cycles",
            eye, stats.frames_done, (unsigned long long)stats.chunks, (unsigned long long)stats.matched,
            (unsigned long long)stats.mismatched, (unsigned long long)stats.copy_above_lines,
            (unsigned long long)stats.decode_checks, (unsigned long long)stats.decode_mismatches,
            stats.torn_frames.size(), (unsigned long long)stats.epoch_splits,
            (unsigned long long)stats.dropped_frames, (unsigned long long)state.rejects,
            (unsigned long long)state.reject_kinds[0], (unsigned long long)state.reject_kinds[1],
            (unsigned long long)state.reject_kinds[2], (unsigned long long)stats.poisoned_pixels,
            (unsigned long long)stats.max_latency);
    if (stats.frames_done < frames_expected)
      TB_ERROR(env_.cycle(), "eye %d: %d complete frames on the stream, expected %d", eye, stats.frames_done,
               frames_expected);
    if (stats.chunks == 0) TB_ERROR(env_.cycle(), "eye %d: no chunk received", eye);
  }
  TB_INFO("commits: %u applied, %llu refused while pending", commit_.applied, (unsigned long long)commit_.errors);
}

}  // namespace tb
