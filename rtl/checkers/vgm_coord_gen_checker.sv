// =============================================================================
// vgm_coord_gen_checker.sv : coordinate generator protocol assertions
// =============================================================================
module vgm_coord_gen_checker
  import vgm_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     pose_coord_job_valid,
  input logic                     job_push_ready,
  input logic        [       2:0] job_count,
  input logic                     setup_cell_push,
  input logic                     cell_push_ready,
  input logic                     coord_mesh_line_valid,
  input logic        [LINE_W-1:0] coord_mesh_line,
  input logic                     coord_mesh_frame_parity,
  input logic                     mesh_coord_ready,
  input logic                     coord_mesh_rd_en,
  input logic                     coord_cache_valid,
  input logic                     cache_coord_ready,
  input coord_pair_t              coord_cache_pair,
  input logic                     xform_start,
  input logic                     xform_running
);

  // ---------------------------------------------------------------------------
  // Pair output
  // ---------------------------------------------------------------------------
  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_valid && !cache_coord_ready |=> coord_cache_valid);

  a_pair_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_valid && !cache_coord_ready |=> coord_cache_pair == $past(
      coord_cache_pair
  ));

  a_pair_even :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_valid |-> !coord_cache_pair.tag.x[0]);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  a_job_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pose_coord_job_valid |-> job_push_ready);

  a_job_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= 3'd4);

  a_cell_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) setup_cell_push |-> cell_push_ready);

  a_xform_single :
  assert property (@(posedge clk) disable iff (!rst_n) xform_start |-> !xform_running);

  // ---------------------------------------------------------------------------
  // Mesh line request
  // ---------------------------------------------------------------------------
  a_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_mesh_rd_en |-> coord_mesh_line_valid && mesh_coord_ready);

  a_read_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_mesh_rd_en |-> (coord_mesh_line == $past(
      coord_mesh_line
  )) && (coord_mesh_frame_parity == $past(
      coord_mesh_frame_parity
  )) && (coord_mesh_line == $past(
      coord_mesh_line, 2
  )) && (coord_mesh_frame_parity == $past(
      coord_mesh_frame_parity, 2
  )));

  a_line_valid_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_mesh_line_valid |=> coord_mesh_line_valid);

endmodule

bind vgm_coord_gen vgm_coord_gen_checker u_coord_gen_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .pose_coord_job_valid   (pose_coord_job_valid),
  .job_push_ready         (job_push_ready),
  .job_count              (job_count),
  .setup_cell_push        (setup_cell_push),
  .cell_push_ready        (cell_push_ready),
  .coord_mesh_line_valid  (coord_mesh_line_valid),
  .coord_mesh_line        (coord_mesh_line),
  .coord_mesh_frame_parity(coord_mesh_frame_parity),
  .mesh_coord_ready       (mesh_coord_ready),
  .coord_mesh_rd_en       (coord_mesh_rd_en),
  .coord_cache_valid      (coord_cache_valid),
  .cache_coord_ready      (cache_coord_ready),
  .coord_cache_pair       (coord_cache_pair),
  .xform_start            (u_setup.qpos_valid_q),
  .xform_running          (u_setup.xform_running_q)
);
