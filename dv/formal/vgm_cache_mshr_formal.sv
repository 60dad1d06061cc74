// =============================================================================
// vgm_cache_mshr_formal.sv : MSHR ownership and fill accounting proof
// =============================================================================
module vgm_cache_mshr_formal
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic       [  BANK_NUM-1:0]                  tag_mshr_alloc,
    input mshr_info_t [  BANK_NUM-1:0]                  tag_mshr_alloc_info,
    input logic       [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] window_mshr_num_base,
    input logic       [BUFNUM_NUM-1:0][    PITCH_W-1:0] window_mshr_num_pitch,
    input logic                                         axi_cache_fill_ready,
    input logic                                         axi_cache_beat_valid,
    input fill_beat_t                                   axi_cache_beat,
    input logic                                         data_mshr_free,
    input logic       [    MSHR_W-1:0]                  data_mshr_free_id
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic       [MCOUNT_W-1:0]             free_count;
  logic       [BANK_NUM-1:0][MSHR_W-1:0] free_id;
  logic       [BANK_NUM-1:0][MSHR_W-1:0] alloc_id;
  logic                                  fill_valid;
  fill_req_t                             fill;
  logic       [MSHR_NUM-1:0]             data_complete;

  vgm_cache_mshr dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mshr_tag_free_count  (free_count),
      .mshr_tag_free_id     (free_id),
      .tag_mshr_alloc       (tag_mshr_alloc),
      .tag_mshr_alloc_id    (alloc_id),
      .tag_mshr_alloc_info  (tag_mshr_alloc_info),
      .window_mshr_num_base (window_mshr_num_base),
      .window_mshr_num_pitch(window_mshr_num_pitch),
      .cache_axi_fill_valid (fill_valid),
      .axi_cache_fill_ready (axi_cache_fill_ready),
      .cache_axi_fill       (fill),
      .axi_cache_beat_valid (axi_cache_beat_valid),
      .axi_cache_beat       (axi_cache_beat),
      .cache_regs_fill_error(),
      .mshr_fill_we         (),
      .mshr_fill_half       (),
      .mshr_fill_addr       (),
      .mshr_fill_wdata      (),
      .mshr_data_complete   (data_complete),
      .mshr_data_info       (),
      .data_mshr_free       (data_mshr_free),
      .data_mshr_free_id    (data_mshr_free_id)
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
  logic [2:0] alloc_num;

  always_comb begin
    alloc_num = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      alloc_id[b] = free_id[alloc_num[1:0]];
      alloc_num   = alloc_num + 3'(tag_mshr_alloc[b]);
    end
  end

  always_comb begin
    if (!rst_n) assume (tag_mshr_alloc == '0);
    assume (MCOUNT_W'(alloc_num) <= free_count);
  end

  // ---------------------------------------------------------------------------
  // Shadow state per MSHR
  // ---------------------------------------------------------------------------
  logic [MSHR_NUM-1:0]      live_q;
  logic [MSHR_NUM-1:0]      issued_q;
  logic [MSHR_NUM-1:0][1:0] got_q;
  logic                     fill_take;

  assign fill_take = fill_valid && axi_cache_fill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= '0;
      issued_q <= '0;
      got_q    <= '0;
    end else begin
      if (fill_take) issued_q[fill.mshr] <= 1'b1;
      if (axi_cache_beat_valid) got_q[axi_cache_beat.mshr][axi_cache_beat.beat] <= 1'b1;
      if (data_mshr_free) live_q[data_mshr_free_id] <= 1'b0;
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_mshr_alloc[b]) begin
          live_q[alloc_id[b]]   <= 1'b1;
          issued_q[alloc_id[b]] <= 1'b0;
          got_q[alloc_id[b]]    <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read master and data stage
  // ---------------------------------------------------------------------------
  // A beat is only sent for a fill that was requested and still lacks that
  // half, because the MSHR writes every beat it is given. The data stage frees
  // an MSHR only once it reports complete.
  always_comb begin
    if (!rst_n) assume (!axi_cache_beat_valid && !data_mshr_free);
    if (axi_cache_beat_valid) begin
      assume (live_q[axi_cache_beat.mshr] && issued_q[axi_cache_beat.mshr]);
      assume (!got_q[axi_cache_beat.mshr][axi_cache_beat.beat]);
    end
    if (data_mshr_free) assume (data_complete[data_mshr_free_id]);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [MCOUNT_W-1:0] waiting_num;
  logic [MCOUNT_W-1:0] queued_num;

  always_comb begin
    waiting_num = '0;
    for (int m = 0; m < MSHR_NUM; m++) begin
      waiting_num = waiting_num + MCOUNT_W'(live_q[m] && !issued_q[m]);
    end
    queued_num = dut.issue_count_q + MCOUNT_W'(dut.addr_valid_q) +
                 MCOUNT_W'(dut.prod_valid_q) + MCOUNT_W'(dut.fill_valid_q);
  end

  always_comb begin
    if (rst_n) begin
      // offered MSHRs are idle and distinct
      for (int k = 0; k < BANK_NUM; k++) begin
        if (MCOUNT_W'(k) < free_count) begin
          assert (!live_q[free_id[k]]);
          for (int j = k + 1; j < BANK_NUM; j++) begin
            if (MCOUNT_W'(j) < free_count) begin
              assert (free_id[j] != free_id[k]);
            end
          end
        end
      end

      // complete only after both beats of this allocation
      for (int m = 0; m < MSHR_NUM; m++) begin
        if (data_complete[m]) begin
          assert (live_q[m] && issued_q[m] && (got_q[m] == 2'b11));
        end
      end

      // one fill request per allocation
      if (fill_valid) begin
        assert (live_q[fill.mshr] && !issued_q[fill.mshr]);
      end

      // no fill request dropped
      assert (queued_num == waiting_num);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the free list and the request order
  // ---------------------------------------------------------------------------
  logic [MCOUNT_W-1:0]             idle_num;
  logic [MSHR_NUM-1:0][MSHR_W-1:0] free_at;
  logic [MSHR_NUM-1:0][MSHR_W-1:0] issue_at;
  logic [MSHR_NUM+2:0][MSHR_W-1:0] order_id;
  logic [MSHR_NUM+2:0]             order_valid;

  always_comb begin
    idle_num = '0;
    for (int m = 0; m < MSHR_NUM; m++) begin
      idle_num    = idle_num + MCOUNT_W'(!live_q[m]);
      free_at[m]  = dut.free_ring_q[dut.free_head_q+MSHR_W'(m)];
      issue_at[m] = dut.issue_ring_q[dut.issue_head_q+MSHR_W'(m)];
    end
    for (int i = 0; i < MSHR_NUM; i++) begin
      order_id[i]    = issue_at[i];
      order_valid[i] = MCOUNT_W'(i) < dut.issue_count_q;
    end
    order_id[MSHR_NUM]      = dut.addr_mshr_q;
    order_valid[MSHR_NUM]   = dut.addr_valid_q;
    order_id[MSHR_NUM+1]    = dut.prod_mshr_q;
    order_valid[MSHR_NUM+1] = dut.prod_valid_q;
    order_id[MSHR_NUM+2]    = dut.fill_q.mshr;
    order_valid[MSHR_NUM+2] = dut.fill_valid_q;
  end

  // Induction invariants, left out of the bounded searches on broken copies
  // so that the headline property is the one reported.
`ifndef HEADLINE
  always_comb begin
    if (rst_n) begin
      // free list holds exactly the idle MSHRs
      assert (free_count == idle_num);
      for (int i = 0; i < MSHR_NUM; i++) begin
        if (MCOUNT_W'(i) < free_count) begin
          assert (!live_q[free_at[i]]);
          for (int j = i + 1; j < MSHR_NUM; j++) begin
            if (MCOUNT_W'(j) < free_count) assert (free_at[i] != free_at[j]);
          end
        end
      end

      // request order holds exactly the live MSHRs not yet requested
      for (int i = 0; i < MSHR_NUM + 3; i++) begin
        if (order_valid[i]) begin
          assert (live_q[order_id[i]] && !issued_q[order_id[i]]);
          for (int j = i + 1; j < MSHR_NUM + 3; j++) begin
            if (order_valid[j]) assert (order_id[i] != order_id[j]);
          end
        end
      end

      // beat state follows the shadow
      for (int m = 0; m < MSHR_NUM; m++) begin
        assert (dut.mshr_busy_q[m] == live_q[m]);
        assert (dut.mshr_beats_q[m] == (live_q[m] ? got_q[m] : 2'b00));
        if (live_q[m] && !issued_q[m]) assert (got_q[m] == 2'b00);
      end
    end
  end
`endif

endmodule
