// =============================================================================
// tb_tests_pitch.cpp : source pitch change at a frame rollover
// =============================================================================
#include <map>
#include <set>
#include <string>

#include "tb_bench.h"

namespace tb {

// -----------------------------------------------------------------------------
// Pitch committed for the next frame, band 0 warmed under the new pitch
// -----------------------------------------------------------------------------
// A commit taken at eye 0's rollover into frame 1 widens SRC_PITCH. Lines 0 to
// 2 of frame 1 are traced in the blanking, after the rollover and before band
// 0 issues, so every tile they read must be fetched at its address under the
// new pitch within that window. The content is laid out with the wider pitch,
// so both frames read written memory, and the stream is compared with the
// model for both frames.
TB_TEST(pitch_rollover) {
  Bench      bench(context);
  Env&       env       = bench.env;
  Predictor& predictor = bench.predictor;
  const int  frames    = 2;
  const int  warm_lines = int(context.cases.number("warm_lines", 3));
  const int  old_pitch = bench.setup[0].src_pitch;
  const int  new_pitch = int(context.cases.number("src_pitch_next", 256));

  reset_block(env, predictor);
  EyeSetup wide  = bench.setup[0];
  wide.src_pitch = new_pitch;
  load_content(context, wide);
  vgm::Mesh mesh = load_mesh(context, bench.setup[0], bench.setup[0].mesh_base, bench.setup[0].mesh);

  // Fill requests of eye 0 by line address, each with its cycles
  std::map<uint64_t, std::vector<uint64_t>> fills;
  env.monitors.push_back([&](const TopPins& pins, const CycleInfo& info) {
    const AxiReadPins& axi = pins.axi;
    if (axi.arvalid && axi.arready && (axi.arid & (kIdMesh | kIdEye)) == 0) fills[axi.araddr >> 6].push_back(info.cycle);
  });

  run_eye0_with_commit(bench, frames, reg::eye(0, reg::kSrcPitch), uint32_t(new_pitch));
  if (env.aborted()) return;

  const FrameConfig& first  = predictor.frame_config(0, 0);
  const FrameConfig& second = predictor.frame_config(0, 1);
  if (first.src_pitch != old_pitch || second.src_pitch != new_pitch) {
    TB_ERROR(env.cycle(), "pitch_rollover: frames 0 and 1 took pitches %d and %d, the test needs %d and %d",
             first.src_pitch, second.src_pitch, old_pitch, new_pitch);
    return;
  }

  // Tiles of the first lines of frame 1 under the new pitch, from the model's
  // coordinates and the clamp of the sampling rules
  uint64_t base = 0;
  if (!predictor.band_buffer(0, 1, 0, &base)) {
    TB_ERROR(env.cycle(), "pitch_rollover: band 0 of frame 1 never issued");
    return;
  }
  std::set<uint64_t> tiles;
  int                lower_rows = 0;
  for (int line = 0; line < warm_lines; ++line) {
    vgm::LineHomography hom;
    if (!predictor.line_homography(0, 1, line, &hom)) {
      TB_ERROR(env.cycle(), "pitch_rollover: no homography for line %d of frame 1", line);
      return;
    }
    for (int x = 0; x < second.h_active; ++x) {
      for (int channel = vgm::kRed; channel <= vgm::kBlue; ++channel) {
        vgm::Coord coord = vgm::warp_coord(mesh, hom, x, line, channel, second.w_min);
        if (!coord.valid) continue;
        for (int dy = 0; dy < 2; ++dy) {
          for (int dx = 0; dx < 2; ++dx) {
            int tx = std::min(second.src_width - 1, std::max(0, (coord.cu >> 8) + dx)) >> 2;
            int ty = std::min(second.src_height - 1, std::max(0, (coord.cv >> 8) + dy)) >> 2;
            uint64_t address = (base >> 6) + uint64_t(ty) * uint64_t(new_pitch) + uint64_t(tx);
            if (tiles.insert(address).second && ty > 0) ++lower_rows;
          }
        }
      }
    }
  }

  // Each must have been fetched after the rollover and before band 0 issued
  uint64_t rollover = predictor.rollover_cycle(0, 1);
  uint64_t issue    = predictor.issue_cycle(0, 1, 0);
  int      warmed   = 0;
  int      cold     = 0;
  for (uint64_t address : tiles) {
    bool early = false;
    auto found = fills.find(address);
    if (found != fills.end())
      for (uint64_t cycle : found->second) early |= cycle >= rollover && cycle < issue;
    if (early) {
      ++warmed;
    } else if (++cold <= 5) {
      TB_INFO("pitch_rollover: tile at line address 0x%llx not fetched between the rollover and band 0",
              (unsigned long long)address);
    }
  }
  TB_INFO("pitch_rollover: pitch %d then %d, lines 0 to %d of frame 1 read %zu tiles (%d below tile row 0), %d "
          "fetched in the %llu cycles from the rollover at %llu to band 0",
          old_pitch, new_pitch, warm_lines - 1, tiles.size(), lower_rows, warmed,
          (unsigned long long)(issue - rollover), (unsigned long long)rollover);
  if (lower_rows == 0)
    TB_ERROR(env.cycle(), "pitch_rollover: the first lines read tile row 0 alone, where both pitches agree");
  if (size_t(warmed) != tiles.size())
    TB_ERROR(env.cycle(), "pitch_rollover: %zu of %zu tiles of the first lines of frame 1 were not prefetched under "
             "the new pitch", tiles.size() - size_t(warmed), tiles.size());
  bench.report_memory();
}

}  // namespace tb
