// =============================================================================
// tb_predict.h : frame predictor and stream scoreboard
// =============================================================================
#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <set>
#include <tuple>
#include <utility>
#include <vector>

#include "tb_env.h"
#include "vgm_codec.h"
#include "vgm_stream.h"
#include "vgm_warp.h"

namespace tb {

// -----------------------------------------------------------------------------
// Register map
// -----------------------------------------------------------------------------
namespace reg {
constexpr uint32_t kId           = 0x000;
constexpr uint32_t kVersion      = 0x004;
constexpr uint32_t kCtrl         = 0x008;
constexpr uint32_t kStatus       = 0x00C;
constexpr uint32_t kIrqStatus    = 0x010;
constexpr uint32_t kIrqEnable    = 0x014;
constexpr uint32_t kEpoch        = 0x018;
constexpr uint32_t kCommitErrors = 0x01C;
constexpr uint32_t kWMin         = 0x020;

constexpr uint32_t kEyeCtrl      = 0x00;
constexpr uint32_t kHTotal       = 0x04;
constexpr uint32_t kVTotal90     = 0x08;
constexpr uint32_t kVTotal72     = 0x0C;
constexpr uint32_t kActive       = 0x10;
constexpr uint32_t kJobLead      = 0x14;
constexpr uint32_t kSrcSize      = 0x18;
constexpr uint32_t kSrcPitch     = 0x1C;
constexpr uint32_t kBufBaseLo    = 0x20;
constexpr uint32_t kBufBaseHi    = 0x24;
constexpr uint32_t kMeshBaseLo   = 0x28;
constexpr uint32_t kMeshBaseHi   = 0x2C;
constexpr uint32_t kMeshPitch    = 0x30;
constexpr uint32_t kLiveCtrl     = 0x34;
constexpr uint32_t kBorderColor  = 0x38;
constexpr uint32_t kFlipLead     = 0x3C;
constexpr uint32_t kLookahead    = 0x40;
constexpr uint32_t kFlipStatus   = 0x44;
constexpr uint32_t kMissedLines  = 0x48;
constexpr uint32_t kPoseRejects  = 0x4C;
constexpr uint32_t kFillErrors   = 0x50;
constexpr uint32_t kMeshErrors   = 0x54;
constexpr uint32_t kFlipReplaced = 0x58;
constexpr uint32_t kFrameCrc     = 0x5C;
constexpr uint32_t kFrameCount   = 0x60;
// Counters added to the register map after this testbench was written; the
// offsets follow FRAME_COUNT until the map places them
constexpr uint32_t kPoisonedPixels = 0x64;
constexpr uint32_t kDroppedFrames  = 0x68;

constexpr uint32_t eye(int index, uint32_t offset) { return 0x100 + 0x100 * uint32_t(index) + offset; }
}  // namespace reg

// -----------------------------------------------------------------------------
// Rules the specification leaves open, one switch each
// -----------------------------------------------------------------------------
struct PredictRules {
  // A live-per-frame write accepted in the rollover cycle applies at the following rollover
  bool live_write_in_rollover_waits = true;
  // pose_ready looks at table room and the band only, not at the sequence or late checks
  bool pose_ready_ignores_checks = true;
  // A transfer waiting on a full table is taken this many cycles after the
  // band issue that retires an entry (the table is full in the issue cycle)
  int  pose_retire_delay = 1;
  // A transfer for a disabled eye leaves the eye's last sequence number alone
  bool dropped_pose_keeps_sequence = true;
  // Frames a stream stall may delay before the packer drops whole frames
  int  stall_bound_frames = 2;
  // A footprint texel of weight zero still reads its tile and so poisons the channel
  bool poison_zero_weight = true;
  // POISONED_PIXELS counts pixels with a poisoned channel, not channels
  bool poison_counts_channels = false;
};

// Configuration of one eye for one frame, as taken at its rollover
struct FrameConfig {
  bool     enable = false, border_mode = false, bpp10 = false, refresh72 = false;
  int      h_total = 0, v_total = 0, h_active = 0, v_active = 0, job_lead = 0;
  int      src_width = 0, src_height = 0, src_pitch = 0;
  uint64_t mesh_base = 0;
  uint32_t mesh_pitch = 0, border_rgb30 = 0, w_min = 0, flip_lead = 0;
  uint32_t epoch = 0;  // commits taken by the eye up to this frame
};

// Poisoned pixels of one line, added to POISONED_PIXELS at its deadline if the
// line is sent (architecture, section 6)
struct LinePoison {
  uint64_t deadline = 0;
  int      pixels   = 0;
  bool     sent     = false;
};

struct PredictorStats {
  uint64_t chunks = 0, matched = 0, mismatched = 0;
  uint64_t copy_above_lines = 0, decode_checks = 0, decode_mismatches = 0;
  int      frames_done = 0;
  uint64_t max_latency = 0;  // slot to last beat of slice 3, coded lines
  uint64_t first_copy_cycle = ~0ull, first_copy_slot = ~0ull;
  uint32_t frame_crc = 0, last_frame_crc = 0;  // CRC-32 of the model's bytes
  std::vector<std::pair<int, int>> copy_above;  // frame and line of every copy-above line
  uint64_t poisoned_pixels = 0;                 // over coded lines
  uint64_t dropped_frames = 0, cut_frames = 0;
  std::set<int> torn_frames;                    // frames with a chunk unlike the model
  uint64_t epoch_splits = 0;                    // frames whose chunks carry two epochs
  std::map<std::pair<int, int>, uint64_t> line_done;  // last beat of slice 3 per frame and line
  std::map<std::pair<int, int>, LinePoison> line_poison;  // per frame and line, once its chunks arrived
};

class Predictor {
 public:
  explicit Predictor(Env& env);

