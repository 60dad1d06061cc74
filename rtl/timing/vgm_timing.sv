// =============================================================================
// vgm_timing.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_timing
  import vgm_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  eye_cfg_t             regs_timing_cfg,
  input  logic                 regs_timing_flip_arm,
  output logic [BAND_W-1:0]    timing_regs_flip_band,
  output logic                 timing_regs_flip_pending,
  output logic                 timing_regs_flip_replaced,
  output logic                 timing_job_valid,
  output band_job_t            timing_job,
  output logic [BAND_W-1:0]    timing_next_band,
  output logic [BAND_W-1:0]    timing_num_bands,
  output logic                 timing_rollover,
  output frame_cfg_t           timing_frame_cfg,
  output logic                 timing_slot_valid,
  output encode_slot_t         timing_slot,
  output logic                 timing_vblank_start,
  input  logic                 coord_timing_line_valid,
  input  logic [LINE_W-1:0]    coord_timing_line,
  output logic [SLACK_W-1:0]   timing_axi_slack
);
endmodule
