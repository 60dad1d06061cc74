// =============================================================================
// timing_model.h : reference model of one eye's raster and band jobs
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <stdexcept>
#include <string>
#include <vector>

struct EyeConfig {
  bool enable = false;
  bool border_mode = false;
  bool bpp10 = false;
  bool refresh72 = false;
  uint32_t h_total = 0;
  uint32_t v_total_90 = 0;
  uint32_t v_total_72 = 0;
  uint32_t h_active = 0;
  uint32_t v_active = 0;
  uint32_t job_lead = 0;
  uint32_t flip_lead = 0;
  uint32_t lookahead = 0;
  uint32_t src_width = 0;
  uint32_t src_height = 0;
  uint32_t src_pitch = 0;
  uint64_t buf_base = 0;
  uint64_t mesh_base = 0;
  uint32_t mesh_pitch = 0;
  uint32_t border_color = 0;
  uint32_t w_min = 0;
  uint32_t epoch = 0;
  uint32_t v_total() const { return refresh72 ? v_total_72 : v_total_90; }
};

struct TimingInputs {
  EyeConfig cfg;
  bool flip_arm = false;
  bool line_valid = false;
  uint32_t line = 0;
};

struct JobOut {
  uint32_t band = 0;
  bool last_band = false;
  uint32_t frame_tag = 0;
  uint32_t epoch = 0;
  bool flip = false;
  uint32_t h_active = 0;
  uint32_t v_active = 0;
  uint32_t w_min = 0;
  uint64_t base = 0;
  uint32_t pitch = 0;
  uint32_t width = 0;
  uint32_t height = 0;
  bool border_mode = false;
  uint32_t border_color = 0;
};

struct TimingOutputs {
  bool slot_valid = false;
  uint32_t slot_line = 0;
  bool slot_first = false;
  bool slot_last = false;
  uint32_t slot_tag = 0;
  uint32_t slot_epoch = 0;
  bool slot_bpp10 = false;
  uint32_t slot_h_active = 0;
  bool vblank_start = false;
  bool job_valid = false;
  JobOut job;
  uint32_t next_band = 0;
  uint32_t num_bands = 0;
  bool rollover = false;
  uint32_t frame_tag = 0;
  uint32_t frame_epoch = 0;
  uint32_t frame_h_active = 0;
  uint32_t frame_v_active = 0;
  uint64_t frame_mesh_base = 0;
  uint32_t frame_mesh_pitch = 0;
  bool frame_start = false;
  uint32_t frame_w_min = 0;
  JobOut frame_src;
  bool flip_pending = false;
  uint32_t flip_band = 0;
  bool flip_replaced = false;
  JobOut flip_src;
  uint32_t slack = 0;
};

// Issue times are kept as absolute cycle numbers computed from the slot times
// of the raster, T(16 b) - JOB_LEAD, rather than as countdowns.
class TimingModel {
 public:
  void reset() { *this = TimingModel(); }

  // Cycle number of the next job issue, or -1 when none is known
  int64_t next_issue_time() const {
    return issue_index_ < issues_.size() ? int64_t(issues_[issue_index_].time) : -1;
  }
  bool next_issue_last() const {
    return issue_index_ < issues_.size() && issues_[issue_index_].band + 1 == frame_.v_active / 16;
  }
  bool running() const { return running_; }
  // Issue cycle of the current frame's last band, its rollover, or -1
  int64_t rollover_time() const { return issues_.empty() ? -1 : int64_t(issues_.back().time); }
  uint64_t now() const { return now_; }

