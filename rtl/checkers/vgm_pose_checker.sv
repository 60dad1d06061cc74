// =============================================================================
// vgm_pose_checker.sv : pose intake and job pipeline assertions
// =============================================================================
module vgm_pose_checker
  import vgm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                pose_valid,
    input logic                pose_ready,
    input logic                pose_eye,
    input logic [NUM_EYES-1:0] table_full,
    input logic [NUM_EYES-1:0] store,
    input logic                accept,
    input logic                reject,
    input logic [NUM_EYES-1:0] timing_pose_job_valid,
    input logic [NUM_EYES-1:0] pose_coord_job_valid,
    input logic [NUM_EYES-1:0] pose_regs_reject
);

  // Ready
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pose_ready);

  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n) pose_ready == !table_full[pose_eye] || $past(
      !rst_n
  ));

  a_store_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (store != '0) |-> accept && !reject && !table_full[pose_eye]);

  a_store_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store));

  // Rejections
  a_reject_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (pose_regs_reject != '0) |-> $past(
      pose_valid && pose_ready && reject
  ));

  a_reject_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pose_regs_reject));

  // Job latency
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    a_job_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      timing_pose_job_valid[eye] |-> ##2 pose_coord_job_valid[eye]);

    a_job_source :
    assert property (@(posedge clk) disable iff (!rst_n) pose_coord_job_valid[eye] |-> $past(
        timing_pose_job_valid[eye], 2
    ));
  end

endmodule

bind vgm_pose vgm_pose_checker u_pose_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pose_valid           (pose_valid),
    .pose_ready           (pose_ready),
    .pose_eye             (pose_eye),
    .table_full           (table_full),
    .store                (store),
    .accept               (accept),
    .reject               (reject),
    .timing_pose_job_valid(timing_pose_job_valid),
    .pose_coord_job_valid (pose_coord_job_valid),
    .pose_regs_reject     (pose_regs_reject)
);
