// =============================================================================
// pose_model.h : reference model of pose intake, selection and line homography
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <stdexcept>
#include <vector>

using Hom = std::array<uint32_t, 9>;
using LineHom = std::array<int64_t, 9>;  // H_line x 16, exact

inline Hom identity_hom() { return {0x10000000u, 0, 0, 0, 0x10000000u, 0, 0, 0, 0x10000000u}; }

struct PoseXfer {
  bool valid = false;
  int eye = 0;
  uint32_t band = 0;
  uint32_t seq = 0;
  Hom hom{};
};

struct JobIn {
  bool valid = false;
  uint32_t band = 0;
  bool last_band = false;
  bool flip = false;
  uint32_t tag = 0;  // the remaining job fields, carried as one random word
};

struct EyeTiming {
  JobIn job;
  uint32_t next_band = 0;
  uint32_t num_bands = 0;
  bool enable = true;
  bool flip_valid = false;
  uint32_t flip_band = 0;
};

struct LineOut {
  JobIn job;
  uint32_t line = 0;
  LineHom hom{};
  uint64_t cycle = 0;  // cycle the line was taken, filled by the testbench
};

// Sequence order is decided by serial-number arithmetic, not by the order in
// which entries were accepted.
inline bool seq_newer(uint32_t candidate, uint32_t reference) {
  uint32_t delta = (candidate - reference) & 0xFFFFu;
  return delta >= 1 && delta <= 32767;
}

inline int64_t coeff_value(uint32_t word) { return int64_t(int32_t(word)); }

// Line l of a band: 16 H_prev + (l + 1) (H_b - H_prev)
inline LineHom line_hom(const Hom& prev, const Hom& band, uint32_t line) {
  LineHom out;
  for (int i = 0; i < 9; ++i) {
    int64_t p = coeff_value(prev[i]);
    int64_t b = coeff_value(band[i]);
    out[i] = 16 * p + int64_t(line + 1) * (b - p);
  }
  return out;
}

class PoseModel {
 public:
  static constexpr size_t kEntries = 8;

  struct Result {
    bool accepted = false;  // taken on the port
    bool stored = false;
    bool rejected = false;
  };

  // Ready of the port for this transfer, before the cycle's updates
  bool ready(const PoseXfer& xfer, const EyeTiming timing[2]) const {
    const Eye& state = eyes_[xfer.eye];
    if (!timing[xfer.eye].enable) return true;
    if (timing[xfer.eye].enable && !state.enabled_before) return true;
    if (state.entries.size() < kEntries) return true;
    for (const Entry& entry : state.entries) {
      if (entry.band >= xfer.band) return true;
    }
    return false;
  }

