// =============================================================================
// tb_prefetch_ref_stimulus.h : trace, flip and pixel-path stimulus
// =============================================================================
#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <vector>

#include "tb_prefetch_ref.h"

// -----------------------------------------------------------------------------
// Stimulus: pixel path, lookahead and flip traces
// -----------------------------------------------------------------------------
class Stimulus {
 public:
  Stimulus(const Config& config, Rng& rng) : config_(config), rng_(rng) {
    segments_ = (config.h_active + config.segment_pixels - 1) / config.segment_pixels;
    restart_run(0);
  }

  // Everything starts over after a reset
  void restart_run(uint64_t cycle) {
    // Lines 0 to LOOKAHEAD are traced in the blanking before the first line
    origin_ = cycle + uint64_t(config_.lookahead + 1 + config_.blank_lines) * config_.line_cycles +
              rng_.below(config_.line_cycles);
    frame_base_ = long(rng_.below(kFrameTags));
    slot_ = -1;
    pair_index_ = 0;
    next_lookahead_ = 0;
    traced_frame_ = -1;
    first_after_reset_ = true;
    restart_first_line_ = rng_.chance(50);
    line_.clear();
    position_ = 0;
    presenting_ = false;
    last_start_flip_ = false;
    flip_ = Flip();
    flip_valid_ = false;
    effect_frame_ = -1;
    effect_band_ = -1;
    effect_traced_ = false;
    buffer_ = Buffer();
    buffer_.center_u = config_.src_width / 2.0;
    buffer_.center_v = config_.src_height / 2.0;
    random_state_.clear();
    watch_until_ = -1;
  }

  long total_lines() const { return long(config_.frames) * config_.v_active; }
  bool finished() const { return pixel_line() >= total_lines() + 1 && !presenting_; }

  // Drive the inputs of one cycle
  void drive(uint64_t cycle) {
    advance_pixel(cycle);
    advance_flip(cycle);
    advance_trace();
  }

  const PairTag& pair() const { return pair_; }
  int pair_x() const { return pair_x_; }
  bool trace_valid() const { return presenting_; }
  const TraceSegment& trace() const { return line_[position_]; }
  bool flip_valid() const { return flip_valid_; }
  int flip_band() const { return flip_.band; }

  void trace_accepted() {
    presenting_ = false;
    ++position_;
    if (position_ == line_.size()) {
      line_.clear();
      position_ = 0;
    }
  }

  long frame_of(long line) const { return line / config_.v_active; }
  int tag_of(long frame) const { return int((frame + frame_base_) % kFrameTags); }

 private:
  struct Buffer {
    double center_u = 0.0;
    double center_v = 0.0;
    double angle = 0.0;
  };

  struct Flip {
    bool     armed = false;
    int      band = 0;
    long     frame = 0;
    uint64_t pose_cycle = 0;
    uint64_t fall_cycle = 0;
    bool     tracing = false;
    bool     line_started = false;
    bool     restart = false;
    bool     replaced = false;
    uint64_t repose_cycle = 0;
    uint64_t replace_cycle = 0;
    Buffer   buffer;
  };

  // ---------------------------------------------------------------------------
  // Pixel path
  // ---------------------------------------------------------------------------
  long slot_of(uint64_t cycle) const {
    return cycle < origin_ ? -1 : long((cycle - origin_) / config_.line_cycles);
  }

  uint64_t slot_start(long slot) const { return origin_ + uint64_t(slot) * config_.line_cycles; }

  long slot_of_line(long line) const {
    return frame_of(line) * (config_.v_active + config_.blank_lines) + line % config_.v_active;
  }

  // Active line whose slot is now or next
  long pixel_line() const {
    if (slot_ < 0) return 0;
    const long period = config_.v_active + config_.blank_lines;
    const long frame = slot_ / period;
    const long within = slot_ % period;
    if (within >= config_.v_active) return (frame + 1) * config_.v_active;
    return frame * config_.v_active + within;
  }

