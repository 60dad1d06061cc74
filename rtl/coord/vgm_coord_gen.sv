// =============================================================================
// vgm_coord_gen.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_coord_gen
  import vgm_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  pose_coord_job_valid,
  input  coord_job_t            pose_coord_job,
  output logic                  coord_mesh_line_valid,
  output logic [LINE_W-1:0]     coord_mesh_line,
  output logic                  coord_mesh_frame_parity,
  input  logic                  mesh_coord_ready,
  output logic                  coord_mesh_rd_en,
  output logic                  coord_mesh_rd_lower,
  output logic [MESH_COL_W-1:0] coord_mesh_rd_col,
  input  mesh_vertex_t          mesh_coord_rd_vertex,
  input  logic                  mesh_coord_rd_error,
  output logic                  coord_cache_valid,
  input  logic                  cache_coord_ready,
  output coord_pair_t           coord_cache_pair,
  input  logic                  lb_coord_abort,
  input  logic [LINE_W-1:0]     lb_coord_abort_line,
  output logic                  coord_timing_line_valid,
  output logic [LINE_W-1:0]     coord_timing_line
);
endmodule
