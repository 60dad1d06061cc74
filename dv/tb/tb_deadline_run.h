// =============================================================================
// tb_deadline_run.h : scaled full-size raster run with flips
// =============================================================================
#pragma once

#include <algorithm>
#include <cmath>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "tb_bench.h"

namespace tb {

// -----------------------------------------------------------------------------
// Head motion and buffers
// -----------------------------------------------------------------------------
// The warp angle follows a triangle wave between three quarters of
// max_degrees and max_degrees, turning by per_band from one band to the next.
// It is a function of the band index alone, so a pose sent early for a flip
// band is the one the band would get in its own window.
struct HeadMotion {
  double max_degrees = 20.0;
  double per_band    = 0.0;
  double sign        = 1.0;
  double phase       = 0.0;

  double degrees(int bands, int frame, int band) const {
    double low = 0.75 * max_degrees, span = max_degrees - low;
    if (per_band <= 0.0 || span <= 0.0) return sign * max_degrees;
    double travel = std::fmod(phase + per_band * double(frame * bands + band), 2.0 * span);
    return sign * (travel < span ? max_degrees - travel : low + travel - span);
  }
};

struct EyeBuffers {
  uint64_t base[2]   = {};
  double   render[2] = {};  // render pose of the buffer, subtracted from the head angle
  int      count     = 1;
  std::map<std::pair<int, int>, int> flip_at;  // flip band to buffer index

  int buffer_of(int frame, int band) const {
    int index = 0;
    for (const auto& [at, buffer] : flip_at)
      if (at <= std::make_pair(frame, band)) index = buffer;
    return index;
  }
};

inline std::string line_ranges(const std::vector<std::pair<int, int>>& lines) {
  std::string text;
  for (size_t i = 0; i < lines.size();) {
    size_t j = i;
    while (j + 1 < lines.size() && lines[j + 1].first == lines[i].first && lines[j + 1].second == lines[j].second + 1)
      ++j;
    text += " " + std::to_string(lines[i].first) + ":" + std::to_string(lines[i].second);
    if (j > i) text += "-" + std::to_string(lines[j].second);
    i = j + 1;
  }
  return text.empty() ? " none" : text;
}

// -----------------------------------------------------------------------------
// Scaled raster run
// -----------------------------------------------------------------------------
struct DeadlineRun {
  Bench&      bench;
  Env&        env;
  Predictor&  predictor;
  int         frames    = 1;
  uint32_t    lookahead = 3;
  HeadMotion  motion[2];
  EyeBuffers  buffers[2];
  vgm::Mesh   mesh[2];
  uint64_t    irq_first = 0;
  std::vector<std::tuple<int, int, int>> flips;  // eye, frame, band
  struct FlipPose {
    uint64_t    cycle;
    int         eye, frame, band;
    uint64_t    armed;
    PoseXferPtr sent;
  };
  std::vector<FlipPose> flip_poses, flip_sent;

  explicit DeadlineRun(Bench& owner)
      : bench(owner), env(owner.env), predictor(owner.predictor) {
    const CaseFile& cases = bench.context.cases;
    frames    = int(cases.number("frames", 1));
    lookahead = uint32_t(cases.number("lookahead", 3));
    for (int eye = 0; eye < 2; ++eye) {
      motion[eye].max_degrees = cases.real("max_degrees", 20.0);
      motion[eye].per_band    = cases.real("degrees_per_band", 0.0);
      motion[eye].sign        = eye ? -1.0 : 1.0;
      motion[eye].phase       = cases.real("motion_phase" + std::to_string(eye), 0.0);
    }
    predictor.allow_copy_above = true;  // misses are counted against zero at the end
    bench.irq_allowed          = true;
    env.axi.single_fill_per_tile = true;
  }

  vgm::Homography pose(int eye, int frame, int band) const {
    const EyeSetup& setup = bench.setup[eye];
    double angle = motion[eye].degrees(predictor.bands(eye), frame, band) -
                   buffers[eye].render[buffers[eye].buffer_of(frame, band)];
    return vgm::rotation_homography(angle, setup.src_width / 2.0, setup.src_height / 2.0);
  }

  void load() {
    const CaseFile& cases  = bench.context.cases;
    double          spread = cases.real("buffer_degrees", 2.0);
    for (int eye = 0; eye < 2; ++eye) {
      std::string suffix = std::to_string(eye);
      mesh[eye] = load_mesh(bench.context, bench.setup[eye], bench.setup[eye].mesh_base, bench.setup[eye].mesh);
      std::vector<std::string> contents = {cases.text("content_a" + suffix, "zoneplate"),
                                           cases.text("content_b" + suffix, "ramp")};
      buffers[eye].count = cases.list("flip_band" + suffix).size() == 3 ? 2 : 1;
      for (int k = 0; k < buffers[eye].count; ++k) {
        EyeSetup buffer      = bench.setup[eye];
        buffer.buffer_base   = bench.setup[eye].buffer_base + 0x2000000ull * uint64_t(k);
        buffer.content       = contents[size_t(k)];
        buffers[eye].base[k] = buffer.buffer_base;
        buffers[eye].render[k] = k ? spread * motion[eye].sign : 0.0;
        load_content(bench.context, buffer);
      }
    }
  }