  void advance_pixel(uint64_t cycle) {
    const long slot = slot_of(cycle);
    if (slot != slot_) {
      slot_ = slot;
      pair_index_ = 0;
    }
    pair_ = PairTag();
    const long period = config_.v_active + config_.blank_lines;
    if (slot_ < 0 || slot_ % period >= config_.v_active) return;
    const long line = pixel_line();
    if (line >= total_lines()) return;
    const int pairs = config_.h_active / 2;
    if (pair_index_ >= pairs || rng_.chance(config_.pair_gap)) return;
    pair_.valid = true;
    pair_.line = int(line % config_.v_active);
    pair_.frame_tag = tag_of(frame_of(line));
    pair_.last = pair_index_ == pairs - 1;
    pair_x_ = 2 * pair_index_;
    ++pair_index_;
  }

  // ---------------------------------------------------------------------------
  // Flip: arming, pose, replacement and band issue
  // ---------------------------------------------------------------------------
  void advance_flip(uint64_t cycle) {
    const long line = pixel_line();
    if (!flip_.armed) {
      // arm at most once per line slot, a few bands ahead of the pixel path
      if (slot_ >= 0 && cycle == slot_start(slot_) && line + 3 * kBandLines < total_lines() &&
          rng_.below(1000) < uint64_t(config_.flip_percent) &&
          (config_.flip_overlap || line > watch_until_)) {
        const long band_line = (line / kBandLines + 2) * kBandLines;
        flip_ = Flip();
        flip_.armed = true;
        flip_.frame = frame_of(band_line);
        flip_.band = int((band_line % config_.v_active) / kBandLines);
        schedule_flip(cycle);
        flip_.buffer.center_u = buffer_.center_u + signed_unit() * config_.flip_shift;
        flip_.buffer.center_v = buffer_.center_v + signed_unit() * config_.flip_shift;
        flip_.buffer.angle = buffer_.angle + signed_unit() * config_.flip_angle;
        flip_valid_ = true;
        ++flips_armed;
        event(cycle, "armed");
      }
      return;
    }

    // a newer pose restarts the flip trace
    if (flip_.tracing && cycle == flip_.repose_cycle) {
      flip_.buffer.angle += signed_unit() * 0.5;
      flip_.line_started = false;
      flip_.restart = true;
      ++flip_run_;
      ++flips_reposed;
      event(cycle, "new pose");
    }

    // a second arming replaces the flip with a later band
    if (cycle == flip_.replace_cycle && first_flip_line() + 2 * kBandLines < total_lines()) {
      const long band_line = first_flip_line() + kBandLines;
      flip_.frame = frame_of(band_line);
      flip_.band = int((band_line % config_.v_active) / kBandLines);
      flip_.tracing = false;
      flip_.replaced = true;
      ++flip_run_;
      schedule_flip(cycle);
      ++flips_replaced;
      event(cycle, "replaced");
    }

    if (!flip_.tracing && cycle >= flip_.pose_cycle) {
      flip_.tracing = true;
      event(cycle, "first pose");
      flip_.line_started = false;
      flip_.restart = true;
      ++flip_run_;
    }

    if (cycle >= flip_.fall_cycle) {
      flip_.armed = false;
      flip_.tracing = false;
      flip_valid_ = false;
      effect_frame_ = flip_.frame;
      effect_band_ = flip_.band;
      effect_traced_ = false;
      buffer_ = flip_.buffer;
      watch_until_ = first_flip_line() + kBandLines;
      ++flips_issued;
      event(cycle, "band issued");
    }
  }

