// =============================================================================
// vgm_coord_mesh_harness.sv : mesh fetcher and coordinate generator together
// =============================================================================
module vgm_coord_mesh_harness
  import vgm_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  input  logic        timing_mesh_rollover,
  input  frame_cfg_t  timing_mesh_frame,
  input  logic        pose_coord_line_valid,
  output logic        coord_pose_line_ready,
  input  coord_line_t pose_coord_line,
  output logic        mesh_axi_req_valid,
  input  logic        axi_mesh_req_ready,
  output mesh_req_t   mesh_axi_req,
  input  logic        axi_mesh_beat_valid,
  input  mesh_beat_t  axi_mesh_beat,
  output logic        coord_cache_valid,
  input  logic        cache_coord_ready,
  output coord_pair_t coord_cache_pair,
  output logic        coord_cache_trace_valid,
  input  logic        cache_coord_trace_ready,
  output trace_seg_t  coord_cache_trace,
  output logic        mesh_regs_error
);

  logic                           coord_mesh_line_valid;
  logic         [     LINE_W-1:0] coord_mesh_line;
  logic         [FRAME_TAG_W-1:0] coord_mesh_frame_tag;
  logic                           mesh_coord_ready;
  logic                           coord_mesh_trace_line_valid;
  logic         [     LINE_W-1:0] coord_mesh_trace_line;
  logic         [FRAME_TAG_W-1:0] coord_mesh_trace_frame_tag;
  logic                           mesh_coord_trace_ready;
  logic                           coord_mesh_rd_en;
  logic                           coord_mesh_rd_trace;
  logic                           coord_mesh_rd_lower;
  logic         [ MESH_COL_W-1:0] coord_mesh_rd_col;
  mesh_vertex_t                   mesh_coord_rd_vertex;
  logic                           mesh_coord_rd_error;
  // The deadline slack is not modeled here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           coord_timing_line_valid;
  logic         [     LINE_W-1:0] coord_timing_line;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_mesh_fetch u_mesh_fetch (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .timing_mesh_rollover       (timing_mesh_rollover),
    .timing_mesh_frame          (timing_mesh_frame),
    .mesh_axi_req_valid         (mesh_axi_req_valid),
    .axi_mesh_req_ready         (axi_mesh_req_ready),
    .mesh_axi_req               (mesh_axi_req),
    .axi_mesh_beat_valid        (axi_mesh_beat_valid),
    .axi_mesh_beat              (axi_mesh_beat),
    .coord_mesh_line_valid      (coord_mesh_line_valid),
    .coord_mesh_line            (coord_mesh_line),
    .coord_mesh_frame_tag       (coord_mesh_frame_tag),
    .mesh_coord_ready           (mesh_coord_ready),
    .coord_mesh_trace_line_valid(coord_mesh_trace_line_valid),
    .coord_mesh_trace_line      (coord_mesh_trace_line),
    .coord_mesh_trace_frame_tag (coord_mesh_trace_frame_tag),
    .mesh_coord_trace_ready     (mesh_coord_trace_ready),
    .coord_mesh_rd_en           (coord_mesh_rd_en),
    .coord_mesh_rd_trace        (coord_mesh_rd_trace),
    .coord_mesh_rd_lower        (coord_mesh_rd_lower),
    .coord_mesh_rd_col          (coord_mesh_rd_col),
    .mesh_coord_rd_vertex       (mesh_coord_rd_vertex),
    .mesh_coord_rd_error        (mesh_coord_rd_error),
    .mesh_regs_error            (mesh_regs_error)
  );

  vgm_coord_gen u_coord_gen (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .regs_coord_lookahead       (4'd3),
    .pose_coord_peek_valid      (1'b0),
    .pose_coord_peek_hom        ('0),
    .pose_coord_flip_valid      (1'b0),
    .pose_coord_flip_hom        ('0),
    .pose_coord_flip_new        (1'b0),
    .timing_flip_valid          (1'b0),
    .timing_flip_band           ('0),
    .timing_flip_src            ('0),
    .timing_frame_start         (1'b0),
    .timing_rollover            (1'b0),
    .timing_frame_cfg           ('0),
    .timing_frame_src           ('0),
    .pose_coord_line_valid      (pose_coord_line_valid),
    .coord_pose_line_ready      (coord_pose_line_ready),
    .pose_coord_line            (pose_coord_line),
    .coord_mesh_line_valid      (coord_mesh_line_valid),
    .coord_mesh_line            (coord_mesh_line),
    .coord_mesh_frame_tag       (coord_mesh_frame_tag),
    .mesh_coord_ready           (mesh_coord_ready),
    .coord_mesh_trace_line_valid(coord_mesh_trace_line_valid),
    .coord_mesh_trace_line      (coord_mesh_trace_line),
    .coord_mesh_trace_frame_tag (coord_mesh_trace_frame_tag),
    .mesh_coord_trace_ready     (mesh_coord_trace_ready),
    .coord_mesh_rd_en           (coord_mesh_rd_en),
    .coord_mesh_rd_trace        (coord_mesh_rd_trace),
    .coord_mesh_rd_lower        (coord_mesh_rd_lower),
    .coord_mesh_rd_col          (coord_mesh_rd_col),
    .mesh_coord_rd_vertex       (mesh_coord_rd_vertex),
    .mesh_coord_rd_error        (mesh_coord_rd_error),
    .coord_cache_valid          (coord_cache_valid),
    .cache_coord_ready          (cache_coord_ready),
    .coord_cache_pair           (coord_cache_pair),
    .coord_cache_trace_valid    (coord_cache_trace_valid),
    .cache_coord_trace_ready    (cache_coord_trace_ready),
    .coord_cache_trace          (coord_cache_trace),
    .lb_coord_abort             (1'b0),
    .lb_coord_abort_line        ('0),
    .coord_timing_line_valid    (coord_timing_line_valid),
    .coord_timing_line          (coord_timing_line)
  );

endmodule
