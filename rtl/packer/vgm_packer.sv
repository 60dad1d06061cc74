// =============================================================================
// vgm_packer.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_packer
  import vgm_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   lb_pack_line_valid,
  input  line_cmd_t                              lb_pack_line,
  input  logic [NUM_SLICES-1:0]                  enc_pack_chunk_avail,
  output logic [NUM_SLICES-1:0]                  pack_enc_rd_en,
  input  logic [NUM_SLICES-1:0][AXIS_DATA_W-1:0] enc_pack_rd_data,
  output logic [NUM_SLICES-1:0]                  pack_enc_chunk_pop,
  output logic                                   m_axis_tvalid,
  input  logic                                   m_axis_tready,
  output logic [AXIS_DATA_W-1:0]                 m_axis_tdata,
  output logic [AXIS_KEEP_W-1:0]                 m_axis_tkeep,
  output logic                                   m_axis_tlast,
  output logic [AXIS_USER_W-1:0]                 m_axis_tuser,
  output logic                                   pack_regs_frame_done
);
endmodule