  void schedule_flip(uint64_t cycle) {
    const uint64_t issue = slot_start(slot_of_line(first_flip_line())) - config_.job_lead;
    flip_.pose_cycle = cycle + rng_.below(2 * config_.line_cycles);
    flip_.fall_cycle = std::max(issue, flip_.pose_cycle + 1);
    if (config_.flip_drop && rng_.chance(config_.flip_drop)) {
      flip_.fall_cycle = flip_.pose_cycle + 1 + rng_.below(config_.line_cycles);
    }
    flip_.repose_cycle = 0;
    if (rng_.chance(config_.flip_repose)) {
      flip_.repose_cycle = flip_.pose_cycle + 1 + rng_.below(flip_.fall_cycle - flip_.pose_cycle);
    }
    flip_.replace_cycle = 0;
    if (!flip_.replaced && rng_.chance(config_.flip_replace)) {
      flip_.replace_cycle = cycle + 1 + rng_.below(flip_.fall_cycle - cycle);
    }
  }

  void event(uint64_t cycle, const char* what) {
    std::printf("flip %s cycle %llu band %d frame_tag %d, pixel path on line %ld\n", what,
                (unsigned long long)cycle, flip_.band, tag_of(flip_.frame),
                pixel_line() % config_.v_active);
  }

  long first_flip_line() const { return flip_.frame * config_.v_active + flip_.band * kBandLines; }

  // ---------------------------------------------------------------------------
  // Trace lines
  // ---------------------------------------------------------------------------
  // Lines are never interleaved. When a lookahead line and the flip line
  // both wait, they start in turn.
  void advance_trace() {
    if (presenting_) return;
    if (!line_.empty() && line_[position_].flip &&
        !(flip_.armed && flip_.tracing && line_run_ == flip_run_)) {
      line_.clear();
      position_ = 0;
      ++flip_lines_dropped;
    }
    if (line_.empty()) choose_line();
    if (line_.empty()) return;

    // the first cycle after a reset always offers a segment
    if (first_offer_ || rng_.chance(config_.trace_valid)) {
      presenting_ = true;
      first_offer_ = false;
    }
  }

  // Skips the lines the pixel path has passed, and tells whether the next
  // lookahead line may be traced now
  bool lookahead_ready() {
    const long pixel = pixel_line();
    if (!config_.trace_behind && next_lookahead_ < pixel) {
      lines_passed += std::max(0L, std::min(pixel, total_lines()) - next_lookahead_);
      next_lookahead_ = pixel;
    }
    const long line = next_lookahead_;
    const bool held = flip_.armed && line >= first_flip_line() &&
                      line < first_flip_line() + kBandLines;
    return line < total_lines() && line <= pixel + config_.lookahead && !held;
  }

  // The flip run traces the flip band's first line once
  bool flip_ready() const {
    return flip_.armed && flip_.tracing && !flip_.line_started &&
           first_flip_line() - pixel_line() < 64;
  }

  void choose_line() {
    const bool lookahead = lookahead_ready();
    const bool flip = flip_ready();
    if (lookahead && flip) ++both_waiting;
    if (flip && (!lookahead || !last_start_flip_)) {
      build_line(first_flip_line(), true, flip_.restart, flip_.buffer);
      line_run_ = flip_run_;
      flip_.restart = false;
      flip_.line_started = true;
      last_start_flip_ = true;
      return;
    }
    if (lookahead) {
      build_lookahead(next_lookahead_);
      ++next_lookahead_;
      last_start_flip_ = false;
    }
  }

  void build_lookahead(long line) {
    const long frame = frame_of(line);
    const int band = int((line % config_.v_active) / kBandLines);
    bool restart = false;
    if (first_after_reset_) {
      restart = restart_first_line_;
      first_after_reset_ = false;
    }
    if (frame != traced_frame_) {
      traced_frame_ = frame;
      if (band == 0) restart = true;
    }
    if (frame == effect_frame_ && band == effect_band_ && !effect_traced_) {
      effect_traced_ = true;
      restart = true;
    }
    if (config_.restart_percent && rng_.chance(config_.restart_percent)) restart = true;
    build_line(line, false, restart, buffer_);
  }

