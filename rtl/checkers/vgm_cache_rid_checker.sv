// =============================================================================
// vgm_cache_rid_checker.sv : read IDs, fill slots and their free lists
// =============================================================================
module vgm_cache_rid_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    localparam int unsigned FLIP_IW  = $clog2(FLIP_RID_MAX),
    localparam int unsigned FCOUNT_W = $clog2(FLIP_RID_MAX + 1)
) (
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
    input logic       [  SLOT_W-1:0]                data_rid_slot_free_id,
    input logic       [RCOUNT_W-1:0]                rid_tag_flip_rid_count,
    input logic       [SCOUNT_W-1:0]                rid_tag_flip_slot_count,
    // free rings, request queues and per-ID state
    input logic       [READ_ID_NUM-1:0][READ_ID_W-1:0] rid_ring_q,
    input logic       [READ_ID_W-1:0]                  rid_head_q,
    input logic       [BANK_NUM-1:0][READ_ID_W-1:0]    rid_free,
    input logic       [SLOT_RING-1:0][SLOT_W-1:0]      slot_ring_q,
    input logic       [$clog2(SLOT_RING)-1:0]          slot_head_q,
    input logic       [READ_ID_NUM-1:0][READ_ID_W-1:0] demand_rid_q,
    input logic       [READ_ID_W-1:0]                  demand_head_q,
    input logic       [RCOUNT_W-1:0]                   demand_count_q,
    input logic       [FLIP_RID_MAX-1:0][READ_ID_W-1:0] flip_rid_q,
    input logic       [FLIP_IW-1:0]                    flip_head_q,
    input logic       [FCOUNT_W-1:0]                   flip_count_q,
    input logic                                        flip_pop,
    input logic                                        addr_valid_q,
    input logic                                        addr_flip_q,
    input logic       [READ_ID_W-1:0]                  addr_rid_q,
    input logic                                        prod_valid_q,
    input logic                                        prod_flip_q,
    input logic       [READ_ID_W-1:0]                  prod_rid_q,
    input logic                                        fill_valid_q,
    input fill_req_t                                   fill_q,
    input logic                                        flip_valid_q,
    input fill_req_t                                   flip_q,
    input logic       [READ_ID_NUM-1:0][SLOT_W-1:0]    rid_slot_q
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
  rid_state_e [READ_ID_NUM-1:0]             rid_state_q;
  logic       [READ_ID_NUM-1:0][SLOT_W-1:0] rid_owned_slot_q;
  logic       [READ_ID_NUM-1:0]             rid_flip_q;
  logic       [   SLOT_NUM-1:0]             slot_flip_q;
  logic       [   SLOT_NUM-1:0]             slot_filled_q;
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
      rid_owned_slot_q <= '0;
      rid_flip_q     <= '0;
      slot_flip_q    <= '0;
      slot_filled_q  <= '0;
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
          if (32'(rid_owned_slot_q[beat_rid]) < SLOT_NUM) begin
            slot_filled_q[rid_owned_slot_q[beat_rid]] <= 1'b1;
          end
        end else begin
          rid_state_q[beat_rid] <= RID_FIRST_BEAT;
        end
      end
      if (data_rid_slot_free && (32'(data_rid_slot_free_id) < SLOT_NUM)) begin
        slot_held_q[data_rid_slot_free_id]    <= 1'b0;
        slot_in_list_q[data_rid_slot_free_id] <= 1'b1;
        slot_filled_q[data_rid_slot_free_id]  <= 1'b0;
      end
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_rid_alloc[b]) begin
          rid_state_q[alloc_rid[b]]    <= RID_ALLOCATED;
          rid_in_list_q[alloc_rid[b]]  <= 1'b0;
          rid_owned_slot_q[alloc_rid[b]] <= tag_rid_alloc_info[b].slot;
          rid_flip_q[alloc_rid[b]]       <= tag_rid_alloc_info[b].flip;
        end
        if (tag_rid_alloc[b] && (32'(tag_rid_alloc_info[b].slot) < SLOT_NUM)) begin
          slot_flip_q[tag_rid_alloc_info[b].slot] <= tag_rid_alloc_info[b].flip;
          slot_filled_q[tag_rid_alloc_info[b].slot] <= 1'b0;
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
  // Free ring contents
  // ---------------------------------------------------------------------------
  // Copies of each ID in the live part of its ring and in the request queues
  // and pipeline, counted in one pass over each.
  logic [READ_ID_NUM-1:0][RCOUNT_W-1:0] rid_listed;
  logic [   SLOT_NUM-1:0][SCOUNT_W-1:0] slot_listed;
  logic [READ_ID_NUM-1:0][RCOUNT_W-1:0] rid_queued;
  logic [READ_ID_NUM-1:0]               rid_queued_flip;
  logic [   RCOUNT_W-1:0]               queued_count;
  logic [   RCOUNT_W-1:0]               allocated_count;
  logic [   RCOUNT_W-1:0]               flip_rid_held;
  logic [   SCOUNT_W-1:0]               flip_slot_held;
  logic [            2:0]               flip_in_flight;

  always_comb begin
    rid_listed      = '0;
    slot_listed     = '0;
    rid_queued      = '0;
    rid_queued_flip = '0;
    for (int i = 0; i < READ_ID_NUM; i++) begin
      if (RCOUNT_W'(i) < rid_tag_rid_count) begin
        rid_listed[rid_ring_q[rid_head_q+READ_ID_W'(i)]] += 1'b1;
      end
      if (RCOUNT_W'(i) < demand_count_q) begin
        rid_queued[demand_rid_q[demand_head_q+READ_ID_W'(i)]] += 1'b1;
      end
    end
    for (int i = 0; i < FLIP_RID_MAX; i++) begin
      logic [READ_ID_W-1:0] id;
      id = flip_rid_q[flip_head_q+FLIP_IW'(i)];
      if (FCOUNT_W'(i) < flip_count_q) begin
        rid_queued[id] += 1'b1;
        rid_queued_flip[id] = 1'b1;
      end
    end
    for (int i = 0; i < SLOT_NUM; i++) begin
      int unsigned index;
      index = int'(slot_head_q) + i;
      if (index >= SLOT_RING) index = index - SLOT_RING;
      if ((SCOUNT_W'(i) < rid_tag_slot_count) && (index < SLOT_RING) &&
          (int'(slot_ring_q[index]) < SLOT_NUM)) begin
        slot_listed[slot_ring_q[index]] += 1'b1;
      end
    end
    if (addr_valid_q) rid_queued[addr_rid_q] += 1'b1;
    if (addr_valid_q && addr_flip_q) rid_queued_flip[addr_rid_q] = 1'b1;
    if (prod_valid_q) rid_queued[prod_rid_q] += 1'b1;
    if (prod_valid_q && prod_flip_q) rid_queued_flip[prod_rid_q] = 1'b1;
    if (fill_valid_q) rid_queued[fill_q.rid] += 1'b1;
    if (flip_valid_q) rid_queued[flip_q.rid] += 1'b1;
    if (flip_valid_q) rid_queued_flip[flip_q.rid] = 1'b1;

    queued_count = demand_count_q + RCOUNT_W'(flip_count_q) + RCOUNT_W'(addr_valid_q) +
                   RCOUNT_W'(prod_valid_q) + RCOUNT_W'(fill_valid_q) + RCOUNT_W'(flip_valid_q);
    flip_in_flight = 3'(addr_valid_q && addr_flip_q) + 3'(prod_valid_q && prod_flip_q) +
                     3'(flip_valid_q);
    allocated_count = '0;
    flip_rid_held   = '0;
    flip_slot_held  = '0;
    for (int r = 0; r < READ_ID_NUM; r++) begin
      allocated_count += RCOUNT_W'(rid_state_q[r] == RID_ALLOCATED);
      flip_rid_held += RCOUNT_W'((rid_state_q[r] != RID_FREE) && rid_flip_q[r]);
    end
    for (int s = 0; s < SLOT_NUM; s++) begin
      flip_slot_held += SCOUNT_W'(slot_held_q[s] && slot_flip_q[s]);
    end
  end

  // Every read ID is either in the free ring or in flight, exactly once, and
  // likewise every slot is either in its ring or held.
  for (genvar r = 0; r < READ_ID_NUM; r++) begin : g_rid_ring
    a_rid_ring_unique :
    assert property (@(posedge clk) disable iff (!rst_n) rid_listed[r] <= RCOUNT_W'(1));

    a_rid_free_or_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rid_listed[r] != '0) == (rid_state_q[r] == RID_FREE));

    a_rid_order_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      rid_queued[r] == RCOUNT_W'(rid_state_q[r] == RID_ALLOCATED));

    // A waiting request sits in the path of its own kind
    a_rid_order_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rid_state_q[r] == RID_ALLOCATED) |-> (rid_queued_flip[r] == rid_flip_q[r]));

    a_rid_slot_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rid_state_q[r] != RID_FREE) |-> (rid_slot_q[r] == rid_owned_slot_q[r]) &&
                                       slot_held_q[rid_owned_slot_q[r]] &&
                                       !slot_filled_q[rid_owned_slot_q[r]]);
  end

  for (genvar s = 0; s < SLOT_NUM; s++) begin : g_slot_ring
    a_slot_ring_unique :
    assert property (@(posedge clk) disable iff (!rst_n) slot_listed[s] <= SCOUNT_W'(1));

    a_slot_free_or_held :
    assert property (@(posedge clk) disable iff (!rst_n) (slot_listed[s] != '0) == !slot_held_q[s]);

    // A slot reports complete only after the last beat of its own fill
    a_slot_complete_filled :
    assert property (@(posedge clk) disable iff (!rst_n)
      rid_data_slot_complete[s] |-> slot_held_q[s] && slot_filled_q[s]);

    a_slot_complete_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      rid_data_slot_complete[s] == (slot_held_q[s] && slot_filled_q[s]));
  end

  // ---------------------------------------------------------------------------
  // Offered IDs and slots
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < BANK_NUM; k++) begin : g_offer
    a_rid_offer_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      (RCOUNT_W'(k) < rid_tag_rid_count) |-> (rid_state_q[rid_free[k]] == RID_FREE));

    a_slot_offer_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      (SCOUNT_W'(k) < rid_tag_slot_count) |-> !slot_held_q[rid_tag_free_slot[k]]);

    for (genvar j = k + 1; j < BANK_NUM; j++) begin : g_pair
      a_rid_offer_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        (RCOUNT_W'(j) < rid_tag_rid_count) |-> (rid_free[j] != rid_free[k]));

      a_slot_offer_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        (SCOUNT_W'(j) < rid_tag_slot_count) |-> (rid_tag_free_slot[j] != rid_tag_free_slot[k]));
    end
  end

  // ---------------------------------------------------------------------------
  // Fill requests and beats
  // ---------------------------------------------------------------------------
  // Each allocation issues exactly one request, and each ID carries one
  // two-beat burst at a time.
  a_one_request_per_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> (rid_state_q[cache_axi_fill.rid] == RID_ALLOCATED));

  a_fill_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_axi_fill_valid |-> (rid_state_q[cache_axi_fill.rid] == RID_ALLOCATED));

  a_fill_kept :
  assert property (@(posedge clk) disable iff (!rst_n) queued_count == allocated_count);

  a_fill_flip_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_axi_fill_valid |-> (cache_axi_fill.flip == rid_flip_q[cache_axi_fill.rid]));

  // ---------------------------------------------------------------------------
  // Flip reads
  // ---------------------------------------------------------------------------
  // The tag stage keeps flip probes within their limits, and the counts it
  // sees match the read IDs and slots that flip allocations hold.
  a_flip_rid_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rid_tag_flip_rid_count <= RCOUNT_W'(FLIP_RID_MAX));

  a_flip_slot_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rid_tag_flip_slot_count <= SCOUNT_W'(FLIP_SLOT_MAX));

  a_flip_rid_count :
  assert property (@(posedge clk) disable iff (!rst_n) rid_tag_flip_rid_count == flip_rid_held);

  a_flip_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) rid_tag_flip_slot_count == flip_slot_held);

  // A flip read enters the address pipeline only behind every waiting demand
  // read, and one at most is in the pipeline, so it never blocks one.
  a_flip_after_demand :
  assert property (@(posedge clk) disable iff (!rst_n) flip_pop |-> (demand_count_q == '0));

  a_flip_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) flip_in_flight <= 3'd1);

  a_flip_offered_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_axi_fill_valid && cache_axi_fill.flip) |-> !fill_valid_q);

  a_beat_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axi_cache_beat_valid && !axi_cache_beat.beat) |-> (rid_state_q[beat_rid] == RID_ISSUED));

  a_last_beat_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axi_cache_beat_valid && axi_cache_beat.beat) |-> (rid_state_q[beat_rid] == RID_FIRST_BEAT));

  // A demand request stays until taken. A flip request may give way to a
  // demand request and is offered again afterwards.
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_axi_fill_valid && !cache_axi_fill.flip && !axi_cache_fill_ready) |=>
      (cache_axi_fill_valid && $stable(
      cache_axi_fill
  )));

  a_flip_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flip_valid_q && !(cache_axi_fill_valid && cache_axi_fill.flip && axi_cache_fill_ready)) |=>
      (flip_valid_q && $stable(
      flip_q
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
    .data_rid_slot_free_id (data_rid_slot_free_id),
    .rid_tag_flip_rid_count (rid_tag_flip_rid_count),
    .rid_tag_flip_slot_count(rid_tag_flip_slot_count),
    .rid_ring_q            (u_rid_ring.ring_q),
    .rid_head_q            (u_rid_ring.head_q),
    .rid_free              (rid_free),
    .slot_ring_q           (u_slot_ring.ring_q),
    .slot_head_q           (u_slot_ring.head_q),
    .demand_rid_q          (u_demand_queue.rid_q),
    .demand_head_q         (u_demand_queue.head_q),
    .demand_count_q        (u_demand_queue.count_q),
    .flip_rid_q            (u_flip_queue.rid_q),
    .flip_head_q           (u_flip_queue.head_q),
    .flip_count_q          (u_flip_queue.count_q),
    .flip_pop              (flip_pop),
    .addr_valid_q          (addr_valid_q),
    .addr_flip_q           (addr_flip_q),
    .addr_rid_q            (addr_rid_q),
    .prod_valid_q          (prod_valid_q),
    .prod_flip_q           (prod_flip_q),
    .prod_rid_q            (prod_rid_q),
    .fill_valid_q          (fill_valid_q),
    .fill_q                (fill_q),
    .flip_valid_q          (flip_valid_q),
    .flip_q                (flip_q),
    .rid_slot_q            (rid_slot_q)
);