  TimingOutputs outputs(const TimingInputs& in) const {
    TimingOutputs out;
    // A disabled eye that sees ENABLE starts its raster in this very cycle
    bool starting = !running_ && in.cfg.enable;
    bool line_start = running_ && h_ == 0;
    out.slot_valid = line_start && v_ < raster_.v_active;
    out.slot_line = v_;
    out.slot_first = v_ == 0;
    out.slot_last = v_ == raster_.v_active - 1;
    out.slot_tag = raster_.tag;
    out.slot_epoch = raster_.epoch;
    out.slot_bpp10 = raster_.bpp10;
    out.slot_h_active = raster_.h_active;
    out.vblank_start = starting || (line_start && v_ == raster_.v_active);

    bool issue = running_ && issue_index_ < issues_.size() && issues_[issue_index_].time == now_;
    out.job_valid = issue;
    if (issue) {
      const Issue& job = issues_[issue_index_];
      bool take = flip_pending_ && job.band == flip_band_ && job.tag == flip_tag_;
      out.job.band = job.band;
      out.job.last_band = job.band == frame_.v_active / 16 - 1;
      out.job.frame_tag = frame_.tag;
      out.job.epoch = frame_.cfg.epoch;
      out.job.flip = take;
      out.job.h_active = frame_.cfg.h_active;
      out.job.v_active = frame_.v_active;
      out.job.w_min = frame_.cfg.w_min;
      out.job.base = take ? flip_base_ : base_;
      out.job.pitch = frame_.cfg.src_pitch;
      out.job.width = frame_.cfg.src_width;
      out.job.height = frame_.cfg.src_height;
      out.job.border_mode = frame_.cfg.border_mode;
      out.job.border_color = frame_.cfg.border_color;
    }
    out.next_band = next_band_;
    // The frame being prepared is the register bank until the start rollover ends
    out.num_bands = (running_ ? frame_.v_active : in.cfg.v_active) / 16;
    out.rollover = starting || (issue && out.job.last_band);
    out.frame_tag = (frame_.tag + 1) % 4;
    out.frame_epoch = in.cfg.epoch;
    out.frame_h_active = in.cfg.h_active;
    out.frame_v_active = in.cfg.v_active;
    out.frame_mesh_base = in.cfg.mesh_base;
    out.frame_mesh_pitch = in.cfg.mesh_pitch;
    // Band 0's buffer as it stands after this cycle, with the new frame's sizes
    out.frame_start = starting;
    out.frame_w_min = in.cfg.w_min;
    out.frame_src.base = starting ? in.cfg.buf_base : (issue && out.job.flip) ? flip_base_ : base_;
    out.frame_src.pitch = in.cfg.src_pitch;
    out.frame_src.width = in.cfg.src_width;
    out.frame_src.height = in.cfg.src_height;
    out.frame_src.border_mode = in.cfg.border_mode;
    out.frame_src.border_color = in.cfg.border_color;
    out.flip_pending = flip_pending_;
    out.flip_band = flip_band_;
    out.flip_replaced = flip_replaced_;
    // The armed buffer with its flip band's frame configuration, or the one
    // the next rollover would take while that frame is not prepared yet
    const EyeConfig& flip_cfg = flip_tag_ == frame_.tag ? frame_.cfg : in.cfg;
    out.flip_src.base = flip_base_;
    out.flip_src.pitch = flip_cfg.src_pitch;
    out.flip_src.width = flip_cfg.src_width;
    out.flip_src.height = flip_cfg.src_height;
    out.flip_src.border_mode = flip_cfg.border_mode;
    out.flip_src.border_color = flip_cfg.border_color;
    const SlackSample& old = slack_history_.front();
    if (!old.valid) {
      out.slack = 0xFFFF;
    } else {
      // A registered output shows the slack of the previous cycle.
      int64_t value = old.cycles - 2;
      out.slack = value < 0 ? 0 : (value > 0xFFFF ? 0xFFFF : uint32_t(value));
    }
    return out;
  }

