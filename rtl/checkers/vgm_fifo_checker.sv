// =============================================================================
// vgm_fifo_checker.sv : FIFO occupancy and handshake assertions
// =============================================================================
module vgm_fifo_checker #(
  parameter int unsigned DEPTH = 4,
  localparam int unsigned CW   = $clog2(DEPTH + 1)
) (
  input logic          clk,
  input logic          rst_n,
  input logic          push_valid,
  input logic          push_ready,
  input logic          pop_valid,
  input logic          pop_ready,
  input logic [CW-1:0] fifo_count
);

  a_count_bound: assert property (@(posedge clk) disable iff (!rst_n)
    fifo_count <= CW'(DEPTH));

  a_no_pop_empty: assert property (@(posedge clk) disable iff (!rst_n)
    (fifo_count == '0) |-> !pop_valid);

  a_no_push_full: assert property (@(posedge clk) disable iff (!rst_n)
    (fifo_count == CW'(DEPTH)) |-> !push_ready);

  a_count_step: assert property (@(posedge clk) disable iff (!rst_n)
    (push_valid && push_ready && !(pop_valid && pop_ready)) |=> fifo_count == $past(fifo_count) + 1'b1);

endmodule

bind vgm_fifo vgm_fifo_checker #(
  .DEPTH(DEPTH)
) u_fifo_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .push_valid(push_valid),
  .push_ready(push_ready),
  .pop_valid (pop_valid),
  .pop_ready (pop_ready),
  .fifo_count(fifo_count)
);