  Result step(const PoseXfer& xfer, const EyeTiming timing[2]) {
    Result result;
    bool ready_now = xfer.valid && ready(xfer, timing);

    // Enabling empties the table first.
    bool rise[2];
    for (int eye = 0; eye < 2; ++eye) {
      Eye& state = eyes_[eye];
      rise[eye] = timing[eye].enable && !state.enabled_before;
      if (rise[eye]) {
        state.entries.clear();
        state.has_last = false;
        state.peek = state.current;
      }
    }

    // Selections see only entries accepted before this cycle.
    for (int eye = 0; eye < 2; ++eye) {
      if (timing[eye].job.valid) issue(eye, timing[eye].job);
    }

    flip_new_[0] = flip_new_[1] = false;
    for (int eye = 0; eye < 2; ++eye) {
      Eye& state = eyes_[eye];
      if (!timing[eye].flip_valid || timing[eye].flip_band != state.flip_band_seen) {
        state.flip_valid = false;
      }
    }

    if (ready_now) {
      result.accepted = true;
      Eye& state = eyes_[xfer.eye];
      const EyeTiming& eye_timing = timing[xfer.eye];
      if (eye_timing.enable) {
        bool in_sequence = !state.has_last || seq_newer(xfer.seq, state.last_seq);
        bool rollover = eye_timing.job.valid && eye_timing.job.last_band;
        uint32_t next_band = rollover ? 0 : eye_timing.next_band;
        bool stale = xfer.band < next_band;
        bool late = eye_timing.job.valid && xfer.band == eye_timing.job.band;
        bool range = xfer.band >= eye_timing.num_bands;
        result.rejected = !in_sequence || stale || late || range;
        if (!result.rejected) {
          result.stored = true;
          std::vector<Entry> kept;
          for (const Entry& entry : state.entries) {
            if (entry.band < xfer.band) kept.push_back(entry);
          }
          kept.push_back({xfer.seq, xfer.band, xfer.hom});
          if (kept.size() > kEntries) throw std::runtime_error("pose table overflow");
          state.entries = kept;
          state.has_last = true;
          state.last_seq = xfer.seq;
          state.peek = xfer.hom;
          // Flip pose: the flip band or later, in the frame holding the flip band
          bool issuing_flip = eye_timing.job.valid && eye_timing.job.band == eye_timing.flip_band;
          if (eye_timing.flip_valid && !issuing_flip && eye_timing.flip_band >= next_band &&
              xfer.band >= eye_timing.flip_band) {
            state.flip_valid = true;
            state.flip_hom = xfer.hom;
            flip_new_[xfer.eye] = true;
          }
        }
      }
    }
    for (int eye = 0; eye < 2; ++eye) {
      eyes_[eye].enabled_before = timing[eye].enable;
      eyes_[eye].flip_band_seen = timing[eye].flip_band;
    }
    return result;
  }

  // Lines in order, taken by the testbench as the design sends them
  std::deque<LineOut>& lines(int eye) { return eyes_[eye].lines; }
  size_t bands_outstanding(int eye) const { return (eyes_[eye].lines.size() + 15) / 16; }
  size_t entries(int eye) const { return eyes_[eye].entries.size(); }
  const Hom& peek(int eye) const { return eyes_[eye].peek; }
  bool flip_valid(int eye) const { return eyes_[eye].flip_valid; }
  const Hom& flip_hom(int eye) const { return eyes_[eye].flip_hom; }
  bool flip_new(int eye) const { return flip_new_[eye]; }

 private:
  struct Entry {
    uint32_t seq;
    uint32_t band;
    Hom hom;
  };
  struct Eye {
    std::vector<Entry> entries;
    bool enabled_before = false;
    bool has_last = false;
    uint32_t last_seq = 0;
    Hom current = identity_hom();
    Hom prev = identity_hom();
    Hom peek = identity_hom();
    bool flip_valid = false;
    uint32_t flip_band_seen = 0;
    Hom flip_hom{};
    std::deque<LineOut> lines;
  };

  void issue(int eye, const JobIn& job) {
    Eye& state = eyes_[eye];
    const Entry* best = nullptr;
    for (const Entry& entry : state.entries) {
      if (entry.band > job.band) continue;
      if (!best || seq_newer(entry.seq, best->seq)) best = &entry;
    }
    for (const Entry& entry : state.entries) {
      if (best && entry.band <= job.band && &entry != best && !seq_newer(best->seq, entry.seq)) {
        throw std::runtime_error("pose entries are not ordered in serial arithmetic");
      }
    }
    if (best) state.current = best->hom;
    std::vector<Entry> kept;
    for (const Entry& entry : state.entries) {
      if (entry.band > job.band) kept.push_back(entry);
    }
    state.entries = kept;

    // Band 0 and the flip band do not blend with the previous band.
    const Hom& band_hom = state.current;
    Hom prev = (job.band == 0 || job.flip) ? band_hom : state.prev;
    for (uint32_t line = 0; line < 16; ++line) {
      state.lines.push_back({job, line, line_hom(prev, band_hom, line)});
    }
    state.prev = band_hom;
  }

  Eye eyes_[2];
  bool flip_new_[2] = {false, false};
};