  void build_line(long line, bool flip, bool restart, const Buffer& buffer) {
    line_.clear();
    position_ = 0;
    int count = segments_;
    if (config_.shape_percent && rng_.chance(config_.shape_percent)) {
      count = 1 + int(rng_.below(std::min(segments_, 270)));
    }

    // A restart flag on a later segment voids the rest of the line only, and
    // the segments after it may carry the flag or not.
    const int restart_from = !restart ? count : rng_.chance(30) ? int(rng_.below(count)) : 0;

    const int within = int(line % config_.v_active);
    for (int segment = 0; segment < count; ++segment) {
      TraceSegment seg;
      seg.frame_tag = tag_of(frame_of(line));
      seg.flip = flip;
      seg.restart = segment == restart_from || (segment > restart_from && rng_.chance(50));
      seg.line = within;
      seg.segment = segment;
      seg.last = segment == count - 1;
      if (config_.mode == "random") random_ranges(seg, segment);
      else geometry_ranges(seg, segment, line, buffer, flip);
      line_.push_back(seg);
    }
  }

  // Rotation about the buffer centre, scaled to the source, with chromatic
  // offsets that grow towards the edges
  void geometry_ranges(TraceSegment& seg, int segment, long line, const Buffer& buffer,
                       bool flip) {
    const long frame = frame_of(line);
    const int within = int(line % config_.v_active);
    const int band = within / kBandLines;
    const double band_angle = angle_of(frame, band) + buffer.angle;
    double previous = band_angle;
    const bool fresh_band = band == 0 || flip || (frame == effect_frame_ && band == effect_band_);
    if (!fresh_band) previous = angle_of(frame, band - 1) + buffer.angle;
    const double step = double(within % kBandLines + 1) / kBandLines;
    const double angle = (previous + (band_angle - previous) * step) * M_PI / 180.0;

    const double scale = double(config_.src_width) / config_.h_active;
    const double half = config_.h_active / 2.0;
    const double y = config_.first_line + within - 1080.0;
    const int tiles_x = (config_.src_width + 3) / 4;
    const int tiles_y = (config_.src_height + 3) / 4;
    const int x0 = segment * config_.segment_pixels;
    const int x1 = std::min(x0 + config_.segment_pixels, config_.h_active);

    for (int k = 0; k < kChannels; ++k) {
      const double radial = 1.0 + (k - 1) * (config_.chroma / 2.0) / (scale * half);
      int lo_x = 1 << 20, lo_y = 1 << 20, hi_x = -(1 << 20), hi_y = -(1 << 20);
      for (int x : {x0, x1}) {
        const double dx = x - half;
        const double across = std::cos(angle) * dx - std::sin(angle) * y;
        const double down = std::sin(angle) * dx + std::cos(angle) * y;
        const double u = buffer.center_u + radial * scale * across;
        const double v = buffer.center_v + radial * scale * down;
        const long fu = long(std::floor(u));
        const long fv = long(std::floor(v));
        lo_x = std::min<long>(lo_x, floor_div(fu - 1, 4));
        hi_x = std::max<long>(hi_x, floor_div(fu + 2, 4));
        lo_y = std::min<long>(lo_y, floor_div(fv - 1, 4));
        hi_y = std::max<long>(hi_y, floor_div(fv + 2, 4));
      }
      if (rng_.chance(config_.widen_percent)) {
        switch (rng_.below(4)) {
          case 0: --lo_x; break;
          case 1: ++hi_x; break;
          case 2: --lo_y; break;
          default: ++hi_y; break;
        }
      }
      const bool outside = hi_x < 0 || hi_y < 0 || lo_x >= tiles_x || lo_y >= tiles_y;
      if (outside || rng_.chance(config_.chan_drop)) {
        junk_range(seg.range[k]);
        continue;
      }
      seg.chan_valid |= 1 << k;
      seg.range[k].lo_x = std::max(lo_x, 0);
      seg.range[k].lo_y = std::max(lo_y, 0);
      seg.range[k].hi_x = std::min(hi_x, tiles_x - 1);
      seg.range[k].hi_y = std::min(hi_y, tiles_y - 1);
    }
  }

