// =============================================================================
// vgm_cache_pwq_checker.sv : probe write queue handshake and bounds
// =============================================================================
module vgm_cache_pwq_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // The entries are ported in for the bind only, and not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk,
    input logic                      rst_n,
    input logic                      tag_pwq_valid,
    input logic                      pwq_tag_ready,
    input pwq_entry_t                tag_pwq_entry,
    input logic       [PCOUNT_W-1:0] pwq_tag_count,
    input logic                      pwq_data_valid,
    input logic                      data_pwq_pop,
    input pwq_entry_t                pwq_data_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A probe line is allocated only with room for its entry, so a push never waits
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pwq_valid |-> pwq_tag_ready);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pwq_tag_count <= PCOUNT_W'(PWQ_DEPTH));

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
    .pwq_data_valid(pwq_data_valid),
    .data_pwq_pop  (data_pwq_pop),
    .pwq_data_entry(pwq_data_entry)
);