  // LOOKAHEAD joins the enabling commit, so the first frame already uses it
  void start() {
    for (int eye = 0; eye < 2; ++eye) program_eye(env, predictor, eye, bench.setup[eye]);
    env.write(reg::kIrqEnable, 0x3);
    for (int eye = 0; eye < 2; ++eye) {
      env.write(reg::eye(eye, reg::kLookahead), lookahead);
      enable_eye(env, predictor, eye, bench.setup[eye]);
      env.run(uint64_t(bench.context.cases.number("stagger", 1000)));
    }
    env.monitors.push_back([this](const TopPins& pins, const CycleInfo& info) {
      if (pins.axil.irq && irq_first == 0) irq_first = info.cycle;
      if (!flip_poses.empty()) send_flip_poses(info.cycle);
    });

    std::vector<vgm::Homography> first[2];
    for (int eye = 0; eye < 2; ++eye)
      for (int band = 0; band < 9; ++band) first[eye].push_back(pose(eye, 0, band));
    calibrate(env, predictor, {0, 1}, first, bench.seq);
  }

  // Arms the eye's flip so that its flip band is the case file's, and sends
  // the new buffer's first pose at once, as the pose source must
  void schedule_flips() {
    const CaseFile& cases = bench.context.cases;
    struct Arm {
      uint64_t cycle;
      int      eye, frame, band;
    };
    std::vector<Arm> arms;
    for (int eye = 0; eye < 2; ++eye) {
      // Frame, band and the cycles before the last arming that still gives that band
      std::vector<double> at = cases.list("flip_band" + std::to_string(eye));
      if (at.size() != 3) continue;
      int      frame = int(at[0]), band = int(at[1]);
      uint64_t lead  = bench.setup[eye].flip_lead;
      uint64_t issue = predictor.issue_cycle(eye, frame, band);
      uint64_t prior = band ? predictor.issue_cycle(eye, frame, band - 1) : predictor.rollover_cycle(eye, frame);
      uint64_t early = std::min(uint64_t(at[2]), issue - prior - 1);
      arms.push_back({issue - lead - early, eye, frame, band});
    }
    std::sort(arms.begin(), arms.end(), [](const Arm& a, const Arm& b) { return a.cycle < b.cycle; });

    for (const Arm& arm : arms) {
      if (!env.run_until([&] { return env.cycle() >= arm.cycle; }, bench.frame_cycles(arm.eye) * 3, "flip time"))
        return;
      EyeBuffers& eye_buffers = buffers[arm.eye];
      uint64_t    address     = eye_buffers.base[1];
      env.write(reg::eye(arm.eye, reg::kBufBaseLo), uint32_t(address));
      AxiLiteOpPtr op;
      env.write(reg::eye(arm.eye, reg::kBufBaseHi), uint32_t(address >> 32), 0, &op);
      if (env.aborted()) return;
      auto     target = predictor.flip_band(arm.eye, op->accept_cycle);
      uint32_t status = env.read(reg::eye(arm.eye, reg::kFlipStatus));
      TB_INFO("deadline: eye %d armed at %llu, flip band %d of frame %d, FLIP_STATUS 0x%03x", arm.eye,
              (unsigned long long)op->accept_cycle, target.second, target.first, status);
      if (target != std::make_pair(arm.frame, arm.band))
        TB_ERROR(env.cycle(), "deadline: eye %d flip band %d of frame %d, the case asks for band %d of frame %d",
                 arm.eye, target.second, target.first, arm.band, arm.frame);
      if ((status & 0xFF) != uint32_t(target.second) || !(status & 0x100))
        TB_ERROR(env.cycle(), "deadline: eye %d FLIP_STATUS 0x%03x, expected band %d with FLIP_PENDING", arm.eye,
                 status, target.second);
      eye_buffers.flip_at[target] = 1;
      flips.push_back({arm.eye, target.first, target.second});

      // A pose for a band of the next frame is taken only after the rollover.
      // It is queued then, because the pose queue is sent in order.
      int      eye  = arm.eye;
      uint64_t when = env.cycle();
      predictor.advance(eye, when);
      if (predictor.next_band(eye).first < target.first) when = predictor.rollover_cycle(eye, target.first) + 1;
      // A slower pose source, given as the lines it leaves before the band's first slot
      int64_t late_lines = cases.number("flip_pose_lines" + std::to_string(eye), -1);
      if (late_lines >= 0)
        when = std::max(when, predictor.slot_cycle(eye, target.first, target.second * vgm::kBandLines) -
                                  uint64_t(late_lines) * uint64_t(bench.setup[eye].h_total));
      flip_poses.push_back({when, eye, target.first, target.second, op->accept_cycle, nullptr});
    }
  }

  void send_flip_poses(uint64_t cycle) {
    for (auto it = flip_poses.begin(); it != flip_poses.end();) {
      if (it->cycle > cycle) {
        ++it;
        continue;
      }
      it->sent =
          env.pose.queue(make_pose(it->eye, it->band, ++bench.seq[it->eye], pose(it->eye, it->frame, it->band), cycle));
      flip_sent.push_back(*it);
      it = flip_poses.erase(it);
    }
  }

