// =============================================================================
// vgm_enc_predict.sv : MED prediction and predicted quantizer chain
// =============================================================================
module vgm_enc_predict
  import vgm_enc_pkg::*;
(
  input  logic                     clk,
  input  phase_t                   group_phase_q,
  input  group_t                   group_data_q,
  input  qp_shift_t                rate_shift_q,
  input  ycc_t                     quant_pred_left_q,
  output comp_vec_t  [GROUP_N-1:0] pred_quant_residual,
  output comp_size_t [GROUP_N-1:0] pred_quant_size,
  output ycc_t       [GROUP_N-1:0] pred_quant_recon
);

  // ---------------------------------------------------------------------------
  // Component predictor
  // ---------------------------------------------------------------------------
  function automatic calc_t predict(input logic has_above, input logic has_left, input calc_t mid,
                                    input calc_t left, input calc_t above, input calc_t above_left);
    calc_t high;
    calc_t low;
    high = (left >= above) ? left : above;
    low  = (left >= above) ? above : left;
    if (!has_above && !has_left) return mid;
    if (!has_above) return left;
    if (!has_left) return above;
    if (above_left >= high) return low;
    if (above_left <= low) return high;
    return left + above - above_left;
  endfunction

  function automatic calc_t half_step(input logic [SHIFT_W-1:0] shift);
    return (shift == '0) ? calc_t'(0) : calc_t'(1) <<< (shift - 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Pixel in its first cycle: prediction and residual
  // ---------------------------------------------------------------------------
  // Pixel j of the group has its first cycle in C(2j) and its second in
  // C(2j + 1). The left value is the candidate of the pixel before, or the
  // final reconstruction of the previous group for pixel 0.
  logic      [COUNT_W-1:0] pixel;
  logic                    first_cycle;
  ycc_t                    left;
  ycc_t                    above;
  ycc_t                    above_left;
  logic                    has_left;
  comp_vec_t               source_vec;
  comp_vec_t               left_vec;
  comp_vec_t               above_vec;
  comp_vec_t               above_left_vec;
  comp_vec_t               prediction;
  comp_vec_t               residual;
  ycc_t      [GROUP_N-1:0] cand_q;

  always_comb begin
    pixel = '0;
    if (group_phase_q[PH_C2] || group_phase_q[PH_C3]) pixel = COUNT_W'(1);
    if (group_phase_q[PH_C4] || group_phase_q[PH_C5]) pixel = COUNT_W'(2);
  end

  assign first_cycle    = group_phase_q[PH_C0] || group_phase_q[PH_C2] || group_phase_q[PH_C4];
  assign left           = (pixel == '0) ? quant_pred_left_q : cand_q[pixel-1'b1];
  assign above          = group_data_q.above[pixel];
  assign above_left     = (pixel == '0) ? group_data_q.above_left : group_data_q.above[pixel-1'b1];
  assign has_left       = !(group_data_q.first && (pixel == '0));

  assign source_vec     = ycc_vec(group_data_q.source[pixel]);
  assign left_vec       = ycc_vec(left);
  assign above_vec      = ycc_vec(above);
  assign above_left_vec = ycc_vec(above_left);

  comp_size_t size;

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      calc_t mid;
      mid = comp_mid(k);
      prediction[k] = predict(group_data_q.ctx.has_above, has_left, mid, left_vec[k], above_vec[k],
                              above_left_vec[k]);
      residual[k] = (source_vec[k] - prediction[k] + half_step(comp_shift(rate_shift_q, k))) >>>
          comp_shift(rate_shift_q, k);
      size[k] = residual_size(residual[k]);
    end
  end

  // The size is formed with the residual, so the mode decision in C5 starts
  // from registers.
  comp_vec_t                prediction_q;
  comp_vec_t                residual_now_q;
  comp_vec_t  [GROUP_N-1:0] residual_q;
  comp_size_t [GROUP_N-1:0] size_q;

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      prediction_q      <= prediction;
      residual_now_q    <= residual;
      residual_q[pixel] <= residual;
      size_q[pixel]     <= size;
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel in its second cycle: candidate reconstruction
  // ---------------------------------------------------------------------------
  logic      second_cycle;
  comp_vec_t candidate;

  assign second_cycle = group_phase_q[PH_C1] || group_phase_q[PH_C3] || group_phase_q[PH_C5];

  always_comb begin
    for (int k = 0; k < NUM_COMP; k++) begin
      candidate[k] =
          clamp_comp(prediction_q[k] + (residual_now_q[k] <<< comp_shift(rate_shift_q, k)), k);
    end
  end

  always_ff @(posedge clk) begin
    if (second_cycle) begin
      cand_q[pixel] <= vec_ycc(candidate);
    end
  end

  // The third pixel's candidate goes to the mode decision in C5 itself
  always_comb begin
    pred_quant_residual         = residual_q;
    pred_quant_size             = size_q;
    pred_quant_recon            = cand_q;
    pred_quant_recon[GROUP_N-1] = vec_ycc(candidate);
  end

  // Group flags other than first are spent elsewhere
  logic unused_group;
  assign unused_group = ^{group_data_q.last, group_data_q.count, group_data_q.x,
                          group_data_q.ctx.bpp10, group_data_q.ctx.chunk_words,
                          group_data_q.ctx.first_limit, group_phase_q[PH_P0],
                          group_phase_q[PH_D]};

endmodule
