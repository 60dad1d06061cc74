// =============================================================================
// vgm_cache_rid_formal.sv : read-ID, fill-slot and flip-count proof
// =============================================================================
module vgm_cache_rid_formal
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic   [  BANK_NUM-1:0]                  tag_rid_alloc,
    input alloc_t [  BANK_NUM-1:0]                  tag_rid_alloc_info,
    input logic   [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] window_rid_num_base,
    input logic   [BUFNUM_NUM-1:0][    PITCH_W-1:0] window_rid_num_pitch,
    input logic                                     axi_cache_fill_ready,
    input logic                                     axi_cache_beat_valid,
    input fill_beat_t                               axi_cache_beat,
    input logic                                     data_rid_slot_free,
    input logic   [    SLOT_W-1:0]                  data_rid_slot_free_id
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic      [RCOUNT_W-1:0]             rid_count;
  logic      [SCOUNT_W-1:0]             slot_count;
  logic      [RCOUNT_W-1:0]             flip_rid_count;
  logic      [SCOUNT_W-1:0]             flip_slot_count;
  logic      [BANK_NUM-1:0][SLOT_W-1:0] free_slot;
  logic                                 fill_valid;
  fill_req_t                            fill;
  logic      [SLOT_NUM-1:0]             slot_complete;

  vgm_cache_rid dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rid_tag_rid_count     (rid_count),
      .rid_tag_slot_count    (slot_count),
      .rid_tag_flip_rid_count (flip_rid_count),
      .rid_tag_flip_slot_count(flip_slot_count),
      .rid_tag_free_slot     (free_slot),
      .rid_tag_num_held      (),
      .tag_rid_alloc         (tag_rid_alloc),
      .tag_rid_alloc_info    (tag_rid_alloc_info),
      .window_rid_num_base   (window_rid_num_base),
      .window_rid_num_pitch  (window_rid_num_pitch),
      .cache_axi_fill_valid  (fill_valid),
      .axi_cache_fill_ready  (axi_cache_fill_ready),
      .cache_axi_fill        (fill),
      .axi_cache_beat_valid  (axi_cache_beat_valid),
      .axi_cache_beat        (axi_cache_beat),
      .cache_regs_fill_error (),
      .rid_fill_we           (),
      .rid_fill_half         (),
      .rid_fill_slot         (),
      .rid_fill_wdata        (),
      .rid_data_slot_complete(slot_complete),
      .rid_data_slot_error   (),
      .data_rid_slot_free    (data_rid_slot_free),
      .data_rid_slot_free_id (data_rid_slot_free_id)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Tag stage, as vgm_cache_tag allocates
  // ---------------------------------------------------------------------------
  // Flip allocations stay within the flip limits, as the tag stage keeps them
  logic [BANK_NUM-1:0][1:0] alloc_rank;
  logic [2:0]               alloc_num;
  logic [2:0]               flip_num;

  always_comb begin
    alloc_num = '0;
    flip_num  = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      alloc_rank[b] = alloc_num[1:0];
      alloc_num     = alloc_num + 3'(tag_rid_alloc[b]);
      flip_num      = flip_num + 3'(tag_rid_alloc[b] && tag_rid_alloc_info[b].flip);
    end
  end

  always_comb begin
    if (!rst_n) assume (tag_rid_alloc == '0);
    assume (RCOUNT_W'(alloc_num) <= rid_count);
    assume (SCOUNT_W'(alloc_num) <= slot_count);
    assume ({1'b0, flip_rid_count} + (RCOUNT_W + 1)'(flip_num) <= (RCOUNT_W + 1)'(FLIP_RID_MAX));
    assume ({1'b0, flip_slot_count} + (SCOUNT_W + 1)'(flip_num) <= (SCOUNT_W + 1)'(FLIP_SLOT_MAX));
    for (int b = 0; b < BANK_NUM; b++) begin
      if (tag_rid_alloc[b]) assume (tag_rid_alloc_info[b].slot == free_slot[alloc_rank[b]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow state per read ID and slot
  // ---------------------------------------------------------------------------
  logic [READ_ID_NUM-1:0]             rid_live_q;
  logic [READ_ID_NUM-1:0]             rid_issued_q;
  logic [READ_ID_NUM-1:0]             rid_first_q;
  logic [READ_ID_NUM-1:0][SLOT_W-1:0] rid_slot_q;
  logic [READ_ID_NUM-1:0]             rid_flip_q;
  logic [   SLOT_NUM-1:0]             slot_live_q;
  logic [   SLOT_NUM-1:0]             slot_flip_q;
  logic [   SLOT_NUM-1:0]             slot_done_q;
  logic [   BANK_NUM-1:0][READ_ID_W-1:0] alloc_rid;
  logic                               fill_take;
  logic [  READ_ID_W-1:0]             beat_rid;

  assign fill_take = fill_valid && axi_cache_fill_ready;
  assign beat_rid  = axi_cache_beat.rid;
  assign alloc_rid = dut.alloc_rid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rid_live_q   <= '0;
      rid_issued_q <= '0;
      rid_first_q  <= '0;
      rid_slot_q   <= '0;
      rid_flip_q   <= '0;
      slot_live_q  <= '0;
      slot_flip_q  <= '0;
      slot_done_q  <= '0;
    end else begin
      if (fill_take) rid_issued_q[fill.rid] <= 1'b1;
      if (axi_cache_beat_valid) begin
        if (axi_cache_beat.beat) begin
          rid_live_q[beat_rid]              <= 1'b0;
          slot_done_q[rid_slot_q[beat_rid]] <= 1'b1;
        end else begin
          rid_first_q[beat_rid] <= 1'b1;
        end
      end
      if (data_rid_slot_free) begin
        slot_live_q[data_rid_slot_free_id] <= 1'b0;
        slot_done_q[data_rid_slot_free_id] <= 1'b0;
      end
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_rid_alloc[b]) begin
          rid_live_q[alloc_rid[b]]   <= 1'b1;
          rid_issued_q[alloc_rid[b]] <= 1'b0;
          rid_first_q[alloc_rid[b]]  <= 1'b0;
          rid_slot_q[alloc_rid[b]]   <= tag_rid_alloc_info[b].slot;
          rid_flip_q[alloc_rid[b]]   <= tag_rid_alloc_info[b].flip;
          slot_live_q[tag_rid_alloc_info[b].slot] <= 1'b1;
          slot_flip_q[tag_rid_alloc_info[b].slot] <= tag_rid_alloc_info[b].flip;
          slot_done_q[tag_rid_alloc_info[b].slot] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read master and data stage
  // ---------------------------------------------------------------------------
  // A burst is two beats in order on a requested ID, and the data stage frees
  // a slot only once it reports complete.
  always_comb begin
    if (!rst_n) assume (!axi_cache_beat_valid && !data_rid_slot_free);
    if (axi_cache_beat_valid) begin
      assume (rid_live_q[beat_rid] && rid_issued_q[beat_rid]);
      assume (axi_cache_beat.beat == rid_first_q[beat_rid]);
    end
    if (data_rid_slot_free) begin
      assume ({1'b0, data_rid_slot_free_id} < (SLOT_W + 1)'(SLOT_NUM));
      assume (slot_live_q[data_rid_slot_free_id] && slot_complete[data_rid_slot_free_id]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [RCOUNT_W-1:0] waiting_num;
  logic [RCOUNT_W-1:0] queued_num;
  logic [RCOUNT_W-1:0] flip_rid_num;
  logic [SCOUNT_W-1:0] flip_slot_num;

  always_comb begin
    waiting_num  = '0;
    flip_rid_num = '0;
    for (int r = 0; r < READ_ID_NUM; r++) begin
      waiting_num  = waiting_num + RCOUNT_W'(rid_live_q[r] && !rid_issued_q[r]);
      flip_rid_num = flip_rid_num + RCOUNT_W'(rid_live_q[r] && rid_flip_q[r]);
    end
    flip_slot_num = '0;
    for (int s = 0; s < SLOT_NUM; s++) begin
      flip_slot_num = flip_slot_num + SCOUNT_W'(slot_live_q[s] && slot_flip_q[s]);
    end
    queued_num = dut.demand_queued + RCOUNT_W'(dut.flip_queued) + RCOUNT_W'(dut.addr_valid_q) +
                 RCOUNT_W'(dut.prod_valid_q) + RCOUNT_W'(dut.fill_valid_q) +
                 RCOUNT_W'(dut.flip_valid_q);
  end

  always_comb begin
    if (rst_n) begin
      // offered read IDs and slots are idle and distinct
      for (int k = 0; k < BANK_NUM; k++) begin
        if (RCOUNT_W'(k) < rid_count) begin
          assert (!rid_live_q[dut.rid_free[k]]);
          for (int j = k + 1; j < BANK_NUM; j++) begin
            if (RCOUNT_W'(j) < rid_count) assert (dut.rid_free[j] != dut.rid_free[k]);
          end
        end
        if (SCOUNT_W'(k) < slot_count) begin
          assert (!slot_live_q[free_slot[k]]);
          for (int j = k + 1; j < BANK_NUM; j++) begin
            if (SCOUNT_W'(j) < slot_count) assert (free_slot[j] != free_slot[k]);
          end
        end
      end

      // a slot is complete only after both beats of its fill
      for (int s = 0; s < SLOT_NUM; s++) begin
        if (slot_complete[s]) assert (slot_live_q[s] && slot_done_q[s]);
      end

      // one fill request per allocation, marked as a flip read exactly when
      // a flip probe allocated it
      if (fill_valid) assert (rid_live_q[fill.rid] && !rid_issued_q[fill.rid]);
      if (fill_valid) assert (fill.flip == rid_flip_q[fill.rid]);

      // no fill request dropped
      assert (queued_num == waiting_num);

      // flip counts
      assert (flip_rid_count == flip_rid_num);
      assert (flip_slot_count == flip_slot_num);

      // a flip read leaves the queue only behind every waiting demand read
      if (dut.flip_pop) assert (dut.demand_queued == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the free lists and the request order
  // ---------------------------------------------------------------------------
  // Ring and queue entries are taken at their own positions, each marked live
  // when it lies within the count from the head, which keeps index
  // multiplexers out of the proof. The free-slot ring may be longer than the
  // slot count (SLOT_RING).
  localparam int unsigned RING_W = $clog2(SLOT_RING);
  localparam int unsigned FLIP_IW = $clog2(FLIP_RID_MAX);
  localparam int unsigned ORDER_NUM = READ_ID_NUM + FLIP_RID_MAX + 4;

  logic [RCOUNT_W-1:0]                   idle_rid_num;
  logic [SCOUNT_W-1:0]                   idle_slot_num;
  logic [READ_ID_NUM-1:0][READ_ID_W-1:0] rid_at;
  logic [READ_ID_NUM-1:0]                rid_at_live;
  logic [  SLOT_RING-1:0][   SLOT_W-1:0] slot_at;
  logic [  SLOT_RING-1:0]                slot_at_live;
  logic [  ORDER_NUM-1:0][READ_ID_W-1:0] order_id;
  logic [  ORDER_NUM-1:0]                order_valid;
  logic [  ORDER_NUM-1:0]                order_flip;

  always_comb begin
    idle_rid_num  = '0;
    idle_slot_num = '0;
    for (int r = 0; r < READ_ID_NUM; r++) begin
      idle_rid_num   = idle_rid_num + RCOUNT_W'(!rid_live_q[r]);
      rid_at[r]      = dut.u_rid_ring.ring_q[r];
      rid_at_live[r] = {1'b0, READ_ID_W'(READ_ID_W'(r) - dut.u_rid_ring.head_q)} < rid_count;
    end
    for (int s = 0; s < SLOT_NUM; s++) begin
      idle_slot_num = idle_slot_num + SCOUNT_W'(!slot_live_q[s]);
    end
    for (int k = 0; k < SLOT_RING; k++) begin
      logic [RING_W:0] offset;
      offset = (RING_W'(k) >= dut.u_slot_ring.head_q) ?
               (RING_W + 1)'(k) - {1'b0, dut.u_slot_ring.head_q} :
               (RING_W + 1)'(k + SLOT_RING) - {1'b0, dut.u_slot_ring.head_q};
      slot_at[k]      = dut.u_slot_ring.ring_q[k];
      slot_at_live[k] = 32'(offset) < 32'(slot_count);
    end
    for (int k = 0; k < READ_ID_NUM; k++) begin
      order_id[k]    = dut.u_demand_queue.rid_q[k];
      order_valid[k] = {1'b0, READ_ID_W'(READ_ID_W'(k) - dut.u_demand_queue.head_q)} <
                       dut.demand_queued;
      order_flip[k]  = 1'b0;
    end
    for (int k = 0; k < FLIP_RID_MAX; k++) begin
      order_id[READ_ID_NUM+k]    = dut.u_flip_queue.rid_q[k];
      order_valid[READ_ID_NUM+k] = {1'b0, FLIP_IW'(FLIP_IW'(k) - dut.u_flip_queue.head_q)} <
                                   dut.flip_queued;
      order_flip[READ_ID_NUM+k]  = 1'b1;
    end
    order_id[ORDER_NUM-4]    = dut.addr_rid_q;
    order_valid[ORDER_NUM-4] = dut.addr_valid_q;
    order_flip[ORDER_NUM-4]  = dut.addr_flip_q;
    order_id[ORDER_NUM-3]    = dut.prod_rid_q;
    order_valid[ORDER_NUM-3] = dut.prod_valid_q;
    order_flip[ORDER_NUM-3]  = dut.prod_flip_q;
    order_id[ORDER_NUM-2]    = dut.fill_q.rid;
    order_valid[ORDER_NUM-2] = dut.fill_valid_q;
    order_flip[ORDER_NUM-2]  = dut.fill_q.flip;
    order_id[ORDER_NUM-1]    = dut.flip_q.rid;
    order_valid[ORDER_NUM-1] = dut.flip_valid_q;
    order_flip[ORDER_NUM-1]  = dut.flip_q.flip;
  end

  // Induction invariants, left out of the bounded searches on broken copies
  // so that the headline property is the one reported.
`ifndef HEADLINE
  always_comb begin
    if (rst_n) begin
      // free lists hold exactly the idle read IDs and slots
      assert (rid_count == idle_rid_num);
      assert (slot_count == idle_slot_num);
      assert ({1'b0, dut.u_slot_ring.head_q} < (RING_W + 1)'(SLOT_RING));
      for (int i = 0; i < READ_ID_NUM; i++) begin
        if (rid_at_live[i]) begin
          assert (!rid_live_q[rid_at[i]]);
          for (int j = i + 1; j < READ_ID_NUM; j++) begin
            if (rid_at_live[j]) assert (rid_at[i] != rid_at[j]);
          end
        end
      end
      for (int i = 0; i < SLOT_RING; i++) begin
        if (slot_at_live[i]) begin
          assert ({1'b0, slot_at[i]} < (SLOT_W + 1)'(SLOT_NUM));
          assert (!slot_live_q[slot_at[i]]);
          for (int j = i + 1; j < SLOT_RING; j++) begin
            if (slot_at_live[j]) assert (slot_at[i] != slot_at[j]);
          end
        end
      end

      // request queues and pipeline hold exactly the live read IDs not yet
      // requested, each on the path of its kind, with one flip read at most
      // past the queues
      assert (int'(dut.flip_queued) <= FLIP_RID_MAX);
      assert (32'(dut.addr_valid_q && dut.addr_flip_q) + 32'(dut.prod_valid_q && dut.prod_flip_q) +
              32'(dut.flip_valid_q) <= 1);
      if (dut.flip_valid_q) assert (dut.flip_q.flip);
      if (dut.fill_valid_q) assert (!dut.fill_q.flip);
      for (int i = 0; i < ORDER_NUM; i++) begin
        if (order_valid[i]) begin
          assert (rid_live_q[order_id[i]] && !rid_issued_q[order_id[i]]);
          assert (rid_flip_q[order_id[i]] == order_flip[i]);
          for (int j = i + 1; j < ORDER_NUM; j++) begin
            if (order_valid[j]) assert (order_id[i] != order_id[j]);
          end
        end
      end

      // read ID and slot state follows the shadow
      for (int r = 0; r < READ_ID_NUM; r++) begin
        if (rid_live_q[r]) begin
          assert ({1'b0, rid_slot_q[r]} < (SLOT_W + 1)'(SLOT_NUM));
          assert (dut.rid_slot_q[r] == rid_slot_q[r]);
          assert (dut.rid_flip_q[r] == rid_flip_q[r]);
          assert (slot_live_q[rid_slot_q[r]] && !slot_done_q[rid_slot_q[r]]);
          if (!rid_issued_q[r]) assert (!rid_first_q[r]);
          for (int o = r + 1; o < READ_ID_NUM; o++) begin
            if (rid_live_q[o]) assert (rid_slot_q[o] != rid_slot_q[r]);
          end
        end
      end
      for (int s = 0; s < SLOT_NUM; s++) begin
        logic owned;
        owned = 1'b0;
        for (int r = 0; r < READ_ID_NUM; r++) begin
          owned = owned || (rid_live_q[r] && (rid_slot_q[r] == SLOT_W'(s)));
        end
        if (slot_live_q[s] && !slot_done_q[s]) assert (owned);
        if (!slot_live_q[s]) assert (!slot_done_q[s]);
        if (slot_live_q[s]) assert (dut.slot_flip_q[s] == slot_flip_q[s]);
        if (slot_live_q[s] && !slot_done_q[s]) begin
          for (int r = 0; r < READ_ID_NUM; r++) begin
            if (rid_live_q[r] && (rid_slot_q[r] == SLOT_W'(s))) assert (rid_flip_q[r] == slot_flip_q[s]);
          end
        end
        assert (dut.slot_complete_q[s] == (slot_live_q[s] && slot_done_q[s]));
      end
    end
  end
`endif

endmodule
