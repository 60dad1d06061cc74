// =============================================================================
// tb_scenario.h : eye setup, content and pose plans for top-level tests
// =============================================================================
#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_predict.h"
#include "tb_tests.h"
#include "vgm_gen.h"
#include "vgm_warp.h"

namespace tb {

struct EyeSetup {
  int      eye = 0;
  int      h_active = 256, v_active = 256;
  int      h_total = 400, v_total_90 = 300, v_total_72 = 330, job_lead = 2500;
  int      src_width = 320, src_height = 320, src_pitch = 80;
  uint64_t buffer_base = 0, mesh_base = 0;
  uint32_t mesh_pitch = 160;
  bool     bpp10 = false, border_mode = false, refresh72 = false;
  uint32_t border_rgb30 = 0;
  uint32_t w_min = 0x1000;
  uint32_t flip_lead = 16;
  std::string content = "gradients";
  std::string mesh    = "barrel";
};

// Reads the raster, source and mesh keys of a case file; eye-specific keys
// end in the eye number (content0, bpp1)
EyeSetup eye_setup(const CaseFile& cases, int eye);

// Renders the content into memory at the buffer base
vgm::SrcImage load_content(TestContext& context, const EyeSetup& setup);
// Writes a mesh of the setup's kind (identity, barrel) at the given base
vgm::Mesh     load_mesh(TestContext& context, const EyeSetup& setup, uint64_t base, const std::string& kind);

// Register programming. Shadowed registers are committed before the first
// buffer is armed; the eye starts only when ENABLE is committed.
void program_eye(Env& env, Predictor& predictor, int eye, const EyeSetup& setup, bool write_flip_lead = true);
void enable_eye(Env& env, Predictor& predictor, int eye, const EyeSetup& setup);

// Waits until no commit is pending, then writes COMMIT and checks its
// response against the predictor; returns the accepted write
AxiLiteOpPtr commit(Env& env, Predictor& predictor, uint64_t not_before = 0);
bool         wait_commit_clear(Env& env, Predictor& predictor, uint64_t limit);

// Fills each eye's pose table with bands 0 to 7 and sends a ninth transfer,
// which waits for band 0's issue and so fixes the predictor's raster to the
// cycle. homs holds nine homographies per eye.
bool calibrate(Env& env, Predictor& predictor, const std::vector<int>& eyes,
               const std::vector<vgm::Homography> homs[2], uint16_t seq[2]);

// Red-to-blue separation needed at the edges, 16 texels at 2700 proportionally
double chromatic_target(const EyeSetup& setup);

// Reset sequence with random initial state already in the model
void reset_block(Env& env, Predictor& predictor, int cycles = 8);

// -----------------------------------------------------------------------------
// Poses
// -----------------------------------------------------------------------------
PoseXfer make_pose(int eye, int band, uint16_t seq, const vgm::Homography& hom, uint64_t not_before);

struct PosePlan {
  double fraction    = 0.5;   // bands that get a new pose
  double max_degrees = 20.0;
  double max_shift   = 8.0;
  double max_perspective = 2e-5;
  int    near90_from_frame = -1;  // bands of the second half of this frame turn by about 90 degrees
};

// One pose in the middle of the window before each chosen band's issue, for
// frames [first, last]. seq is the eye's running sequence number.
// Windows that have closed by now are skipped.
std::vector<PoseXfer> plan_poses(Predictor& predictor, int eye, int first, int last, const PosePlan& plan,
                                 const EyeSetup& setup, std::mt19937_64& random, uint16_t& seq,
                                 uint64_t now = 0);
vgm::Homography       plan_homography(const PosePlan& plan, const EyeSetup& setup, std::mt19937_64& random);
void queue_sorted(Env& env, std::vector<PoseXfer> poses);

// Runs until every listed eye has delivered the frame count
bool run_frames(Env& env, Predictor& predictor, const std::vector<int>& eyes, int frames, uint64_t limit);

}  // namespace tb