  void step(const TimingInputs& in) {
    TimingOutputs out = outputs(in);
    flip_replaced_ = false;

    // Disabled: only an arm is recorded, and the start clears it again
    if (!running_ && !in.cfg.enable) {
      push_slack(SlackSample());
      if (in.flip_arm) {
        flip_replaced_ = flip_pending_;
        arm_idle(in);
      }
      ++now_;
      return;
    }

    bool started = !running_;
    if (started) {
      running_ = true;
      stopping_ = false;
      h_ = 0;
      v_ = in.cfg.v_active;
      load_raster(in.cfg, (frame_.tag + 1) % 4);
    }

    // Deadline slack of this cycle, reported three cycles later
    SlackSample sample;
    sample.valid = in.line_valid;
    if (sample.valid) {
      int64_t line = in.line;
      if (line > int64_t(v_) || (line == int64_t(v_) && h_ == 0)) {
        sample.cycles = (line - v_) * int64_t(raster_.h_total) - h_;
      } else {
        sample.cycles = int64_t(raster_.v_total - v_) * raster_.h_total - h_ +
                        line * int64_t(started ? in.cfg.h_total : next_h_total());
      }
    }
    push_slack(sample);

    bool issue = out.job_valid;
    bool take = issue && out.job.flip;
    // The frame copy in use until this cycle ends gives the arming lead
    uint32_t lead_in_use = frame_.cfg.flip_lead;

    // Flip arming and taking
    if (in.flip_arm) {
      flip_replaced_ = flip_pending_ && !take;
    }
    if (started) {
      base_ = in.cfg.buf_base;
    } else if (take) {
      base_ = flip_base_;
    }
    if (started || take) {
      flip_pending_ = false;
    }

    if (issue) {
      next_band_ = out.job.last_band ? 0 : next_band_ + 1;
      ++issue_index_;
    }

    // Rollover, with the new frame's band jobs timed from the blanking of the
    // frame that it ends. A rollover in the blanking ends a frame whose lines
    // have not begun yet.
    if (out.rollover) {
      if (started) upcoming_.clear();
      Raster before = started ? raster_ : raster_of(frame_.cfg, frame_.tag);
      uint64_t vblank = now_;
      if (!started && v_ < raster_.v_active) {
        vblank = now_ + uint64_t(raster_.v_active - v_) * raster_.h_total - h_;
      } else if (!started) {
        vblank = now_ + uint64_t(raster_.v_total - v_) * raster_.h_total - h_ +
                 uint64_t(before.v_active) * before.h_total;
      }
      frame_.cfg = in.cfg;
      frame_.tag = (frame_.tag + 1) % 4;
      frame_.v_active = in.cfg.v_active;
      upcoming_.push_back(raster_of(frame_.cfg, frame_.tag));
      stopping_ = !in.cfg.enable;
      issues_.clear();
      issue_index_ = 0;
      if (!stopping_) plan_frame(vblank, before);
    }

    // An issue in the arming cycle has already left the list here.
    if (in.flip_arm) {
      if (started) lead_in_use = frame_.cfg.flip_lead;
      arm_flip(in, lead_in_use);
    }

    // Raster
    if (out.vblank_start && stopping_ && !out.rollover) {
      running_ = false;
      upcoming_.clear();
    } else if (h_ + 1 == raster_.h_total) {
      h_ = 0;
      if (v_ + 1 == raster_.v_total) {
        if (upcoming_.empty()) throw std::runtime_error("first line of a frame with no rollover");
        v_ = 0;
        raster_ = upcoming_.front();
        upcoming_.pop_front();
      } else {
        ++v_;
      }
    } else {
      ++h_;
    }
    ++now_;
  }

 private:
  struct Issue {
    uint64_t time;
    uint32_t band;
    uint32_t tag;
  };
  struct Raster {
    uint32_t h_total = 0, v_total = 0, h_active = 0, v_active = 0;
    uint32_t tag = 0, epoch = 0;
    bool bpp10 = false;
  };
  // The tag resets to 3 so that the first frame, started by a rollover, is 0.
  struct Frame {
    EyeConfig cfg;
    uint32_t v_active = 0;
    uint32_t tag = 3;
  };
  struct SlackSample {
    bool valid = false;
    int64_t cycles = 0;
  };

  void push_slack(const SlackSample& sample) {
    slack_history_.pop_front();
    slack_history_.push_back(sample);
  }

