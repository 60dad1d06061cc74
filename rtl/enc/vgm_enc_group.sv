// =============================================================================
// vgm_enc_group.sv : group assembly and six-cycle group schedule
// =============================================================================
module vgm_enc_group
  import vgm_enc_pkg::*;
(
  input  logic      clk,
  input  logic      rst_n,
  input  line_ctx_t ctl_group_ctx,
  input  logic      xform_group_valid_s3,
  input  ycc_t      xform_group_ycc_s3,
  input  pix_tag_t  xform_group_tag_s3,
  input  ycc_t      ctl_group_above_s3,
  input  ycc_t      ctl_group_above_left_s3,
  output phase_t    group_phase_q,
  output group_t    group_head_q,
  output group_t    group_data_q
);

  localparam int unsigned GAP_W = $clog2(GROUP_SPACING + 1);

  // ---------------------------------------------------------------------------
  // Assembly of the group being received
  // ---------------------------------------------------------------------------
  group_t               asm_q;
  logic   [COUNT_W-1:0] asm_pos_q;
  logic   [COUNT_W-1:0] pix_pos;
  logic                 group_complete;
  group_t               merged;

  assign pix_pos = xform_group_tag_s3.group_start ? '0 : asm_pos_q;
  assign group_complete = xform_group_valid_s3 &&
      ((pix_pos == COUNT_W'(GROUP_N - 1)) || xform_group_tag_s3.last_pixel);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_pos_q <= '0;
    end else if (xform_group_valid_s3) begin
      asm_pos_q <= pix_pos + 1'b1;
    end
  end

  // The line context is taken with the line's first pixel, so a line command
  // that arrives while the previous line drains never reaches its groups.
  always_comb begin
    merged = asm_q;
    if (xform_group_tag_s3.first_pixel) begin
      merged.ctx = ctl_group_ctx;
    end
    if (xform_group_tag_s3.group_start) begin
      merged.first      = xform_group_tag_s3.first_group;
      merged.x          = xform_group_tag_s3.x;
      merged.above_left = ctl_group_above_left_s3;
    end
    merged.source[pix_pos] = xform_group_ycc_s3;
    merged.above[pix_pos]  = ctl_group_above_s3;
    merged.count           = pix_pos + 1'b1;
    merged.last            = xform_group_tag_s3.last_pixel;
  end

  always_ff @(posedge clk) begin
    if (xform_group_valid_s3) begin
      asm_q <= merged;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready group and start
  // ---------------------------------------------------------------------------
  // Starts are kept six cycles apart, the length of the reconstruction loop of
  // one group. Only a short last group ever waits, for at most four cycles.
  // A group is held in the head register for its qp cycle P0 and in the data
  // register for C0 to C5, because P0 of a group overlaps C5 of the one before.
  group_t             ready_q;
  logic               ready_valid_q;
  logic   [GAP_W-1:0] gap_q;
  logic               group_start;

  assign group_start = ready_valid_q && (gap_q == GAP_W'(GROUP_SPACING));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_valid_q <= 1'b0;
      gap_q         <= GAP_W'(GROUP_SPACING);
      group_phase_q <= '0;
    end else begin
      if (group_complete) begin
        ready_valid_q <= 1'b1;
      end else if (group_start) begin
        ready_valid_q <= 1'b0;
      end
      if (group_start) begin
        gap_q <= GAP_W'(1);
      end else if (gap_q != GAP_W'(GROUP_SPACING)) begin
        gap_q <= gap_q + 1'b1;
      end
      group_phase_q <= {group_phase_q[PHASE_N-2:0], group_start};
    end
  end

  always_ff @(posedge clk) begin
    if (group_complete) begin
      ready_q <= merged;
    end
    if (group_start) begin
      group_head_q <= ready_q;
    end
    if (group_phase_q[PH_P0]) begin
      group_data_q <= group_head_q;
    end
  end

endmodule
