// =============================================================================
// vgm_enc_rate_ctl_checker.sv : rate control range assertions
// =============================================================================
module vgm_enc_rate_ctl_checker
  import vgm_enc_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input phase_t                    group_phase_q,
  input logic        [COUNT_W-1:0] group_count,
  input logic        [   QP_W-1:0] rate_qp_q,
  input logic signed [ BITS_W-1:0] rate_limit_q,
  input logic signed [ BITS_W-1:0] fullness_q
);

  // 10 bpp at the specification's widest slice of 540 pixels
  localparam int FULLNESS_MAX = 5400;

  // The reserve leaves room for a midpoint group at qp 12, so a midpoint qp
  // always exists
  a_reserve_held :
  assert property (@(posedge clk) disable iff (!rst_n) group_phase_q[PH_C1] |-> (BITS_W'(mid_cost(
      QP_W'(QP_MAX), group_count
  )) <= rate_limit_q));

  a_qp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_phase_q[PH_C0] |-> (rate_qp_q <= QP_W'(QP_MAX)));

  a_fullness_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fullness_q <= BITS_W'(FULLNESS_MAX)) && (fullness_q >= -BITS_W'(FULLNESS_MAX)));

endmodule

bind vgm_enc_rate_ctl vgm_enc_rate_ctl_checker u_rate_ctl_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .group_phase_q(group_phase_q),
  .group_count  (group_data_q.count),
  .rate_qp_q    (rate_qp_q),
  .rate_limit_q (rate_limit_q),
  .fullness_q   (fullness_q)
);