  static Raster raster_of(const EyeConfig& cfg, uint32_t tag) {
    Raster raster;
    raster.h_total = cfg.h_total;
    raster.v_total = cfg.v_total();
    raster.h_active = cfg.h_active;
    raster.v_active = cfg.v_active;
    raster.bpp10 = cfg.bpp10;
    raster.tag = tag;
    raster.epoch = cfg.epoch;
    return raster;
  }

  void load_raster(const EyeConfig& cfg, uint32_t tag) { raster_ = raster_of(cfg, tag); }

  // Line time of the frame whose lines follow the raster in use. Before the
  // rollover of that frame the frame copy stands for it.
  uint32_t next_h_total() const {
    return upcoming_.empty() ? frame_.cfg.h_total : upcoming_.front().h_total;
  }

  // Slot of line L of the new frame: vblank start + blanking + L x h_total.
  // The blanking runs on the raster before the new frame, the bands on the
  // new frame copy.
  void plan_frame(uint64_t vblank, const Raster& before) {
    uint64_t blank = uint64_t(before.v_total - before.v_active) * before.h_total;
    uint64_t lead = frame_.cfg.job_lead;
    uint32_t bands = frame_.v_active / 16;
    if (lead + 16ull * before.h_total > blank) {
      throw std::runtime_error("JOB_LEAD above the blanking time minus 16 lines");
    }
    frame_start_ = vblank + blank;
    for (uint32_t band = 0; band < bands; ++band) {
      issues_.push_back({frame_start_ + 16ull * band * frame_.cfg.h_total - lead, band, frame_.tag});
    }
  }

  // Arm while the eye is stopped or stopping: no band issues until a start,
  // which drops the flip.
  void arm_idle(const TimingInputs& in) {
    flip_pending_ = true;
    flip_base_ = in.cfg.buf_base;
    flip_band_ = 0;
    flip_tag_ = (frame_.tag + 1) % 4;
  }

  // The flip band is the first band whose job issues at least the lead after
  // the arming cycle. The rest of the current frame is searched first. The
  // next frame has not been taken yet, so its jobs are timed with the bank
  // that its rollover would take now.
  void arm_flip(const TimingInputs& in, uint32_t flip_lead) {
    if (stopping_) {
      arm_idle(in);
      return;
    }
    uint64_t threshold = now_ + (flip_lead ? flip_lead : 1);
    flip_pending_ = true;
    flip_base_ = in.cfg.buf_base;
    for (size_t index = issue_index_; index < issues_.size(); ++index) {
      if (issues_[index].time >= threshold) {
        flip_band_ = issues_[index].band;
        flip_tag_ = issues_[index].tag;
        return;
      }
    }
    uint64_t vblank = frame_start_ + uint64_t(frame_.v_active) * frame_.cfg.h_total;
    uint64_t next_start = vblank + uint64_t(frame_.cfg.v_total() - frame_.v_active) * frame_.cfg.h_total;
    uint32_t bands = in.cfg.v_active / 16;
    for (uint32_t band = 0; band < bands; ++band) {
      uint64_t time = next_start + 16ull * band * in.cfg.h_total - in.cfg.job_lead;
      if (time >= threshold) {
        flip_band_ = band;
        flip_tag_ = (frame_.tag + 1) % 4;
        return;
      }
    }
    throw std::runtime_error("flip band beyond the next frame");
  }

  uint64_t now_ = 0;
  bool running_ = false;
  bool stopping_ = false;
  uint32_t h_ = 0, v_ = 0;
  Raster raster_;
  // Rasters of frames prepared by a rollover whose first line has not come
  std::deque<Raster> upcoming_;
  Frame frame_;
  std::vector<Issue> issues_;
  size_t issue_index_ = 0;
  uint64_t frame_start_ = 0;
  uint32_t next_band_ = 0;
  uint64_t base_ = 0;
  bool flip_pending_ = false;
  uint32_t flip_band_ = 0;
  uint32_t flip_tag_ = 0;
  uint64_t flip_base_ = 0;
  bool flip_replaced_ = false;
  std::deque<SlackSample> slack_history_ = std::deque<SlackSample>(3);
};
