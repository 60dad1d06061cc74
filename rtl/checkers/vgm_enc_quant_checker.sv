// =============================================================================
// vgm_enc_quant_checker.sv : budget guard and mode decision assertions
// =============================================================================
module vgm_enc_quant_checker
  import vgm_enc_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     decide,
  input logic        [       1:0] mode,
  input logic        [COST_W-1:0] cost,
  input logic        [COST_W-1:0] pred_cost,
  input logic signed [BITS_W-1:0] rate_limit_q,
  input logic        [COST_W-1:0] rate_mid_cost_q
);

  localparam int unsigned GROUP_BITS_MAX = 151;

  // Every group fits the guard limit, so no line passes its chunk
  a_cost_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> ($signed(
      BITS_W'(cost)
  ) <= rate_limit_q));

  a_cost_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide |-> (cost <= COST_W'(GROUP_BITS_MAX)));

  // Predicted is taken whenever it fits and is no dearer than midpoint
  a_predicted_preferred :
  assert property (@(posedge clk) disable iff (!rst_n) decide && (mode == MODE_MID) |-> ($signed(
      BITS_W'(pred_cost)
  ) > rate_limit_q) || (pred_cost > rate_mid_cost_q));

endmodule

bind vgm_enc_quant vgm_enc_quant_checker u_quant_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .decide         (decide),
  .mode           (mode),
  .cost           (cost),
  .pred_cost      (pred_cost),
  .rate_limit_q   (rate_limit_q),
  .rate_mid_cost_q(rate_mid_cost_q)
);
