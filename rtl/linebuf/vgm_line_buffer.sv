// =============================================================================
// vgm_line_buffer.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_line_buffer
  import vgm_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              filter_lb_valid,
  output logic                              lb_filter_ready,
  input  pixel_pair_t                       filter_lb_pair,
  input  logic                              timing_lb_slot_valid,
  input  encode_slot_t                      timing_lb_slot,
  input  logic                              timing_lb_vblank,
  output logic                              lb_coord_abort,
  output logic [LINE_W-1:0]                 lb_coord_abort_line,
  input  logic [NUM_SLICES-1:0]             enc_lb_room,
  output logic                              lb_enc_line_valid,
  output line_cmd_t                         lb_enc_line,
  output logic [NUM_SLICES-1:0]             lb_enc_pix_valid,
  output logic [NUM_SLICES-1:0][RGB_W-1:0]  lb_enc_pix,
  output logic                              lb_pack_line_valid,
  output line_cmd_t                         lb_pack_line,
  output logic                              lb_regs_miss
);
endmodule
