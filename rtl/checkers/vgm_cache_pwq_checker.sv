// =============================================================================
// vgm_cache_pwq_checker.sv : probe write queue handshake and bounds
// =============================================================================
module vgm_cache_pwq_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // The entries are ported in for the bind only, and not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                     clk,
    input logic                                     rst_n,
    input logic       [BANK_NUM-1:0]                tag_pwq_valid,
    input logic                                     pwq_tag_ready,
    input pwq_entry_t [BANK_NUM-1:0]                tag_pwq_entry,
    input logic       [PCOUNT_W-1:0]                pwq_tag_count,
    input logic       [DUE_COUNT_W-1:0]             data_pwq_held,
    input logic                                     pwq_data_valid,
    input logic                                     data_pwq_pop,
    input pwq_entry_t                               pwq_data_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A probe line is allocated only with room for its entry, so a push never waits
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_pwq_valid != '0) |-> pwq_tag_ready);

  // Lane b carries a line of bank b, and the lines of one cycle share a mark
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_lane
    a_lane_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_pwq_valid[b] |-> (tag_pwq_entry[b].bank == BANK_W'(b)));

    for (genvar o = 0; o < b; o++) begin : g_other
      a_lane_mark :
      assert property (@(posedge clk) disable iff (!rst_n)
          (tag_pwq_valid[b] && tag_pwq_valid[o]) |-> (tag_pwq_entry[b].mark == tag_pwq_entry[o].mark));
    end
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwq_tag_count == $past(pwq_tag_count) + PCOUNT_W'($countones($past(tag_pwq_valid))) -
                       PCOUNT_W'($past(data_pwq_pop)));

  // Lines held in the due table share the queue's depth
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(pwq_tag_count) + 32'(data_pwq_held)) <= PWQ_DEPTH);

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(data_pwq_held) <= DUE_NUM);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) data_pwq_pop |-> pwq_data_valid);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) pwq_data_valid == (pwq_tag_count != '0));

endmodule

bind vgm_cache_pwq vgm_cache_pwq_checker u_pwq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .tag_pwq_valid (tag_pwq_valid),
    .pwq_tag_ready (pwq_tag_ready),
    .tag_pwq_entry (tag_pwq_entry),
    .pwq_tag_count (pwq_tag_count),
    .data_pwq_held (data_pwq_held),
    .pwq_data_valid(pwq_data_valid),
    .data_pwq_pop  (data_pwq_pop),
    .pwq_data_entry(pwq_data_entry)
);
