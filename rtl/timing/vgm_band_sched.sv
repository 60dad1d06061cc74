// =============================================================================
// vgm_band_sched.sv : band issue countdown for one frame
// =============================================================================
module vgm_band_sched
  import vgm_pkg::*;
#(
    parameter int unsigned COUNT_W = 28
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      timing_sched_clear,
    input  logic                      timing_sched_load,
    input  logic signed [COUNT_W-1:0] timing_sched_load_count,
    input  logic        [ BAND_W-1:0] timing_sched_load_band,
    input  logic        [ BAND_W-1:0] timing_sched_num_bands,
    input  logic        [ LINE_W+3:0] timing_sched_interval,
    output logic                      sched_timing_armed,
    output logic signed [COUNT_W-1:0] sched_timing_count,
    output logic                      sched_timing_issue,
    output logic        [ BAND_W-1:0] sched_timing_band,
    output logic                      sched_timing_last
);

  logic                      armed_q;
  logic signed [COUNT_W-1:0] count_q;
  logic        [ BAND_W-1:0] band_q;

  // Issue decode
  // The count holds the cycles left to the next issue. It can be negative
  // after a late load, and the following bands then keep their exact times.
  assign sched_timing_issue = armed_q && (count_q[COUNT_W-1] || (count_q == '0));
  assign sched_timing_band  = band_q;
  assign sched_timing_armed = armed_q;
  assign sched_timing_count = count_q;
  assign sched_timing_last  = (band_q == timing_sched_num_bands - 1'b1);

  // Countdown and band index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      count_q <= '0;
      band_q  <= '0;
    end else if (timing_sched_clear) begin
      armed_q <= 1'b0;
      count_q <= '0;
      band_q  <= '0;
    end else if (timing_sched_load) begin
      armed_q <= 1'b1;
      count_q <= timing_sched_load_count;
      band_q  <= timing_sched_load_band;
    end else if (sched_timing_issue) begin
      armed_q <= !sched_timing_last;
      count_q <= count_q + COUNT_W'(timing_sched_interval) - 1'b1;
      band_q  <= sched_timing_last ? '0 : band_q + 1'b1;
    end else if (armed_q) begin
      count_q <= count_q - 1'b1;
    end
  end

endmodule
