// =============================================================================
// vgm_pose_checker.sv : pose intake and line stream assertions
// =============================================================================
module vgm_pose_checker
  import vgm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pose_valid,
    input logic                       pose_ready,
    input logic                       pose_eye,
    input logic        [NUM_EYES-1:0] regs_pose_enable,
    input logic        [NUM_EYES-1:0] table_full,
    input logic        [NUM_EYES-1:0] store,
    input logic                       accept,
    input logic                       reject,
    input logic        [NUM_EYES-1:0] job_valid_s1,
    input logic        [NUM_EYES-1:0] band_push_ready,
    input logic        [NUM_EYES-1:0] pose_coord_line_valid,
    input logic        [NUM_EYES-1:0] coord_pose_line_ready,
    input coord_line_t [NUM_EYES-1:0] pose_coord_line,
    input logic        [NUM_EYES-1:0] pose_coord_flip_valid,
    input logic        [NUM_EYES-1:0] pose_coord_flip_new,
    input logic        [NUM_EYES-1:0] pose_regs_reject
);

  // Ready
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pose_ready);

  // No transfer in the first cycle after the release, which some flops may see
  // a cycle late
  a_ready_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !pose_ready);

  a_ready_low_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pose_ready && $past(rst_n) |-> table_full[pose_eye] && regs_pose_enable[pose_eye]);

  a_store_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store));

  a_store_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (store != '0) |-> accept && !reject && regs_pose_enable[pose_eye]);

  // Rejections
  a_reject_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (pose_regs_reject != '0) |-> $past(
      pose_valid && pose_ready && reject
  ));

  a_reject_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pose_regs_reject));

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    // Band queue never overflows within the stated band backlog
    a_band_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_valid_s1[eye] |-> band_push_ready[eye]);

    // Line stream
    a_line_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      pose_coord_line_valid[eye] && !coord_pose_line_ready[eye] |=>
      pose_coord_line_valid[eye] && $stable(
        pose_coord_line[eye]
    ));

    a_line_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      pose_coord_line_valid[eye] && coord_pose_line_ready[eye] &&
      (pose_coord_line[eye].line_in_band != LINE_IN_BAND_W'(BAND_LINES - 1)) |=>
      pose_coord_line_valid[eye] &&
      (pose_coord_line[eye].line_in_band == $past(
        pose_coord_line[eye].line_in_band
    ) + 1'b1));

    // Flip homography
    a_flip_new_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      pose_coord_flip_new[eye] |-> pose_coord_flip_valid[eye]);
  end

endmodule

bind vgm_pose vgm_pose_checker u_pose_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pose_valid           (pose_valid),
    .pose_ready           (pose_ready),
    .pose_eye             (pose_eye),
    .regs_pose_enable     (regs_pose_enable),
    .table_full           (table_full),
    .store                (store),
    .accept               (accept),
    .reject               (reject),
    .job_valid_s1         (job_valid_s1_q),
    .band_push_ready      (band_push_ready),
    .pose_coord_line_valid(pose_coord_line_valid),
    .coord_pose_line_ready(coord_pose_line_ready),
    .pose_coord_line      (pose_coord_line),
    .pose_coord_flip_valid(pose_coord_flip_valid),
    .pose_coord_flip_new  (pose_coord_flip_new),
    .pose_regs_reject     (pose_regs_reject)
);
