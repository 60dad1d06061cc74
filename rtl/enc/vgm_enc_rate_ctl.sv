// =============================================================================
// vgm_enc_rate_ctl.sv : fullness, qp, budget guard and midpoint qp
// =============================================================================
module vgm_enc_rate_ctl
  import vgm_enc_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  phase_t                   group_phase_q,
  input  group_t                   group_head_q,
  input  group_t                   group_data_q,
  input  logic        [COST_W-1:0] quant_rate_cost_q,
  output logic        [  QP_W-1:0] rate_qp_q,
  output qp_shift_t                rate_shift_q,
  output logic signed [BITS_W-1:0] rate_limit_q,
  output logic        [  QP_W-1:0] rate_mid_qp_q,
  output qp_shift_t                rate_mid_shift_q,
  output logic        [COST_W-1:0] rate_mid_cost_q
);

  typedef logic signed [BITS_W-1:0] bits_t;

  // ---------------------------------------------------------------------------
  // P0: activity step and qp
  // ---------------------------------------------------------------------------
  // The fullness register holds F of the previous group here, the lagged value
  // the qp rule asks for, because it is rewritten only in C0.
  bits_t                    fullness_q;
  bits_t                    fullness_used;
  logic        [LUMA_W-1:0] luma_high;
  logic        [LUMA_W-1:0] luma_low;
  logic        [LUMA_W-1:0] activity;
  logic        [  QP_W-1:0] base_qp;
  logic signed [  QP_W+1:0] stepped_qp;
  logic        [  QP_W-1:0] group_qp;

  assign fullness_used = group_head_q.first ? '0 : fullness_q;

  always_comb begin
    luma_high = group_head_q.above[0].y;
    luma_low  = group_head_q.above[0].y;
    if (!group_head_q.first) begin
      luma_high = group_head_q.above_left.y;
      luma_low  = group_head_q.above_left.y;
    end
    for (int j = 0; j < GROUP_N; j++) begin
      if (COUNT_W'(j) < group_head_q.count) begin
        if (group_head_q.above[j].y > luma_high) luma_high = group_head_q.above[j].y;
        if (group_head_q.above[j].y < luma_low) luma_low = group_head_q.above[j].y;
      end
    end
    activity = luma_high - luma_low;
  end

  always_comb begin
    base_qp = '0;
    for (int j = 0; j < NUM_THRESHOLDS; j++) begin
      if (fullness_used >= rate_threshold(group_head_q.ctx.bpp10, j)) base_qp = base_qp + 1'b1;
    end
    stepped_qp = (QP_W + 2)'(base_qp);
    if (group_head_q.ctx.has_above) begin
      if (activity < LUMA_W'(ACTIVITY_SPLIT)) begin
        stepped_qp = stepped_qp - 1'b1;
      end else begin
        stepped_qp = stepped_qp + 1'b1;
      end
    end
    if (stepped_qp < 0) begin
      group_qp = '0;
    end else if (stepped_qp > (QP_W + 2)'(QP_MAX)) begin
      group_qp = QP_W'(QP_MAX);
    end else begin
      group_qp = stepped_qp[QP_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (group_phase_q[PH_P0]) begin
      rate_qp_q    <= group_qp;
      rate_shift_q <= qp_shift(group_qp);
    end
  end

  // ---------------------------------------------------------------------------
  // C0: fullness and guard limit after the previous group
  // ---------------------------------------------------------------------------
  // The limit B - U_g - R_{g+1} is carried from group to group. Each group adds
  // back the reserve of the next one, 2 + 3n, and spends its own cost.
  logic  [COUNT_W-1:0] prev_count_q;
  bits_t               prev_rate;
  bits_t               reserve_next;

  assign prev_rate = group_data_q.ctx.bpp10 ?
      bits_t'({prev_count_q, 3'b000}) + bits_t'({prev_count_q, 1'b0}) :
      bits_t'({prev_count_q, 3'b000});
  assign reserve_next = bits_t'(2) + bits_t'({group_data_q.count, 1'b0}) +
      bits_t'(group_data_q.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fullness_q   <= '0;
      rate_limit_q <= '0;
      prev_count_q <= '0;
    end else if (group_phase_q[PH_C0]) begin
      prev_count_q <= group_data_q.count;
      if (group_data_q.first) begin
        fullness_q   <= '0;
        rate_limit_q <= group_data_q.ctx.first_limit;
      end else begin
        fullness_q   <= fullness_q + bits_t'(quant_rate_cost_q) - prev_rate;
        rate_limit_q <= rate_limit_q + reserve_next - bits_t'(quant_rate_cost_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // C1: midpoint qp
  // ---------------------------------------------------------------------------
  logic [QP_W-1:0] mid_qp;

  always_comb begin
    mid_qp = QP_W'(QP_MAX);
    for (int qp = QP_MAX; qp >= 0; qp--) begin
      if ((QP_W'(qp) >= rate_qp_q) && (bits_t'(mid_cost(
              QP_W'(qp), group_data_q.count
          )) <= rate_limit_q)) begin
        mid_qp = QP_W'(qp);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_phase_q[PH_C1]) begin
      rate_mid_qp_q    <= mid_qp;
      rate_mid_shift_q <= qp_shift(mid_qp);
      rate_mid_cost_q  <= mid_cost(mid_qp, group_data_q.count);
    end
  end

  // Pixel values and positions belong to the quantizer loop
  logic unused_group;
  assign unused_group = ^{group_head_q.source, group_head_q.x, group_head_q.last,
                          group_head_q.ctx.chunk_words, group_head_q.ctx.first_limit,
                          group_head_q.above_left.co, group_head_q.above_left.cg,
                          group_data_q.source, group_data_q.above, group_data_q.above_left,
                          group_data_q.x, group_data_q.last, group_data_q.ctx.has_above,
                          group_data_q.ctx.chunk_words, group_phase_q[PH_D],
                          group_phase_q[PH_C5:PH_C2]};
  for (genvar j = 0; j < GROUP_N; j++) begin : g_unused_chroma
    logic unused_chroma;
    assign unused_chroma = ^{group_head_q.above[j].co, group_head_q.above[j].cg};
  end

endmodule
