// =============================================================================
// vgm_enc_group_checker.sv : group assembly and schedule assertions
// =============================================================================
module vgm_enc_group_checker
  import vgm_enc_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               group_complete,
  input logic               group_start,
  input logic               ready_valid_q,
  input logic [COUNT_W-1:0] merged_count
);

  localparam int unsigned WAIT_MAX = 4;
  localparam int unsigned SINCE_W = 4;

  // ---------------------------------------------------------------------------
  // Independent spacing and wait counters
  // ---------------------------------------------------------------------------
  logic [SINCE_W-1:0] since_start_q;
  logic [SINCE_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= '1;
      wait_q        <= '0;
    end else begin
      if (group_start) begin
        since_start_q <= SINCE_W'(1);
      end else if (since_start_q != '1) begin
        since_start_q <= since_start_q + 1'b1;
      end
      if (!ready_valid_q || group_start) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_loop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_start |-> (since_start_q >= SINCE_W'(GROUP_SPACING)));

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_complete |-> !ready_valid_q || group_start);

  a_short_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= SINCE_W'(WAIT_MAX));

  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n) group_complete |-> (merged_count != '0));

endmodule

bind vgm_enc_group vgm_enc_group_checker u_group_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .group_complete(group_complete),
  .group_start   (group_start),
  .ready_valid_q (ready_valid_q),
  .merged_count  (merged.count)
);
