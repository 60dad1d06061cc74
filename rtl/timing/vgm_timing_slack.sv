// =============================================================================
// vgm_timing_slack.sv : cycles left to the warp line's deadline
// =============================================================================
module vgm_timing_slack
  import vgm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               timing_slack_run,
    input  logic [ LINE_W-1:0] timing_slack_h,
    input  logic [ LINE_W-1:0] timing_slack_v,
    input  logic [ LINE_W-1:0] timing_slack_h_total,
    input  logic [ LINE_W-1:0] timing_slack_v_total,
    input  logic [ LINE_W-1:0] timing_slack_next_h_total,
    input  logic               coord_timing_line_valid,
    input  logic [ LINE_W-1:0] coord_timing_line,
    output logic [SLACK_W-1:0] timing_axi_slack
);

  localparam int unsigned PROD_W = 2 * LINE_W;
  localparam int unsigned SUM_W = PROD_W + 2;

  // The result leaves three cycles after the raster state it is computed
  // from, so two cycles are taken off to report the slack of the previous
  // cycle as a plain output register would.
  localparam int unsigned PIPE_CATCHUP = 2;

  logic                     valid_s1_q;
  logic        [LINE_W-1:0] current_lines_s1_q;
  logic        [LINE_W-1:0] next_lines_s1_q;
  logic        [LINE_W-1:0] h_s1_q;
  logic        [LINE_W-1:0] h_total_s1_q;
  logic        [LINE_W-1:0] next_h_total_s1_q;
  logic                     valid_s2_q;
  logic        [PROD_W-1:0] current_cycles_s2_q;
  logic        [PROD_W-1:0] next_cycles_s2_q;
  logic        [LINE_W-1:0] h_s2_q;
  logic signed [ SUM_W-1:0] slack_s3;
  logic                     in_current_frame;

  // ---------------------------------------------------------------------------
  // Stage 1: lines to the slot
  // ---------------------------------------------------------------------------
  // A line whose slot has passed in this frame is taken in the next one.
  assign in_current_frame = (coord_timing_line > timing_slack_v) ||
      ((coord_timing_line == timing_slack_v) && (timing_slack_h == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= timing_slack_run && coord_timing_line_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (timing_slack_run) begin
      if (in_current_frame) begin
        current_lines_s1_q <= coord_timing_line - timing_slack_v;
        next_lines_s1_q    <= '0;
      end else begin
        current_lines_s1_q <= timing_slack_v_total - timing_slack_v;
        next_lines_s1_q    <= coord_timing_line;
      end
      h_s1_q            <= timing_slack_h;
      h_total_s1_q      <= timing_slack_h_total;
      next_h_total_s1_q <= timing_slack_next_h_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: line products
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      current_cycles_s2_q <= current_lines_s1_q * h_total_s1_q;
      next_cycles_s2_q    <= next_lines_s1_q * next_h_total_s1_q;
      h_s2_q              <= h_s1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: sum and saturate
  // ---------------------------------------------------------------------------
  assign slack_s3 = SUM_W'(current_cycles_s2_q) + SUM_W'(next_cycles_s2_q) -
      SUM_W'(h_s2_q) - SUM_W'(PIPE_CATCHUP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_axi_slack <= '1;
    end else if (!valid_s2_q) begin
      timing_axi_slack <= '1;
    end else if (slack_s3 < 0) begin
      timing_axi_slack <= '0;
    end else if (slack_s3 > SUM_W'(2 ** SLACK_W - 1)) begin
      timing_axi_slack <= '1;
    end else begin
      timing_axi_slack <= SLACK_W'(slack_s3);
    end
  end

endmodule
