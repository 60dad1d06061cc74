// =============================================================================
// vgm_pose.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_pose
  import vgm_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               pose_valid,
  output logic                               pose_ready,
  input  logic                               pose_eye,
  input  logic [BAND_W-1:0]                  pose_band,
  input  logic [SEQ_W-1:0]                   pose_seq,
  input  logic [NUM_COEFFS*COEFF_W-1:0]      pose_coeff,
  input  logic [NUM_EYES-1:0]                timing_pose_job_valid,
  input  band_job_t [NUM_EYES-1:0]           timing_pose_job,
  input  logic [NUM_EYES-1:0][BAND_W-1:0]    timing_pose_next_band,
  input  logic [NUM_EYES-1:0][BAND_W-1:0]    timing_pose_num_bands,
  output logic [NUM_EYES-1:0]                pose_coord_job_valid,
  output coord_job_t [NUM_EYES-1:0]          pose_coord_job,
  output logic [NUM_EYES-1:0]                pose_regs_reject
);
endmodule
