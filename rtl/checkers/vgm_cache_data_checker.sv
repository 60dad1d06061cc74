// =============================================================================
// vgm_cache_data_checker.sv : data stage ordering and output handshake
// =============================================================================
module vgm_cache_data_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    input logic                         rst_n,
    input logic                         mr_write,
    input logic          [BANK_NUM-1:0] bank_read,
    input queue_entry_t                 head,
    input logic          [  BANK_W-1:0] mr_bank_q,
    input logic          [   WAY_W-1:0] mr_way_q,
    input logic          [BANK_NUM-1:0] tag_data_query_busy,
    input logic          [BANK_NUM-1:0] forward,
    input logic                         d1_valid_q,
    input logic                         out_push_ready,
    input logic                         cache_filter_valid,
    input logic                         filter_cache_ready,
    input cache_window_t                cache_filter_window

    /* verilator lint_on UNUSEDSIGNAL */
);

  a_move_row_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    mr_write |-> !(bank_read[mr_bank_q] && (head.line[mr_bank_q].way == mr_way_q)));

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    a_read_filled :
    assert property (@(posedge clk) disable iff (!rst_n) bank_read[b] |-> !tag_data_query_busy[b]);

    a_forward_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (forward[b] && head.need[b]) |-> tag_data_query_busy[b]);
  end

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid_q |-> out_push_ready);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_filter_valid && !filter_cache_ready) |=>
      (cache_filter_valid && $stable(
      cache_filter_window
  )));

endmodule

bind vgm_cache_data vgm_cache_data_checker u_data_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .mr_write           (mr_write),
    .bank_read          (bank_read),
    .head               (head),
    .mr_bank_q          (mr_bank_q),
    .mr_way_q           (mr_way_q),
    .tag_data_query_busy(tag_data_query_busy),
    .forward            (forward),
    .d1_valid_q         (d1_valid_q),
    .out_push_ready     (out_push_ready),
    .cache_filter_valid (cache_filter_valid),
    .filter_cache_ready (filter_cache_ready),
    .cache_filter_window(cache_filter_window)
);
