// =============================================================================
// vgm_enc_quant.sv : residual quantizer and reconstruction
// =============================================================================
module vgm_enc_quant
  import vgm_enc_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       ctl_quant_bpp10,
  input  logic                       pred_quant_valid_s4,
  input  logic                       pred_quant_mode_mid_s4,
  input  ycc_calc_t                  pred_quant_residual_s4,
  input  ycc_calc_t                  pred_quant_reference_s4,
  input  pix_tag_t                   pred_quant_tag_s4,
  output ycc_t                       quant_pred_left,
  output logic                       quant_pred_group_clamp,
  output logic                       quant_out_valid_s5,
  output ycc_t                       quant_out_recon_s5,
  output logic        [ABOVE_AW-1:0] quant_out_x_s5,
  output pix_fields_t                quant_out_fields_s5
);

  // ---------------------------------------------------------------------------
  // Component quantizer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    calc_t q;
    calc_t recon;
    logic  clamp;
  } quant_result_t;

  function automatic quant_result_t quantize(input calc_t residual, input calc_t reference,
                                             input logic [3:0] shift, input calc_t q_high,
                                             input calc_t value_low);
    quant_result_t result;
    calc_t         raw;
    calc_t         q_low;
    calc_t         value;
    q_low = -q_high - calc_t'(1);
    raw   = residual >>> shift;
    if (raw > q_high) begin
      result.q = q_high;
    end else if (raw < q_low) begin
      result.q = q_low;
    end else begin
      result.q = raw;
    end
    result.clamp = (result.q != raw);
    value        = reference + (result.q <<< shift);
    if (value > COMP_HIGH) begin
      result.recon = COMP_HIGH;
    end else if (value < value_low) begin
      result.recon = value_low;
    end else begin
      result.recon = value;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Quantize and reconstruct
  // ---------------------------------------------------------------------------
  quant_result_t       luma_s4;
  quant_result_t       co_s4;
  quant_result_t       cg_s4;
  logic                clamp_s4;
  logic          [3:0] luma_step_s4;
  logic          [3:0] chroma_step_s4;
  calc_t               luma_high_s4;

  assign luma_step_s4 = luma_shift(ctl_quant_bpp10, pred_quant_mode_mid_s4);
  assign chroma_step_s4 = chroma_shift(pred_quant_mode_mid_s4);
  assign luma_high_s4 = luma_q_high(ctl_quant_bpp10);

  assign luma_s4 = quantize(
      pred_quant_residual_s4.y, pred_quant_reference_s4.y, luma_step_s4, luma_high_s4, LUMA_LOW
  );
  assign co_s4 = quantize(
      pred_quant_residual_s4.co, pred_quant_reference_s4.co, chroma_step_s4, CHROMA_Q_HI, CHROMA_LOW
  );
  assign cg_s4 = quantize(
      pred_quant_residual_s4.cg, pred_quant_reference_s4.cg, chroma_step_s4, CHROMA_Q_HI, CHROMA_LOW
  );

  assign clamp_s4 = luma_s4.clamp || co_s4.clamp || cg_s4.clamp;

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_out_valid_s5     <= 1'b0;
      quant_pred_group_clamp <= 1'b0;
    end else begin
      quant_out_valid_s5 <= pred_quant_valid_s4;
      if (pred_quant_valid_s4) begin
        quant_pred_group_clamp <= clamp_s4 ||
            (!pred_quant_tag_s4.group_start && quant_pred_group_clamp);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pred_quant_valid_s4) begin
      quant_out_recon_s5.y            <= luma_s4.recon[LUMA_W-1:0];
      quant_out_recon_s5.co           <= co_s4.recon[CHROMA_W-1:0];
      quant_out_recon_s5.cg           <= cg_s4.recon[CHROMA_W-1:0];
      quant_out_x_s5                  <= pred_quant_tag_s4.x;
      quant_out_fields_s5.mode_mid    <= pred_quant_mode_mid_s4;
      quant_out_fields_s5.group_start <= pred_quant_tag_s4.group_start;
      quant_out_fields_s5.last_pixel  <= pred_quant_tag_s4.last_pixel;
      quant_out_fields_s5.q_y         <= luma_s4.q[LUMA_Q_W-1:0];
      quant_out_fields_s5.q_co        <= co_s4.q[CHROMA_Q_W-1:0];
      quant_out_fields_s5.q_cg        <= cg_s4.q[CHROMA_Q_W-1:0];
    end
  end

  assign quant_pred_left = quant_out_recon_s5;

  // Line-start flags are spent in the predictor
  logic unused_tag_flags;
  assign unused_tag_flags = ^{pred_quant_tag_s4.first_pixel, pred_quant_tag_s4.first_group};

endmodule
