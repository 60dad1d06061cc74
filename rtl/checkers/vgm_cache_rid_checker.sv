// =============================================================================
// vgm_cache_rid_checker.sv : read IDs, fill slots and their free lists
// =============================================================================
module vgm_cache_rid_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                     clk,
    input logic                                     rst_n,
    input logic       [RCOUNT_W-1:0]                rid_tag_rid_count,
    input logic       [SCOUNT_W-1:0]                rid_tag_slot_count,
    input logic       [BANK_NUM-1:0][   SLOT_W-1:0] rid_tag_free_slot,
    input logic       [BANK_NUM-1:0]                tag_rid_alloc,
    input alloc_t     [BANK_NUM-1:0]                tag_rid_alloc_info,
    input logic       [BANK_NUM-1:0][          1:0] alloc_rank,
    input logic       [BANK_NUM-1:0][READ_ID_W-1:0] alloc_rid,
    input logic                                     cache_axi_fill_valid,
    input logic                                     axi_cache_fill_ready,
    input fill_req_t                                cache_axi_fill,
    input logic                                     axi_cache_beat_valid,
    input fill_beat_t                               axi_cache_beat,
    input logic       [SLOT_NUM-1:0]                rid_data_slot_complete,
    input logic                                     data_rid_slot_free,
    input logic       [  SLOT_W-1:0]                data_rid_slot_free_id
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    RID_FREE,
    RID_ALLOCATED,
    RID_ISSUED,
    RID_FIRST_BEAT
  } rid_state_e;

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  rid_state_e [READ_ID_NUM-1:0] rid_state_q;
  logic       [READ_ID_NUM-1:0] rid_in_list_q;
  logic       [   SLOT_NUM-1:0] slot_held_q;
  logic       [   SLOT_NUM-1:0] slot_in_list_q;
  logic                         fill_take;
  logic       [  READ_ID_W-1:0] beat_rid;

  assign fill_take = cache_axi_fill_valid && axi_cache_fill_ready;
  assign beat_rid  = axi_cache_beat.rid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < READ_ID_NUM; r++) begin
        rid_state_q[r] <= RID_FREE;
      end
      rid_in_list_q  <= '1;
      slot_held_q    <= '0;
      slot_in_list_q <= '1;
    end else begin
      if (fill_take) begin
        rid_state_q[cache_axi_fill.rid] <= RID_ISSUED;
      end
      if (axi_cache_beat_valid) begin
        if (axi_cache_beat.beat) begin
          rid_state_q[beat_rid]   <= RID_FREE;
          rid_in_list_q[beat_rid] <= 1'b1;
        end else begin
          rid_state_q[beat_rid] <= RID_FIRST_BEAT;
        end
      end
      if (data_rid_slot_free) begin
        slot_held_q[data_rid_slot_free_id]    <= 1'b0;
        slot_in_list_q[data_rid_slot_free_id] <= 1'b1;
      end
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_rid_alloc[b]) begin
          rid_state_q[alloc_rid[b]]    <= RID_ALLOCATED;
          rid_in_list_q[alloc_rid[b]]  <= 1'b0;
          slot_held_q[tag_rid_alloc_info[b].slot] <= 1'b1;
          slot_in_list_q[tag_rid_alloc_info[b].slot] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free lists
  // ---------------------------------------------------------------------------
  // The lists hold exactly the free IDs, each once, so their counts match the
  // shadow and every ID taken or returned crosses the list once.
  a_rid_count :
  assert property (@(posedge clk) disable iff (!rst_n) rid_tag_rid_count == RCOUNT_W'($countones(
      rid_in_list_q
  )));

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) rid_tag_slot_count == SCOUNT_W'($countones(
      slot_in_list_q
  )));

  a_rid_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axi_cache_beat_valid && axi_cache_beat.beat) |-> !rid_in_list_q[beat_rid]);

  a_slot_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_rid_slot_free |-> (slot_held_q[data_rid_slot_free_id] &&
                            !slot_in_list_q[data_rid_slot_free_id]));

  a_slot_free_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_rid_slot_free |-> rid_data_slot_complete[data_rid_slot_free_id]);

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_alloc
    a_rid_taken_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_rid_alloc[b] |-> (rid_in_list_q[alloc_rid[b]] &&
                            (rid_state_q[alloc_rid[b]] == RID_FREE)));

    // A slot is never allocated again while it is held
    a_slot_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_rid_alloc[b] |-> (!slot_held_q[tag_rid_alloc_info[b].slot] &&
                            slot_in_list_q[tag_rid_alloc_info[b].slot]));

    a_slot_from_list :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_rid_alloc[b] |-> (tag_rid_alloc_info[b].slot == rid_tag_free_slot[alloc_rank[b]]));

    a_alloc_within_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_rid_alloc[b] |-> ((RCOUNT_W'(alloc_rank[b]) < rid_tag_rid_count) &&
                            (SCOUNT_W'(alloc_rank[b]) < rid_tag_slot_count)));
  end

  // ---------------------------------------------------------------------------
  // Fill requests and beats
  // ---------------------------------------------------------------------------
  // Each allocation issues exactly one request, and each ID carries one
  // two-beat burst at a time.
  a_one_request_per_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> (rid_state_q[cache_axi_fill.rid] == RID_ALLOCATED));

  a_beat_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axi_cache_beat_valid && !axi_cache_beat.beat) |-> (rid_state_q[beat_rid] == RID_ISSUED));

  a_last_beat_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axi_cache_beat_valid && axi_cache_beat.beat) |-> (rid_state_q[beat_rid] == RID_FIRST_BEAT));

  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_axi_fill_valid && !axi_cache_fill_ready) |=>
      (cache_axi_fill_valid && $stable(
      cache_axi_fill
  )));

endmodule

bind vgm_cache_rid vgm_cache_rid_checker u_rid_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rid_tag_rid_count     (rid_tag_rid_count),
    .rid_tag_slot_count    (rid_tag_slot_count),
    .rid_tag_free_slot     (rid_tag_free_slot),
    .tag_rid_alloc         (tag_rid_alloc),
    .tag_rid_alloc_info    (tag_rid_alloc_info),
    .alloc_rank            (alloc_rank),
    .alloc_rid             (alloc_rid),
    .cache_axi_fill_valid  (cache_axi_fill_valid),
    .axi_cache_fill_ready  (axi_cache_fill_ready),
    .cache_axi_fill        (cache_axi_fill),
    .axi_cache_beat_valid  (axi_cache_beat_valid),
    .axi_cache_beat        (axi_cache_beat),
    .rid_data_slot_complete(rid_data_slot_complete),
    .data_rid_slot_free    (data_rid_slot_free),
    .data_rid_slot_free_id (data_rid_slot_free_id)
);