  // Rectangles drifting by segment index, for shapes the geometry never makes
  void random_ranges(TraceSegment& seg, int segment) {
    const int tiles_x = (config_.src_width + 3) / 4;
    const int tiles_y = (config_.src_height + 3) / 4;
    for (int k = 0; k < kChannels; ++k) {
      Rect& state = random_state_[segment * kChannels + k];
      if (state.hi_x == 0 || rng_.chance(3)) {
        state.lo_x = int(rng_.below(tiles_x - 8));
        state.lo_y = int(rng_.below(tiles_y - 8));
        state.hi_x = state.lo_x + int(rng_.below(6));
        state.hi_y = state.lo_y + int(rng_.below(4));
      } else {
        const int move_x = int(rng_.below(3)) - 1;
        const int move_y = rng_.chance(30) ? 1 : 0;
        state.lo_x = std::clamp(state.lo_x + move_x, 0, tiles_x - 8);
        state.lo_y = std::clamp(state.lo_y + move_y, 0, tiles_y - 8);
        state.hi_x = std::clamp(state.lo_x + int(rng_.below(6)), state.lo_x, tiles_x - 1);
        state.hi_y = std::clamp(state.lo_y + int(rng_.below(4)), state.lo_y, tiles_y - 1);
      }
      if (rng_.chance(config_.chan_drop)) {
        junk_range(seg.range[k]);
        continue;
      }
      seg.chan_valid |= 1 << k;
      seg.range[k] = state;
    }
  }

  // An invalid channel's range bits are noise and must be ignored
  void junk_range(Rect& range) {
    range.lo_x = int(rng_.below(1024));
    range.lo_y = int(rng_.below(1024));
    range.hi_x = int(rng_.below(1024));
    range.hi_y = int(rng_.below(1024));
  }

  double angle_of(long frame, int band) {
    const long key = frame * 256 + band;
    auto found = angles_.find(key);
    if (found != angles_.end()) return found->second;
    double angle;
    if (band == 0) {
      angle = config_.angle_min + (config_.angle_max - config_.angle_min) * unit();
    } else {
      angle = angle_of(frame, band - 1) + signed_unit() * config_.drift;
      angle = std::clamp(angle, config_.angle_min, config_.angle_max);
    }
    angles_[key] = angle;
    return angle;
  }

  static long floor_div(long value, long divisor) {
    return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
  }

  double unit() { return double(rng_.below(1u << 20)) / double(1u << 20); }
  double signed_unit() { return 2.0 * unit() - 1.0; }

  const Config& config_;
  Rng& rng_;
  int segments_ = 0;

  // pixel path
  uint64_t origin_ = 0;
  long frame_base_ = 0;
  long slot_ = -1;
  int pair_index_ = 0;
  PairTag pair_;
  int pair_x_ = 0;

  // trace
  long next_lookahead_ = 0;
  long traced_frame_ = -1;
  bool first_after_reset_ = true;
  bool restart_first_line_ = true;
  bool first_offer_ = true;
  std::vector<TraceSegment> line_;
  size_t position_ = 0;
  bool presenting_ = false;
  long flip_run_ = 0;
  long line_run_ = -1;  // flip run of the flip line in progress
  bool last_start_flip_ = false;
  std::map<long, double> angles_;
  std::map<int, Rect> random_state_;

  // flip
  Flip flip_;
  bool flip_valid_ = false;
  long effect_frame_ = -1;
  int effect_band_ = -1;
  bool effect_traced_ = false;
  long watch_until_ = -1;
  Buffer buffer_;

 public:
  void offer_after_reset() { first_offer_ = true; }

  long flips_armed = 0;
  long flips_reposed = 0;
  long flips_replaced = 0;
  long flips_issued = 0;
  long both_waiting = 0;  // line starts with both traces waiting
  long flip_lines_dropped = 0;
  long lines_passed = 0;  // lookahead lines the pixel path reached before they were traced
};

