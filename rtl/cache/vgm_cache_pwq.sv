// =============================================================================
// vgm_cache_pwq.sv : probe write queue of 128 lines
// =============================================================================
module vgm_cache_pwq
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // push from the tag stage
    input  logic                      tag_pwq_valid,
    output logic                      pwq_tag_ready,
    input  pwq_entry_t                tag_pwq_entry,
    output logic       [PCOUNT_W-1:0] pwq_tag_count,
    // pop to the data stage
    output logic                      pwq_data_valid,
    input  logic                      data_pwq_pop,
    output pwq_entry_t                pwq_data_entry
);

  // A pushed line is visible to the data stage in the next cycle, as a pair
  // pushed into an empty request queue is, so a line never shows up after the
  // pair at its mark.
  vgm_fifo #(
      .WIDTH($bits(pwq_entry_t)),
      .DEPTH(PWQ_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tag_pwq_valid),
      .push_ready(pwq_tag_ready),
      .push_data (tag_pwq_entry),
      .pop_valid (pwq_data_valid),
      .pop_ready (data_pwq_pop),
      .pop_data  (pwq_data_entry),
      .fifo_count(pwq_tag_count)
  );

endmodule
