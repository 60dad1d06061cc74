// =============================================================================
// vgm_cache_tag_checker.sv : victim legality, merging and pin limits
// =============================================================================
module vgm_cache_tag_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        clk,
    input logic                        rst_n,
    input logic         [BANK_NUM-1:0] tag_mshr_alloc,
    input mshr_info_t   [BANK_NUM-1:0] tag_mshr_alloc_info,
    input logic                        tag_queue_valid,
    input queue_entry_t                tag_queue_entry,
    input logic                        data_queue_pop,
    input queue_entry_t                queue_data_entry,
    input logic                        data_tag_filled,
    input logic         [  BANK_W-1:0] data_tag_filled_bank,
    input logic         [   SET_W-1:0] data_tag_filled_set,
    input logic         [   WAY_W-1:0] data_tag_filled_way
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Shadow of queued references and outstanding fills per line
  // ---------------------------------------------------------------------------
  logic [BANK_NUM-1:0][SET_NUM-1:0][WAY_NUM-1:0][QCOUNT_W+1:0] refs_q;
  logic [BANK_NUM-1:0][SET_NUM-1:0][WAY_NUM-1:0][QCOUNT_W+1:0] refs_next;
  logic [BANK_NUM-1:0][SET_NUM-1:0][WAY_NUM-1:0]               pending_q;

  // Every channel that names a line counts, so merged tiles count twice
  always_comb begin
    refs_next = refs_q;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_queue_valid && tag_queue_entry.need[c][b]) begin
          refs_next[b][tag_queue_entry.line[c][b].set][tag_queue_entry.line[c][b].way] =
              refs_next[b][tag_queue_entry.line[c][b].set][tag_queue_entry.line[c][b].way] + 1'b1;
        end
        if (data_queue_pop && queue_data_entry.need[c][b]) begin
          refs_next[b][queue_data_entry.line[c][b].set][queue_data_entry.line[c][b].way] =
              refs_next[b][queue_data_entry.line[c][b].set][queue_data_entry.line[c][b].way] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        for (int s = 0; s < SET_NUM; s++) begin
          for (int w = 0; w < WAY_NUM; w++) begin
            refs_q[b][s][w]    <= '0;
            pending_q[b][s][w] <= 1'b0;
          end
        end
      end
    end else begin
      refs_q <= refs_next;
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_mshr_alloc[b]) begin
          pending_q[b][tag_mshr_alloc_info[b].set][tag_mshr_alloc_info[b].way] <= 1'b1;
        end
      end
      if (data_tag_filled) begin
        pending_q[data_tag_filled_bank][data_tag_filled_set][data_tag_filled_way] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Victims
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    a_victim_unreferenced :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_mshr_alloc[b] |-> (refs_q[b][tag_mshr_alloc_info[b].set][tag_mshr_alloc_info[b].way] == '0));

    a_victim_no_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_mshr_alloc[b] |-> !pending_q[b][tag_mshr_alloc_info[b].set][tag_mshr_alloc_info[b].way]);

    a_filled_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      (data_tag_filled && (data_tag_filled_bank == BANK_W'(b))) |->
        pending_q[b][data_tag_filled_set][data_tag_filled_way]);

  end

endmodule

bind vgm_texel_cache vgm_cache_tag_checker u_tag_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tag_mshr_alloc      (tag_mshr_alloc),
    .tag_mshr_alloc_info (tag_mshr_alloc_info),
    .tag_queue_valid     (tag_queue_valid),
    .tag_queue_entry     (tag_queue_entry),
    .data_queue_pop      (data_queue_pop),
    .queue_data_entry    (queue_data_entry),
    .data_tag_filled     (data_tag_filled),
    .data_tag_filled_bank(data_tag_filled_bank),
    .data_tag_filled_set (data_tag_filled_set),
    .data_tag_filled_way (data_tag_filled_way)
);