  PredictRules rules;

  // -------------------------------------------------------------------------
  // Test controls
  // -------------------------------------------------------------------------
  // Copy-above chunks are legal only where a test forces misses
  bool allow_copy_above = false;
  // Whole frames may be dropped after a stall past the bound
  bool allow_frame_drops = false;
  bool check_pose_ready = true;

  // Clears all state on a block reset
  void reset();

  // -------------------------------------------------------------------------
  // Schedule, valid once the eye is enabled
  // -------------------------------------------------------------------------
  bool     enabled(int eye) const { return eyes_[eye].started; }
  // An eye that took a bank with ENABLE clear issues no band after that rollover
  bool     stopping(int eye) const { return eyes_[eye].next_frame >= eyes_[eye].stop_frame; }
  // First cycle of the first blanking line of the last frame run, valid while stopping
  uint64_t stop_cycle(int eye);
  int      bands(int eye) const;
  uint64_t slot_cycle(int eye, int frame, int line);
  uint64_t issue_cycle(int eye, int frame, int band);
  uint64_t rollover_cycle(int eye, int frame);
  // Checks that the given band issued at cycle, then follows the design's raster
  void     calibrate_issue(int eye, int frame, int band, uint64_t cycle);
  // Next band to issue
  std::pair<int, int> next_band(int eye) const { return {eyes_[eye].next_frame, eyes_[eye].next_band}; }

  // Processes band issues before cycle
  void advance(int eye, uint64_t cycle);
  bool selected(int eye, int frame, int band, vgm::Homography* hom) const;
  // Line homography of one output line, valid once its band has issued
  bool line_homography(int eye, int frame, int line, vgm::LineHomography* hom) const;
  bool restarts(int eye, int frame, int band) const;
  uint64_t pose_rejects(int eye) const { return eyes_[eye].rejects; }
  uint64_t poses_dropped(int eye) const { return eyes_[eye].dropped_poses; }
  // Whether pose_ready should be high for a transfer to eye and band
  bool     pose_ready(int eye, int band, uint64_t cycle);

  // Flip band of a flip armed by a write taken at cycle, as frame and band index
  std::pair<int, int> flip_band(int eye, uint64_t cycle);
  uint64_t            flips_replaced(int eye) const { return eyes_[eye].flips_replaced; }
  bool                flip_pending(int eye) const { return eyes_[eye].flip.pending || eyes_[eye].arming.pending; }
  // Buffer base a band read, once it has issued
  bool                band_buffer(int eye, int frame, int band, uint64_t* base) const;

  // -------------------------------------------------------------------------
  // Commits and epochs
  // -------------------------------------------------------------------------
  bool     commit_pending() const { return commit_.pending; }
  uint32_t epoch_count() const { return commit_.applied; }
  uint64_t commit_errors() const { return commit_.errors; }
  // Response expected for the COMMIT write accepted at cycle, -1 if none seen
  int      commit_response(uint64_t cycle) const;

  const PredictorStats& stats(int eye) const { return eyes_[eye].stats; }
  const FrameConfig&    frame_config(int eye, int frame);
  // Starts a new version of a buffer's image and poison map, after its content
  // or the error ranges over it change. A band reads the version of its issue.
  void     forget_buffer(uint64_t base);
  uint32_t buffer_version(uint64_t base) const;
  // Warped pixels of one line, valid once its band has issued
  const std::vector<uint32_t>& expected_line(int eye, int frame, int line);
  // Pixels of one line with a poisoned footprint, whether or not it was sent
  int      line_poisoned_pixels(int eye, int frame, int line);
  // POISONED_PIXELS after every deadline up to cycle. Sets undecided when a
  // line of the given frames has not arrived yet.
  uint64_t poisoned_counter(int eye, uint64_t cycle, int frames, bool* undecided);

  // Checks after the run: frames received and decoder agreement
  void final_checks(int frames_expected);

