// =============================================================================
// vgm_coord_lines.sv : per-band store of the line homographies
// =============================================================================
module vgm_coord_lines
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Line stream from the pose unit
  input  logic        pose_coord_line_valid,
  output logic        coord_pose_line_ready,
  // The line index follows from the order, which the bound checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  input  coord_line_t pose_coord_line,
  /* verilator lint_on UNUSEDSIGNAL */

  // Setup, one line at a time in order
  output logic                           lines_setup_valid,
  output band_job_t                      lines_setup_job,
  output logic      [LINE_IN_BAND_W-1:0] lines_setup_index,
  output line_hom_t                      lines_setup_first,
  output hom_diff_t                      lines_setup_diff,
  input  logic                           setup_lines_take,

  // Bands held, for the trace
  output band_entry_t [BAND_ENTRIES-1:0] lines_trace_entry,
  output logic                           lines_trace_accept
);

  // Line l of a band carries 16 H_prev + (l + 1) (H_b - H_prev), so line 0
  // and the step from line 0 to line 1 give every line of the band. Lines 2
  // to 15 are accepted and checked against them by the bound checker.
  localparam int unsigned ENTRY_W = $clog2(BAND_ENTRIES);

  band_entry_t [  BAND_ENTRIES-1:0] entry;
  logic        [  BAND_ENTRIES-1:0] valid_q;
  logic        [               4:0] received_q     [BAND_ENTRIES];
  band_job_t                        job_q          [BAND_ENTRIES];
  line_hom_t                        first_q        [BAND_ENTRIES];
  hom_diff_t                        diff_q         [BAND_ENTRIES];
  logic                             active_q;
  logic        [       ENTRY_W-1:0] write_q;
  logic        [       ENTRY_W-1:0] receive_q;
  logic                             receive_open_q;
  logic        [       ENTRY_W-1:0] read_q;
  logic        [LINE_IN_BAND_W-1:0] read_index_q;
  logic                             accept;
  logic                             accept_first;
  logic                             take_last;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  // Nothing is accepted in reset or in its release cycle
  assign coord_pose_line_ready = active_q && (receive_open_q || !valid_q[write_q]);
  assign accept = pose_coord_line_valid && coord_pose_line_ready;
  assign accept_first = accept && !receive_open_q;
  assign take_last = setup_lines_take && (read_index_q == LINE_IN_BAND_W'(BAND_LINES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q        <= '0;
      receive_q      <= '0;
      receive_open_q <= 1'b0;
      read_q         <= '0;
      read_index_q   <= '0;
      active_q       <= 1'b0;
      valid_q        <= '0;
      for (int e = 0; e < BAND_ENTRIES; e++) begin
        received_q[e] <= '0;
      end
    end else begin
      active_q <= 1'b1;
      if (accept_first) begin
        write_q             <= write_q + 1'b1;
        receive_q           <= write_q;
        receive_open_q      <= 1'b1;
        valid_q[write_q]    <= 1'b1;
        received_q[write_q] <= 5'd1;
      end else if (accept) begin
        received_q[receive_q] <= received_q[receive_q] + 1'b1;
        if (received_q[receive_q] == 5'(BAND_LINES - 1)) begin
          receive_open_q <= 1'b0;
        end
      end

      if (setup_lines_take) begin
        read_index_q <= read_index_q + 1'b1;
      end
      if (take_last) begin
        valid_q[read_q] <= 1'b0;
        read_q          <= read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_first) begin
      job_q[write_q]   <= pose_coord_line.job;
      first_q[write_q] <= pose_coord_line.hom;
    end
    if (accept && receive_open_q && (received_q[receive_q] == 5'd1)) begin
      for (int i = 0; i < NUM_COEFFS; i++) begin
        diff_q[receive_q][i] <=
            DIFF_W'($signed(pose_coord_line.hom[i]) - $signed(first_q[receive_q][i]));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < BAND_ENTRIES; e++) begin
      entry[e].valid    = valid_q[e];
      entry[e].received = received_q[e];
      entry[e].job      = job_q[e];
      entry[e].first    = first_q[e];
      entry[e].diff     = diff_q[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Setup side
  // ---------------------------------------------------------------------------
  assign lines_setup_valid = valid_q[read_q] && (received_q[read_q] > 5'(read_index_q));
  assign lines_setup_job = entry[read_q].job;
  assign lines_setup_index = read_index_q;
  assign lines_setup_first = entry[read_q].first;
  assign lines_setup_diff = entry[read_q].diff;
  assign lines_trace_entry = entry;
  assign lines_trace_accept = accept;

endmodule
