// =============================================================================
// vgm_enc_predict.sv : MED prediction, mode choice and residual
// =============================================================================
module vgm_enc_predict
  import vgm_enc_pkg::*;
(
  input  logic      clk,
  input  logic      rst_n,
  input  logic      ctl_pred_bpp10,
  input  logic      ctl_pred_has_above,
  input  logic      xform_pred_valid_s3,
  input  ycc_t      xform_pred_ycc_s3,
  input  pix_tag_t  xform_pred_tag_s3,
  input  ycc_t      ctl_pred_above_s3,
  input  ycc_t      ctl_pred_above_left_s3,
  input  ycc_t      quant_pred_left,
  input  logic      quant_pred_group_clamp,
  output logic      pred_quant_valid_s4,
  output logic      pred_quant_mode_mid_s4,
  output ycc_calc_t pred_quant_residual_s4,
  output ycc_calc_t pred_quant_reference_s4,
  output pix_tag_t  pred_quant_tag_s4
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

  // ---------------------------------------------------------------------------
  // Mode of the pixel's group
  // ---------------------------------------------------------------------------
  logic group_mid_q;
  logic mode_mid_s3;

  assign mode_mid_s3 = xform_pred_tag_s3.group_start ?
      (!xform_pred_tag_s3.first_group && !group_mid_q && quant_pred_group_clamp) :
      group_mid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_mid_q <= 1'b0;
    end else if (xform_pred_valid_s3) begin
      group_mid_q <= mode_mid_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Prediction and residual
  // ---------------------------------------------------------------------------
  ycc_calc_t       source_s3;
  ycc_calc_t       left_s3;
  ycc_calc_t       above_s3;
  ycc_calc_t       above_left_s3;
  ycc_calc_t       predicted_s3;
  ycc_calc_t       reference_s3;
  ycc_calc_t       residual_s3;
  logic            has_left_s3;
  logic      [3:0] luma_shift_s3;
  logic      [3:0] chroma_shift_s3;

  assign source_s3 = ycc_widen(xform_pred_ycc_s3);
  assign left_s3 = ycc_widen(quant_pred_left);
  assign above_s3 = ycc_widen(ctl_pred_above_s3);
  assign above_left_s3 = ycc_widen(ctl_pred_above_left_s3);
  assign has_left_s3 = !xform_pred_tag_s3.first_pixel;
  assign luma_shift_s3 = luma_shift(ctl_pred_bpp10, mode_mid_s3);
  assign chroma_shift_s3 = chroma_shift(mode_mid_s3);

  assign predicted_s3.y = predict(
      ctl_pred_has_above, has_left_s3, LUMA_MID, left_s3.y, above_s3.y, above_left_s3.y
  );
  assign predicted_s3.co = predict(
      ctl_pred_has_above, has_left_s3, CHROMA_MID, left_s3.co, above_s3.co, above_left_s3.co
  );
  assign predicted_s3.cg = predict(
      ctl_pred_has_above, has_left_s3, CHROMA_MID, left_s3.cg, above_s3.cg, above_left_s3.cg
  );

  assign reference_s3.y = mode_mid_s3 ? LUMA_MID : predicted_s3.y;
  assign reference_s3.co = mode_mid_s3 ? CHROMA_MID : predicted_s3.co;
  assign reference_s3.cg = mode_mid_s3 ? CHROMA_MID : predicted_s3.cg;

  assign residual_s3.y = source_s3.y - reference_s3.y + round_half(luma_shift_s3);
  assign residual_s3.co = source_s3.co - reference_s3.co + round_half(chroma_shift_s3);
  assign residual_s3.cg = source_s3.cg - reference_s3.cg + round_half(chroma_shift_s3);

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_quant_valid_s4 <= 1'b0;
    end else begin
      pred_quant_valid_s4 <= xform_pred_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (xform_pred_valid_s3) begin
      pred_quant_mode_mid_s4  <= mode_mid_s3;
      pred_quant_residual_s4  <= residual_s3;
      pred_quant_reference_s4 <= reference_s3;
      pred_quant_tag_s4       <= xform_pred_tag_s3;
    end
  end

endmodule
