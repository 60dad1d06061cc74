// =============================================================================
// vgm_cache_mshr_checker.sv : MSHR ownership and fill handshake assertions
// =============================================================================
module vgm_cache_mshr_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                  clk,
    input logic                                  rst_n,
    input logic       [BANK_NUM-1:0]             tag_mshr_alloc,
    input logic       [BANK_NUM-1:0][MSHR_W-1:0] tag_mshr_alloc_id,
    input logic                                  data_mshr_free,
    input logic       [  MSHR_W-1:0]             data_mshr_free_id,
    input logic       [MSHR_NUM-1:0]             mshr_busy_q,
    input logic       [MSHR_NUM-1:0][       1:0] mshr_beats_q,
    input logic       [MCOUNT_W-1:0]             free_count_q,
    input logic       [MCOUNT_W-1:0]             issue_count_q,
    input logic                                  axi_cache_beat_valid,
    input fill_beat_t                            axi_cache_beat,
    input logic                                  mshr_fill_we,
    input logic                                  beat_completes,
    input logic                                  cache_axi_fill_valid,
    input logic                                  axi_cache_fill_ready,
    input fill_req_t                             cache_axi_fill,
    input logic                                  cache_regs_fill_error

    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Allocation and release
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    a_alloc_free_mshr :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_mshr_alloc[b] |-> !mshr_busy_q[tag_mshr_alloc_id[b]]);

    for (genvar c = b + 1; c < BANK_NUM; c++) begin : g_other
      a_alloc_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        (tag_mshr_alloc[b] && tag_mshr_alloc[c]) |-> (tag_mshr_alloc_id[b] != tag_mshr_alloc_id[c]));
    end
  end

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_mshr_free |-> (mshr_busy_q[data_mshr_free_id] && (mshr_beats_q[data_mshr_free_id] == 2'b11)));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(free_count_q) + $countones(
      mshr_busy_q
  )) == MSHR_NUM);

  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issue_count_q <= MCOUNT_W'(MSHR_NUM));

  // ---------------------------------------------------------------------------
  // Fill-buffer slots
  // ---------------------------------------------------------------------------
  a_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_cache_beat_valid |-> (mshr_busy_q[axi_cache_beat.mshr] &&
                              !mshr_beats_q[axi_cache_beat.mshr][axi_cache_beat.beat]));

  a_beat_always_written :
  assert property (@(posedge clk) disable iff (!rst_n) axi_cache_beat_valid |-> mshr_fill_we);

  a_error_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) cache_regs_fill_error |-> $past(
      beat_completes
  ));

  // ---------------------------------------------------------------------------
  // Fill request handshake
  // ---------------------------------------------------------------------------
  a_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_axi_fill_valid |-> (mshr_busy_q[cache_axi_fill.mshr] && (mshr_beats_q[cache_axi_fill.mshr] == 2'b00)));

  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_axi_fill_valid && !axi_cache_fill_ready) |=> (cache_axi_fill_valid && $stable(
      cache_axi_fill
  )));

endmodule

bind vgm_cache_mshr vgm_cache_mshr_checker u_mshr_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tag_mshr_alloc       (tag_mshr_alloc),
    .tag_mshr_alloc_id    (tag_mshr_alloc_id),
    .data_mshr_free       (data_mshr_free),
    .data_mshr_free_id    (data_mshr_free_id),
    .mshr_busy_q          (mshr_busy_q),
    .mshr_beats_q         (mshr_beats_q),
    .free_count_q         (free_count_q),
    .issue_count_q        (issue_count_q),
    .axi_cache_beat_valid (axi_cache_beat_valid),
    .axi_cache_beat       (axi_cache_beat),
    .mshr_fill_we         (mshr_fill_we),
    .beat_completes       (beat_completes),
    .cache_axi_fill_valid (cache_axi_fill_valid),
    .axi_cache_fill_ready (axi_cache_fill_ready),
    .cache_axi_fill       (cache_axi_fill),
    .cache_regs_fill_error(cache_regs_fill_error)
);
