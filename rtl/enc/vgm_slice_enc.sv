// =============================================================================
// vgm_slice_enc.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_slice_enc
  import vgm_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   lb_enc_line_valid,
  input  line_cmd_t              lb_enc_line,
  input  logic                   lb_enc_pix_valid,
  input  logic [RGB_W-1:0]       lb_enc_pix,
  output logic                   enc_lb_room,
  output logic                   enc_pack_chunk_avail,
  input  logic                   pack_enc_rd_en,
  output logic [AXIS_DATA_W-1:0] enc_pack_rd_data,
  input  logic                   pack_enc_chunk_pop
);
endmodule
