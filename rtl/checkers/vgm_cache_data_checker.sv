// =============================================================================
// vgm_cache_data_checker.sv : data stage ordering and output handshake
// =============================================================================
module vgm_cache_data_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                           clk,
    input logic                                           rst_n,
    input logic          [NUM_CHANNELS-1:0]               mr_write,
    input logic          [NUM_CHANNELS-1:0][BANK_NUM-1:0] array_read,
    input queue_entry_t                                   head,
    input logic          [      BANK_W-1:0]               mr_bank_q,
    input logic          [NUM_CHANNELS-1:0][BANK_NUM-1:0] tag_data_query_busy,
    input logic          [NUM_CHANNELS-1:0][BANK_NUM-1:0] forward,
    input logic                                           data_fill_re,
    input logic                                           mr_valid_q,
    input logic                                           mr_done,
    input logic                                           d1_valid_q,
    input logic                                           out_push_ready,
    input logic                                           cache_filter_valid,
    input logic                                           filter_cache_ready,
    input cache_window_t                                  cache_filter_window,
    input logic          [             1:0]               cache_regs_poisoned_pixels
    /* verilator lint_on UNUSEDSIGNAL */
);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_move_array_free :
    assert property (@(posedge clk) disable iff (!rst_n) mr_write[c] |-> !array_read[c][mr_bank_q]);

    for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
      a_read_filled :
      assert property (@(posedge clk) disable iff (!rst_n)
        array_read[c][b] |-> !tag_data_query_busy[c][b]);

      a_forward_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
        (forward[c][b] && head.need[c][b]) |-> tag_data_query_busy[c][b]);
    end
  end

  // One fill-buffer line read at a time, and only into a free move register
  a_one_move :
  assert property (@(posedge clk) disable iff (!rst_n) data_fill_re |-> (!mr_valid_q || mr_done));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid_q |-> out_push_ready);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_filter_valid && !filter_cache_ready) |=>
      (cache_filter_valid && $stable(
      cache_filter_window
  )));

  a_poison_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) (cache_regs_poisoned_pixels != '0) |-> $past(
      cache_filter_valid && filter_cache_ready && cache_filter_window.last
  ));

  // A count of the two pixels of one pair
  a_poison_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) cache_regs_poisoned_pixels != 2'd3);

endmodule

bind vgm_cache_data vgm_cache_data_checker u_data_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .mr_write                  (mr_write),
    .array_read                (array_read),
    .head                      (head),
    .mr_bank_q                 (mr_bank_q),
    .tag_data_query_busy       (tag_data_query_busy),
    .forward                   (forward),
    .data_fill_re              (data_fill_re),
    .mr_valid_q                (mr_valid_q),
    .mr_done                   (mr_done),
    .d1_valid_q                (d1_valid_q),
    .out_push_ready            (out_push_ready),
    .cache_filter_valid        (cache_filter_valid),
    .filter_cache_ready        (filter_cache_ready),
    .cache_filter_window       (cache_filter_window),
    .cache_regs_poisoned_pixels(cache_regs_poisoned_pixels)
);
