// =============================================================================
// pose_model.h : reference model of pose acceptance and band selection
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <stdexcept>
#include <vector>

using Hom = std::array<uint32_t, 9>;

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
  uint32_t tag = 0;  // the remaining job fields, carried as one random word
};

struct EyeTiming {
  JobIn job;
  uint32_t next_band = 0;
  uint32_t num_bands = 0;
};

struct CoordJobOut {
  bool valid = false;
  JobIn job;
  Hom hom{};
};

// Sequence order is decided by serial-number arithmetic, not by the order in
// which entries were accepted.
inline bool seq_newer(uint32_t candidate, uint32_t reference) {
  uint32_t delta = (candidate - reference) & 0xFFFFu;
  return delta >= 1 && delta <= 32767;
}

class PoseModel {
 public:
  static constexpr size_t kEntries = 8;

  bool ready(int eye) const { return eyes_[eye].entries.size() < kEntries; }

  // Returns true when the transfer is rejected
  struct Result {
    bool accepted = false;
    bool rejected = false;
  };

  Result step(const PoseXfer& xfer, const EyeTiming timing[2], uint64_t cycle) {
    Result result;
    bool ready_now = ready(xfer.eye);

    // Selections see only entries accepted before this cycle.
    for (int eye = 0; eye < 2; ++eye) {
      CoordJobOut out;
      if (timing[eye].job.valid) select(eye, timing[eye].job.band);
      out.valid = timing[eye].job.valid;
      out.job = timing[eye].job;
      out.hom = eyes_[eye].current;
      eyes_[eye].pipeline.push_back(out);
    }
    if (xfer.valid && ready_now) {
      result.accepted = true;
      Eye& state = eyes_[xfer.eye];
      const EyeTiming& eye_timing = timing[xfer.eye];
      bool in_sequence = !state.has_last || seq_newer(xfer.seq, state.last_seq);
      bool rollover = eye_timing.job.valid && eye_timing.job.last_band;
      uint32_t next_band = rollover ? 0 : eye_timing.next_band;
      bool stale = xfer.band < next_band;
      bool late = eye_timing.job.valid && xfer.band == eye_timing.job.band;
      bool range = xfer.band >= eye_timing.num_bands;
      result.rejected = !in_sequence || stale || late || range;
      if (!result.rejected) {
        state.entries.push_back({xfer.seq, xfer.band, xfer.hom, cycle});
        state.has_last = true;
        state.last_seq = xfer.seq;
      }
    }
    return result;
  }

  // Output of an eye two cycles after the issue
  CoordJobOut output(int eye) const { return eyes_[eye].pipeline.front(); }
  void advance() {
    for (auto& eye : eyes_) eye.pipeline.pop_front();
  }
  size_t entries(int eye) const { return eyes_[eye].entries.size(); }

 private:
  struct Entry {
    uint32_t seq;
    uint32_t band;
    Hom hom;
    uint64_t cycle;
  };
  struct Eye {
    std::vector<Entry> entries;
    bool has_last = false;
    uint32_t last_seq = 0;
    Hom current = identity_hom();
    std::deque<CoordJobOut> pipeline = std::deque<CoordJobOut>(2);
  };

  void select(int eye, uint32_t band) {
    Eye& state = eyes_[eye];
    const Entry* best = nullptr;
    for (const Entry& entry : state.entries) {
      if (entry.band > band) continue;
      if (!best || seq_newer(entry.seq, best->seq)) best = &entry;
    }
    // The winner must be newer than every other candidate.
    for (const Entry& entry : state.entries) {
      if (best && entry.band <= band && &entry != best && !seq_newer(best->seq, entry.seq)) {
        throw std::runtime_error("pose entries are not ordered in serial arithmetic");
      }
    }
    if (best) state.current = best->hom;
    std::vector<Entry> kept;
    for (const Entry& entry : state.entries) {
      if (entry.band > band) kept.push_back(entry);
    }
    state.entries = kept;
  }

  Eye eyes_[2];
};
