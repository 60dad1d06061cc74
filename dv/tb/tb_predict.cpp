// =============================================================================
// tb_predict.cpp : frame predictor and stream scoreboard
// =============================================================================
#include "tb_predict.h"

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
    case reg::kFlipLead: return 0x0000D020;
    case reg::kLookahead: return 0x00000003;
    default: return 0;
  }
}

bool serial_newer(uint16_t seq, uint16_t last) {
  uint16_t distance = uint16_t(seq - last);
  return distance >= 1 && distance <= 32767;
}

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
  env_.pose.expect_ready = [this](int eye, uint64_t cycle) {
    if (!check_pose_ready) return env_.pins().pose.ready;
    advance(eye, cycle);
    return eyes_[eye].table.size() < 8;
  };
  for (int eye = 0; eye < 2; ++eye) env_.sink(eye).on_chunk = [this](const Chunk& chunk) { on_chunk(chunk); };
}

void Predictor::reset() {
  for (EyeState& eye : eyes_) eye = EyeState();
  writes_.clear();
  images_.clear();
  meshes_.clear();
  enable_write_[0] = enable_write_[1] = 0;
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

bool Predictor::written_near(uint32_t low, uint32_t high, uint64_t cycle, uint64_t after) const {
  for (auto it = writes_.lower_bound(low); it != writes_.end() && it->first <= high; ++it)
    for (const auto& [effect, data] : it->second) {
      if (effect <= after) continue;
      int64_t distance = int64_t(effect) - int64_t(cycle);
      if (distance > -timing_margin && distance < timing_margin) return true;
    }
  return false;
}

FrameConfig Predictor::sample_config(int eye, uint64_t cycle) const {
  auto at = [&](uint32_t offset) { return register_at(reg::eye(eye, offset), cycle); };
  FrameConfig config;
  uint32_t control = at(reg::kEyeCtrl), live = at(reg::kLiveCtrl);
  config.enable       = control & 1;
  config.border_mode  = (control >> 1) & 1;
  config.bpp10        = live & 1;
  config.refresh72    = (live >> 1) & 1;
  config.h_total      = int(at(reg::kHTotal) & 0xFFF);
  config.v_total      = int((config.refresh72 ? at(reg::kVTotal72) : at(reg::kVTotal90)) & 0xFFF);
  config.h_active     = int(at(reg::kActive) & 0xFFF);
  config.v_active     = int((at(reg::kActive) >> 16) & 0xFFF);
  config.job_lead     = int(at(reg::kJobLead) & 0xFFFF);
  config.src_width    = int(at(reg::kSrcSize) & 0xFFF);
  config.src_height   = int((at(reg::kSrcSize) >> 16) & 0xFFF);
  config.src_pitch    = int(at(reg::kSrcPitch) & 0xFFFF);
  config.mesh_base    = (uint64_t(at(reg::kMeshBaseHi) & 0xFF) << 32) | (at(reg::kMeshBaseLo) & 0xFFFFFFE0u);
  config.mesh_pitch   = at(reg::kMeshPitch) & 0xFFE0;
  config.border_rgb30 = at(reg::kBorderColor) & 0x3FFFFFFF;
  config.w_min        = register_at(reg::kWMin, cycle);
  return config;
}

void Predictor::on_write(uint32_t address, uint32_t data, uint64_t cycle) {
  writes_[address].push_back({cycle + 1, data});
  if (address < 0x100 || address >= 0x300) return;

  int      eye    = int((address - 0x100) >> 8);
  uint32_t offset = address & 0xFF;
  EyeState& state = eyes_[eye];

  if (offset == reg::kEyeCtrl) {
    if ((data & 1) && !state.started) {
      state.started     = true;
      state.start_cycle = cycle + uint64_t(std::max<int64_t>(enable_offset, 1));
      enable_write_[eye] = cycle + 1;
      state.raster      = sample_config(eye, state.start_cycle);
      env_.sink(eye).slice_width = state.raster.h_active / 4;
    } else if (!(data & 1) && state.started) {
      TB_ERROR(cycle, "predictor: clearing ENABLE of eye %d is not modeled", eye);
    }
  }

  bool raster = offset == reg::kHTotal || offset == reg::kVTotal90 || offset == reg::kVTotal72 ||
                offset == reg::kActive || offset == reg::kJobLead ||
                (offset == reg::kLiveCtrl && ((data >> 1) & 1) != uint32_t(state.raster.refresh72));
  if (raster && state.started)
    TB_ERROR(cycle, "predictor: raster change of a running eye %d is not modeled", eye);

  // Arming a flip
  if (offset == reg::kBufBaseHi) {
    advance(eye, cycle);
    if (state.flip.pending) ++state.flips_replaced;
    state.flip.pending   = true;
    state.flip.arm_cycle = cycle;
    state.flip.lead      = register_at(reg::eye(eye, reg::kFlipLead), cycle) & 0xFFFFFF;
    state.flip.address   = (uint64_t(data & 0xFF) << 32) |
                         (register_at(reg::eye(eye, reg::kBufBaseLo), cycle + 1) & 0xFFFFFFC0u);
  }
}

// -----------------------------------------------------------------------------
// Schedule
// -----------------------------------------------------------------------------
int Predictor::bands(int eye) const { return eyes_[eye].raster.v_active / vgm::kBandLines; }

uint64_t Predictor::slot_cycle(int eye, int frame, int line) const {
  const EyeState&    state  = eyes_[eye];
  const FrameConfig& raster = state.raster;
  int64_t lines = int64_t(raster.v_total - raster.v_active) + int64_t(frame) * raster.v_total + line;
  return state.start_cycle + uint64_t(lines * raster.h_total);
}

uint64_t Predictor::issue_cycle(int eye, int frame, int band) const {
  return slot_cycle(eye, frame, band * vgm::kBandLines) - uint64_t(eyes_[eye].raster.job_lead);
}

uint64_t Predictor::rollover_cycle(int eye, int frame) const {
  if (frame == 0) return eyes_[eye].start_cycle;
  return issue_cycle(eye, frame - 1, bands(eye) - 1);
}

std::pair<int, int> Predictor::flip_band(int eye, uint64_t cycle) const {
  const EyeState& state = eyes_[eye];
  uint64_t        lead  = register_at(reg::eye(eye, reg::kFlipLead), cycle) & 0xFFFFFF;
  int             frame = state.next_frame, band = state.next_band;
  while (issue_cycle(eye, frame, band) < cycle + lead) {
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
  *base = found->second;
  return true;
}

void Predictor::calibrate_issue(int eye, int frame, int band, uint64_t cycle) {
  EyeState& state  = eyes_[eye];
  int64_t   offset = int64_t(cycle) - int64_t(issue_cycle(eye, frame, band));
  TB_INFO("predictor: eye %d band %d of frame %d issues at %llu, %+lld cycles from the nominal raster", eye, band,
          frame, (unsigned long long)cycle, (long long)offset);
  if (std::llabs(offset) > 8)
    TB_ERROR(cycle, "predictor: eye %d raster starts %+lld cycles from its enabling write, beyond 8", eye,
             (long long)offset);
  state.start_cycle = uint64_t(int64_t(state.start_cycle) + offset);
}

const FrameConfig& Predictor::frame_config(int eye, int frame) {
  EyeState& state = eyes_[eye];
  auto found = state.configs.find(frame);
  if (found != state.configs.end()) return found->second;

  uint64_t rollover = rollover_cycle(eye, frame);
  // Frame 0 starts with the enabling write, so only later writes can be ambiguous
  uint32_t low = reg::eye(eye, 0), high = reg::eye(eye, 0xFC);
  uint64_t after = frame == 0 ? enable_write_[eye] : 0;
  if (written_near(low, high, rollover, after) || written_near(reg::kWMin, reg::kWMin, rollover, after))
    TB_ERROR(rollover, "predictor: eye %d register write within %lld cycles of the rollover of frame %d", eye,
             (long long)timing_margin, frame);
  return state.configs[frame] = sample_config(eye, rollover);
}

// -----------------------------------------------------------------------------
// Band issue and pose table
// -----------------------------------------------------------------------------
void Predictor::issue(int eye) {
  EyeState& state = eyes_[eye];
  int       frame = state.next_frame, band = state.next_band;
  uint64_t  cycle = issue_cycle(eye, frame, band);

  if (state.flip.pending && cycle >= state.flip.arm_cycle + state.flip.lead) {
    state.buffer       = state.flip.address;
    state.flip.pending = false;
  }
  state.band_buffer[{frame, band}] = state.buffer;

  // Newest entry aimed at this band or an earlier one, then retire them all
  for (const PoseEntry& entry : state.table)
    if (entry.band <= band) state.current = entry.hom;
  state.table.erase(std::remove_if(state.table.begin(), state.table.end(),
                                   [band](const PoseEntry& entry) { return entry.band <= band; }),
                    state.table.end());
  state.selected[{frame, band}] = state.current;

  if (++state.next_band == bands(eye)) {
    state.next_band = 0;
    ++state.next_frame;
  }
}

void Predictor::advance(int eye, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  if (!state.started) return;
  while (issue_cycle(eye, state.next_frame, state.next_band) < cycle) issue(eye);
}

bool Predictor::selected(int eye, int frame, int band, vgm::Homography* hom) const {
  auto found = eyes_[eye].selected.find({frame, band});
  if (found == eyes_[eye].selected.end()) return false;
  if (hom) *hom = found->second;
  return true;
}

void Predictor::on_pose(int eye, int band, uint16_t seq, const vgm::Homography& hom, uint64_t cycle) {
  EyeState& state = eyes_[eye];
  advance(eye, cycle);

  // An issue in this cycle goes first and does not see this transfer
  bool issuing      = state.started && issue_cycle(eye, state.next_frame, state.next_band) == cycle;
  int  issuing_band = state.next_band;
  if (issuing) issue(eye);

  int band_count = state.started ? bands(eye)
                                 : int((register_at(reg::eye(eye, reg::kActive), cycle) >> 16) & 0xFFF) /
                                       vgm::kBandLines;
  bool late     = (issuing && band == issuing_band) || band < state.next_band;
  bool stale    = state.has_last && !serial_newer(seq, state.last_seq);
  bool range    = band >= band_count;
  if (late || stale || range) {
    ++state.rejects;
    return;
  }
  if (state.table.size() >= 8) TB_ERROR(cycle, "predictor: pose taken by eye %d with a full table", eye);
  state.table.push_back({band, seq, hom});
  state.has_last = true;
  state.last_seq = seq;
}

// -----------------------------------------------------------------------------
// Expected pixels
// -----------------------------------------------------------------------------
const vgm::SrcImage& Predictor::image(uint64_t base, const FrameConfig& config) {
  auto key   = std::make_tuple(base, config.src_width, config.src_height, config.src_pitch);
  auto found = images_.find(key);
  if (found != images_.end()) return found->second;

  size_t bytes = size_t(64) * size_t(config.src_pitch) * size_t((config.src_height + 3) / 4);
  std::vector<uint8_t> buffer(bytes);
  for (size_t i = 0; i < bytes; ++i) buffer[i] = env_.memory.read8(base + i);
  return images_[key] =
             vgm::untile_image(buffer.data(), bytes, config.src_width, config.src_height, uint32_t(config.src_pitch));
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

  const FrameConfig& config = frame_config(eye, frame);
  int                band   = line / vgm::kBandLines;
  vgm::Homography    hom    = vgm::Homography::identity();
  if (!selected(eye, frame, band, &hom))
    TB_ERROR(env_.cycle(), "predictor: eye %d line %d of frame %d arrived before its band issued", eye, line, frame);
  uint64_t base = state.band_buffer.count({frame, band}) ? state.band_buffer[{frame, band}] : 0;

  vgm::WarpConfig warp;
  warp.h_active     = config.h_active;
  warp.v_active     = config.v_active;
  warp.w_min        = config.w_min;
  warp.border_mode  = config.border_mode;
  warp.border_rgb30 = config.border_rgb30;
  state.line_pixels = vgm::warp_line(image(base, config), mesh(config), hom, line, warp);
  state.cached_line = {frame, line};
  return state.line_pixels;
}

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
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
  if (user.epoch != 0) TB_ERROR(cycle, "stream %d: line %d epoch %d, expected 0 with no COMMIT", eye, line, user.epoch);

  const FrameConfig& config = frame_config(eye, frame);
  int width = config.h_active / 4;
  if (user.bpp10 != config.bpp10)
    TB_ERROR(cycle, "stream %d: frame %d line %d bpp10 %d, expected %d", eye, frame, line, user.bpp10, config.bpp10);
  uint32_t tuser = vgm::chunk_user(line, slice, user.copy_above, config.bpp10, 0).pack();
  if (chunk.tuser != tuser)
    TB_ERROR(cycle, "stream %d: frame %d line %d slice %d TUSER 0x%06x, expected 0x%06x", eye, frame, line, slice,
             chunk.tuser, tuser);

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
    if (slice == 3 && chunk.last_cycle > slot) state.stats.max_latency = std::max(state.stats.max_latency, chunk.last_cycle - slot);
  }

  if (chunk.bytes == expected) {
    ++state.stats.matched;
  } else {
    ++state.stats.mismatched;
    size_t at = 0;
    while (at < chunk.bytes.size() && at < expected.size() && chunk.bytes[at] == expected[at]) ++at;
    int got  = at < chunk.bytes.size() ? chunk.bytes[at] : -1;
    int want = at < expected.size() ? expected[at] : -1;

    // Decode both against the same above line to size the pixel error
    int worst = -1, worst_x = -1;
    if (framed && !user.copy_above) {
      vgm::SliceDecoder other = probe;
      std::vector<uint32_t> got_pixels  = probe.decode_chunk(chunk.bytes.data(), chunk.bytes.size(), first);
      std::vector<uint32_t> want_pixels = other.decode_chunk(expected.data(), expected.size(), first);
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
             "stream %d: frame %d line %d slice %d%s differs from the model at byte %zu (0x%02x, expected 0x%02x), "
             "decoded pixels differ by up to %d LSB at slice x %d",
             eye, frame, line, slice, user.copy_above ? " (copy-above)" : "", at, got, want, worst, worst_x);
  }

  // The model decoder on the design's stream must land on the encoder's reconstruction
  if (framed) {
    decoder.decode_chunk(chunk.bytes.data(), chunk.bytes.size(), first);
    ++state.stats.decode_checks;
    if (decoder.recon() != encoder.recon() || decoder.has_above() != encoder.has_above()) {
      ++state.stats.decode_mismatches;
      TB_ERROR_QUIET(cycle, state.stats.decode_mismatches > 4, "stream %d: frame %d line %d slice %d decodes to a reconstruction other than the model's", eye,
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
      TB_INFO("eye %d frame %d complete at cycle %llu, %s, model CRC-32 0x%08x", eye, frame,
              (unsigned long long)chunk.last_cycle, config.bpp10 ? "10 bpp" : "8 bpp", state.stats.last_frame_crc);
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
            "%llu decoder checks, %llu pose rejects predicted, slot to last chunk %llu cycles",
            eye, stats.frames_done, (unsigned long long)stats.chunks, (unsigned long long)stats.matched,
            (unsigned long long)stats.mismatched, (unsigned long long)stats.copy_above_lines,
            (unsigned long long)stats.decode_checks, (unsigned long long)state.rejects,
            (unsigned long long)stats.max_latency);
    if (stats.frames_done < frames_expected)
      TB_ERROR(env_.cycle(), "eye %d: %d complete frames on the stream, expected %d", eye, stats.frames_done,
               frames_expected);
    if (stats.chunks == 0) TB_ERROR(env_.cycle(), "eye %d: no chunk received", eye);
  }
}

}  // namespace tb