  // Misses, MISSED_LINES and the line-missed interrupt against zero
  void check(const char* name) {
    predictor.final_checks(frames);
    bench.check_counters({0, 1});
    bench.check_integrity({0, 1});
    if (env.aborted()) return;

    uint32_t status = env.read(reg::kIrqStatus);
    uint64_t first_slot = ~0ull;
    for (int eye = 0; eye < 2; ++eye) {
      const PredictorStats& stats = predictor.stats(eye);
      uint32_t counted = env.read(reg::eye(eye, reg::kMissedLines));
      uint64_t lines   = stats.chunks / 4;
      int      bands   = predictor.bands(eye);

      // Where the misses are
      std::vector<int> per_band(size_t(bands), 0);
      int cold = 0, after_rollover = 0, flip_start = 0;
      for (const auto& [frame, line] : stats.copy_above) {
        first_slot = std::min(first_slot, predictor.slot_cycle(eye, frame, line));
        ++per_band[size_t(line / vgm::kBandLines)];
        if (line < vgm::kBandLines) ++(frame == 0 ? cold : after_rollover);
        for (const auto& [flip_eye, flip_frame, flip_band] : flips)
          if (flip_eye == eye && flip_frame == frame && line >= flip_band * vgm::kBandLines &&
              line <= flip_band * vgm::kBandLines + int(lookahead))
            ++flip_start;
      }
      std::string bands_text;
      for (int count : per_band) bands_text += " " + std::to_string(count);
      std::string first = stats.copy_above.empty()
                              ? "none"
                              : std::to_string(stats.copy_above.front().first) + ":" +
                                    std::to_string(stats.copy_above.front().second);
      TB_INFO("%s eye %d: %llu of %llu lines missed, MISSED_LINES %u, first missed line (frame:line) %s", name, eye,
              (unsigned long long)stats.copy_above_lines, (unsigned long long)lines, counted, first.c_str());
      TB_INFO("%s eye %d: missed lines (frame:line)%s", name, eye, line_ranges(stats.copy_above).c_str());
      TB_INFO("%s eye %d: misses per band over all frames:%s", name, eye, bands_text.c_str());
      TB_INFO("%s eye %d: %d in band 0 after the raster start, %d in band 0 after a rollover, %d in the first %u "
              "lines of a flip band",
              name, eye, cold, after_rollover, flip_start, lookahead + 1);

      if (stats.copy_above_lines != 0)
        TB_ERROR(env.cycle(), "%s: eye %d missed %llu lines, the requirement is none", name, eye,
                 (unsigned long long)stats.copy_above_lines);
      if (counted != stats.copy_above_lines)
        TB_ERROR(env.cycle(), "%s: eye %d MISSED_LINES %u, copy-above lines on the stream %llu", name, eye, counted,
                 (unsigned long long)stats.copy_above_lines);
      if (bool(status & (1u << eye)) != (stats.copy_above_lines > 0))
        TB_ERROR(env.cycle(), "%s: IRQ_STATUS 0x%03x, eye %d line-missed bit expected %d", name, status, eye,
                 stats.copy_above_lines > 0);
      TB_INFO("%s eye %d: %llu fills, %llu of them of a tile already being filled", name, eye,
              (unsigned long long)env.axi.stats().fills[eye], (unsigned long long)env.axi.stats().repeated_fills[eye]);
    }

    // Warm-up time the flip prefetch had from the new buffer's first pose
    for (const FlipPose& flip : flip_sent) {
      if (!flip.sent->done) {
        TB_ERROR(env.cycle(), "%s: eye %d pose for flip band %d was never taken", name, flip.eye, flip.band);
        continue;
      }
      uint64_t slot = predictor.slot_cycle(flip.eye, flip.frame, flip.band * vgm::kBandLines);
      TB_INFO("%s eye %d: flip band %d of frame %d, first pose taken %llu cycles after arming, %.1f lines before "
              "the band's first slot",
              name, flip.eye, flip.band, flip.frame, (unsigned long long)(flip.sent->accept_cycle - flip.armed),
              double(slot - flip.sent->accept_cycle) / double(bench.setup[flip.eye].h_total));
    }

    // IRQ_ENABLE holds both line-missed bits and nothing else
    TB_INFO("%s: first missed slot %llu, irq first high at %llu", name,
            first_slot == ~0ull ? 0ull : (unsigned long long)first_slot, (unsigned long long)irq_first);
    if (first_slot == ~0ull && irq_first != 0)
      TB_ERROR(env.cycle(), "%s: irq rose at %llu with no line missed", name, (unsigned long long)irq_first);
    if (first_slot != ~0ull && (irq_first < first_slot || irq_first > first_slot + 16))
      TB_ERROR(env.cycle(), "%s: irq first high at %llu, the first missed slot is %llu", name,
               (unsigned long long)irq_first, (unsigned long long)first_slot);
    bench.report_memory();
  }
};

}  // namespace tb
