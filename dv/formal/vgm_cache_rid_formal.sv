// =============================================================================
// vgm_cache_rid_formal.sv : read-ID and fill-slot ownership proof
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
  logic      [BANK_NUM-1:0][SLOT_W-1:0] free_slot;
  logic                                 fill_valid;
  fill_req_t                            fill;
  logic      [SLOT_NUM-1:0]             slot_complete;

  vgm_cache_rid dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rid_tag_rid_count     (rid_count),
      .rid_tag_slot_count    (slot_count),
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
  logic [BANK_NUM-1:0][1:0] alloc_rank;
  logic [2:0]               alloc_num;

  always_comb begin
    alloc_num = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      alloc_rank[b] = alloc_num[1:0];
      alloc_num     = alloc_num + 3'(tag_rid_alloc[b]);
    end
  end

  always_comb begin
    if (!rst_n) assume (tag_rid_alloc == '0);
    assume (RCOUNT_W'(alloc_num) <= rid_count);
    assume (SCOUNT_W'(alloc_num) <= slot_count);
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
  logic [   SLOT_NUM-1:0]             slot_live_q;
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
      slot_live_q  <= '0;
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
          slot_live_q[tag_rid_alloc_info[b].slot] <= 1'b1;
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

  always_comb begin
    waiting_num = '0;
    for (int r = 0; r < READ_ID_NUM; r++) begin
      waiting_num = waiting_num + RCOUNT_W'(rid_live_q[r] && !rid_issued_q[r]);
    end
    queued_num = dut.issue_count_q + RCOUNT_W'(dut.addr_valid_q) +
                 RCOUNT_W'(dut.prod_valid_q) + RCOUNT_W'(dut.fill_valid_q);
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

      // one fill request per allocation
      if (fill_valid) assert (rid_live_q[fill.rid] && !rid_issued_q[fill.rid]);

      // no fill request dropped
      assert (queued_num == waiting_num);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the free lists and the request order
  // ---------------------------------------------------------------------------
  // The free-slot ring may be longer than the slot count (SLOT_RING)
  localparam int unsigned RING_W = $clog2(SLOT_RING);

  function automatic logic [RING_W-1:0] slot_index(input logic [RING_W-1:0] head,
                                                  input int unsigned step);
    logic [RING_W:0] sum;
    sum = {1'b0, head} + (RING_W + 1)'(step);
    if (sum >= (RING_W + 1)'(SLOT_RING)) sum = sum - (RING_W + 1)'(SLOT_RING);
    return sum[RING_W-1:0];
  endfunction

  logic [RCOUNT_W-1:0]                   idle_rid_num;
  logic [SCOUNT_W-1:0]                   idle_slot_num;
  logic [READ_ID_NUM-1:0][READ_ID_W-1:0] rid_at;
  logic [   SLOT_NUM-1:0][   SLOT_W-1:0] slot_at;
  logic [READ_ID_NUM-1:0][READ_ID_W-1:0] issue_at;
  logic [READ_ID_NUM+2:0][READ_ID_W-1:0] order_id;
  logic [READ_ID_NUM+2:0]                order_valid;

  always_comb begin
    idle_rid_num  = '0;
    idle_slot_num = '0;
    for (int r = 0; r < READ_ID_NUM; r++) begin
      idle_rid_num = idle_rid_num + RCOUNT_W'(!rid_live_q[r]);
      rid_at[r]    = dut.rid_ring_q[dut.rid_head_q+READ_ID_W'(r)];
      issue_at[r]  = dut.issue_rid_q[dut.issue_head_q+READ_ID_W'(r)];
    end
    for (int s = 0; s < SLOT_NUM; s++) begin
      idle_slot_num = idle_slot_num + SCOUNT_W'(!slot_live_q[s]);
      slot_at[s]    = dut.slot_ring_q[slot_index(dut.slot_head_q, s)];
    end
    for (int i = 0; i < READ_ID_NUM; i++) begin
      order_id[i]    = issue_at[i];
      order_valid[i] = RCOUNT_W'(i) < dut.issue_count_q;
    end
    order_id[READ_ID_NUM]      = dut.addr_rid_q;
    order_valid[READ_ID_NUM]   = dut.addr_valid_q;
    order_id[READ_ID_NUM+1]    = dut.prod_rid_q;
    order_valid[READ_ID_NUM+1] = dut.prod_valid_q;
    order_id[READ_ID_NUM+2]    = dut.fill_q.rid;
    order_valid[READ_ID_NUM+2] = dut.fill_valid_q;
  end

  // Induction invariants, left out of the bounded searches on broken copies
  // so that the headline property is the one reported.
`ifndef HEADLINE
  always_comb begin
    if (rst_n) begin
      // free lists hold exactly the idle read IDs and slots
      assert (rid_count == idle_rid_num);
      assert (slot_count == idle_slot_num);
      assert ({1'b0, dut.slot_head_q} < (RING_W + 1)'(SLOT_RING));
      for (int i = 0; i < READ_ID_NUM; i++) begin
        if (RCOUNT_W'(i) < rid_count) begin
          assert (!rid_live_q[rid_at[i]]);
          for (int j = i + 1; j < READ_ID_NUM; j++) begin
            if (RCOUNT_W'(j) < rid_count) assert (rid_at[i] != rid_at[j]);
          end
        end
      end
      for (int i = 0; i < SLOT_NUM; i++) begin
        if (SCOUNT_W'(i) < slot_count) begin
          assert ({1'b0, slot_at[i]} < (SLOT_W + 1)'(SLOT_NUM));
          assert (!slot_live_q[slot_at[i]]);
          for (int j = i + 1; j < SLOT_NUM; j++) begin
            if (SCOUNT_W'(j) < slot_count) assert (slot_at[i] != slot_at[j]);
          end
        end
      end

      // request order holds exactly the live read IDs not yet requested
      for (int i = 0; i < READ_ID_NUM + 3; i++) begin
        if (order_valid[i]) begin
          assert (rid_live_q[order_id[i]] && !rid_issued_q[order_id[i]]);
          for (int j = i + 1; j < READ_ID_NUM + 3; j++) begin
            if (order_valid[j]) assert (order_id[i] != order_id[j]);
          end
        end
      end

      // read ID and slot state follows the shadow
      for (int r = 0; r < READ_ID_NUM; r++) begin
        if (rid_live_q[r]) begin
          assert ({1'b0, rid_slot_q[r]} < (SLOT_W + 1)'(SLOT_NUM));
          assert (dut.rid_slot_q[r] == rid_slot_q[r]);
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
        assert (dut.slot_complete_q[s] == (slot_live_q[s] && slot_done_q[s]));
      end
    end
  end
`endif

endmodule