 private:
  struct PoseEntry {
    int             band;
    uint16_t        seq;
    vgm::Homography hom;
  };
  struct Flip {
    bool     pending = false;
    uint64_t arm_cycle = 0, lead = 0, address = 0;
  };
  using Bank = std::map<uint32_t, uint32_t>;
  struct EyeState {
    // Raster
    bool        started = false;
    uint64_t    start_cycle = 0;
    int         stop_frame = 1 << 30;  // first frame not run after ENABLE was taken clear
    std::map<int, uint64_t> restarts;  // first frame of a raster started again, and its start cycle
    bool        restart_due = false;    // enabled again before its stop, which is restart_after
    uint64_t    restart_after = 0;
    // First cycle with ENABLE seen high, which empties the table
    bool        enable_due = false;
    uint64_t    enable_seen = 0;
    FrameConfig raster;
    uint32_t    raster_v90 = 0, raster_v72 = 0;
    Bank        bank;            // active shadowed values
    uint32_t    epoch = 0;
    std::map<int, FrameConfig> configs;  // frames whose rollover has passed
    FrameConfig                provisional;
    std::map<int, uint64_t>    active_start;
    // Pose table
    std::vector<PoseEntry> table;
    bool            has_last = false;
    uint16_t        last_seq = 0;
    vgm::Homography current = vgm::Homography::identity();
    int             next_frame = 0, next_band = 0;
    uint64_t        rejects = 0, dropped_poses = 0;
    uint64_t        reject_kinds[3] = {};  // late, stale, out of range
    std::map<std::pair<int, int>, vgm::Homography> selected;
    // Buffer flips. A write is held in arming until its arming cycle, the
    // cycle after it, has been processed.
    Flip                                    flip, arming;
    uint64_t                                flips_replaced = 0;
    uint64_t                                buffer = 0;
    std::map<std::pair<int, int>, uint64_t> band_buffer;
    std::map<std::pair<int, int>, uint32_t> band_version;
    std::set<std::pair<int, int>>           restart;
    // Stream position and codec state
    int  frame = 0, line = 0, slice = 0;
    bool line_copy = false;
    int  frame_epoch_seen = -1;
    std::vector<vgm::SliceEncoder> encoders;
    std::vector<vgm::SliceDecoder> decoders;
    std::pair<int, int>            cached_line{-1, -1};
    std::vector<uint32_t>          line_pixels;
    int                            line_poisoned = 0;
    PredictorStats                 stats;
  };
  struct Commit {
    bool     pending = false;
    uint64_t cycle = 0;
    Bank     bank;
    bool     taken[2] = {false, false};
    uint32_t applied = 0;
    uint64_t errors = 0;
    std::map<uint64_t, int> responses;
  };

  uint32_t    register_at(uint32_t address, uint64_t cycle) const;
  uint64_t    mesh_base_at(int eye, uint64_t cycle) const;
  Bank        shadow_bank(uint64_t cycle) const;
  FrameConfig build_config(int eye, const Bank& bank, uint64_t live_cycle) const;
  void        take_commit(int eye, uint64_t cycle);
  void        roll(int eye, int frame, uint64_t cycle);
  void        start_eye(int eye, uint64_t cycle);
  void        restart_eye(int eye, uint64_t cycle);
  void        take_arming(int eye);
  void        see_enable(int eye, uint64_t cycle);
  bool        seen_enabled(int eye, uint64_t cycle) const;
  bool        issuing_at(int eye, uint64_t cycle);

  void on_write(uint32_t address, uint32_t data, uint64_t cycle);
  void on_pose(int eye, int band, uint16_t seq, const vgm::Homography& hom, uint64_t cycle);
  void on_chunk(const Chunk& chunk);
  void issue(int eye);
  bool resync_frame(int eye, const Chunk& chunk);

  const vgm::SrcImage&  image(uint64_t base, uint32_t version, const FrameConfig& config);
  const vgm::Mesh&      mesh(const FrameConfig& config);
  const vgm::PoisonMap* poison(uint64_t base, uint32_t version, const FrameConfig& config);

  Env&     env_;
  EyeState eyes_[2];
  Commit   commit_;
  std::map<uint32_t, std::vector<std::pair<uint64_t, uint32_t>>> writes_;  // effect cycle, value
  std::vector<std::pair<uint64_t, uint64_t>> mesh_pairs_[2];              // effect cycle, 40-bit base
  std::map<uint64_t, uint32_t> versions_;  // per buffer base
  std::map<std::tuple<uint64_t, uint32_t, int, int, int>, vgm::SrcImage> images_;
  std::map<std::tuple<uint64_t, int, int, uint32_t>, vgm::Mesh> meshes_;
  std::map<std::tuple<uint64_t, uint32_t, int, int, int>, vgm::PoisonMap> poisons_;
};

}  // namespace tb
