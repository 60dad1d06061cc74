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
  input logic          [      1:0] filter_lb_poison,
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
  ) && $stable(
      filter_lb_poison
  ));

  // ---------------------------------------------------------------------------
  // Poisoned pixels
  // ---------------------------------------------------------------------------
  // A pixel is poisoned when the last window serving one of its footprints
  // has that channel valid and poisoned. Expected flags of accepted pairs
  // wait in a queue until the pair leaves.
  localparam int unsigned EXPECT_NUM = 16;
  localparam int unsigned EXPECT_W = $clog2(EXPECT_NUM);

  logic [FOOTPRINTS-1:0] open_poison_q;
  logic                  open_q;
  logic [FOOTPRINTS-1:0] window_poison;
  logic [           1:0] expect_q       [EXPECT_NUM];
  logic [  EXPECT_W-1:0] expect_wr_q;
  logic [  EXPECT_W-1:0] expect_rd_q;
  logic [    EXPECT_W:0] expect_count_q;
  logic                  in_fire;
  logic                  out_fire;

  assign in_fire  = cache_filter_valid && filter_cache_ready;
  assign out_fire = filter_lb_valid && lb_filter_ready;

  always_comb begin
    for (int f = 0; f < FOOTPRINTS; f++) begin
      window_poison[f] = open_q ? open_poison_q[f] : 1'b0;
      if (cache_filter_window.sel[f].serve) begin
        window_poison[f] = cache_filter_window.chan_valid[f] && cache_filter_window.poison[f];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      open_poison_q  <= '0;
      expect_wr_q    <= '0;
      expect_rd_q    <= '0;
      expect_count_q <= '0;
    end else begin
      if (in_fire) begin
        open_q        <= !cache_filter_window.last;
        open_poison_q <= window_poison;
        if (cache_filter_window.last) begin
          expect_q[expect_wr_q] <= {|window_poison[5:3], |window_poison[2:0]};
          expect_wr_q           <= expect_wr_q + 1'b1;
        end
      end
      if (out_fire) begin
        expect_rd_q <= expect_rd_q + 1'b1;
      end
      expect_count_q <= expect_count_q + (EXPECT_W + 1)'(in_fire && cache_filter_window.last) -
                        (EXPECT_W + 1)'(out_fire);
    end
  end

  a_expect_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(expect_count_q) <= EXPECT_NUM);

  a_out_expected :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> (expect_count_q != '0));

  a_out_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire |-> (filter_lb_poison == expect_q[expect_rd_q]));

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
  .filter_lb_poison   (filter_lb_poison),
  .pair_push          (pair_push),
  .out_push_ready     (out_push_ready),
  .out_reserved_q     (out_reserved_q),
  .out_count          (out_count)
);
