// =============================================================================
// vgm_filter_checker.sv : filter handshake and reservation assertions
// =============================================================================
module vgm_filter_checker
  import vgm_pkg::*;
#(
  parameter int unsigned OUT_DEPTH = 6,
  localparam int unsigned OCC_W    = $clog2(OUT_DEPTH + 1)
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      cache_filter_valid,
  input logic                      filter_cache_ready,
  input cache_window_t             cache_filter_window,
  input logic                      filter_lb_valid,
  input logic                      lb_filter_ready,
  input pixel_pair_t               filter_lb_pair,
  input logic                      pair_push,
  input logic                      out_push_ready,
  input logic          [OCC_W-1:0] out_reserved_q,
  input logic          [OCC_W-1:0] out_count
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // From the second edge in reset, because a reset present from time zero
  // gives the flops no falling edge before the first clock.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !filter_cache_ready && !filter_lb_valid);

  // ---------------------------------------------------------------------------
  // Cache side, checked as a source
  // ---------------------------------------------------------------------------
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_filter_valid && !filter_cache_ready |=> cache_filter_valid);

  a_in_window_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_filter_valid && !filter_cache_ready |=> $stable(
      cache_filter_window
  ));

  // ---------------------------------------------------------------------------
  // Line-buffer side
  // ---------------------------------------------------------------------------
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_lb_valid && !lb_filter_ready |=> filter_lb_valid);

  a_out_pair_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_lb_valid && !lb_filter_ready |=> $stable(
      filter_lb_pair
  ));

  // ---------------------------------------------------------------------------
  // Output reservation
  // ---------------------------------------------------------------------------
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> out_push_ready);

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_reserved_q <= OCC_W'(OUT_DEPTH));

  a_reserved_covers_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= out_reserved_q);

  // The cache sees backpressure only when pairs are waiting for the line buffer.
  a_ready_only_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !filter_cache_ready && $past(
      rst_n
  ) |-> out_reserved_q == OCC_W'(OUT_DEPTH));

  c_in_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) cache_filter_valid && !filter_cache_ready);

  c_out_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) filter_lb_valid && !lb_filter_ready);

endmodule

bind vgm_filter vgm_filter_checker #(
  .OUT_DEPTH(OUT_DEPTH)
) u_filter_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .cache_filter_valid (cache_filter_valid),
  .filter_cache_ready (filter_cache_ready),
  .cache_filter_window(cache_filter_window),
  .filter_lb_valid    (filter_lb_valid),
  .lb_filter_ready    (lb_filter_ready),
  .filter_lb_pair     (filter_lb_pair),
  .pair_push          (pair_push),
  .out_push_ready     (out_push_ready),
  .out_reserved_q     (out_reserved_q),
  .out_count          (out_count)
);
