// =============================================================================
// vgm_mesh_fetch.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_mesh_fetch
  import vgm_pkg::*;
#(
  parameter logic EYE = 1'b0
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  timing_mesh_rollover,
  input  frame_cfg_t            timing_mesh_frame,
  output logic                  mesh_axi_req_valid,
  input  logic                  axi_mesh_req_ready,
  output mesh_req_t             mesh_axi_req,
  input  logic                  axi_mesh_beat_valid,
  input  mesh_beat_t            axi_mesh_beat,
  input  logic                  coord_mesh_line_valid,
  input  logic [LINE_W-1:0]     coord_mesh_line,
  input  logic                  coord_mesh_frame_parity,
  output logic                  mesh_coord_ready,
  input  logic                  coord_mesh_rd_en,
  input  logic                  coord_mesh_rd_lower,
  input  logic [MESH_COL_W-1:0] coord_mesh_rd_col,
  output mesh_vertex_t          mesh_coord_rd_vertex,
  output logic                  mesh_coord_rd_error,
  output logic                  mesh_regs_error
);
endmodule
