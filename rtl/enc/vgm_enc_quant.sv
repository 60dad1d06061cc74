// =============================================================================
// vgm_enc_quant.sv : flat test, midpoint quantizer and mode decision
// =============================================================================
module vgm_enc_quant
  import vgm_enc_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  phase_t                     group_phase_q,
  input  group_t                     group_data_q,
  input  qp_shift_t                  rate_shift_q,
  input  logic signed [  BITS_W-1:0] rate_limit_q,
  input  qp_shift_t                  rate_mid_shift_q,
  input  logic        [  COST_W-1:0] rate_mid_cost_q,
  input  comp_vec_t   [ GROUP_N-1:0] pred_quant_residual,
  input  comp_size_t  [ GROUP_N-1:0] pred_quant_size,
  input  ycc_t        [ GROUP_N-1:0] pred_quant_recon,
  output ycc_t                       quant_pred_left_q,
  output logic        [  COST_W-1:0] quant_rate_cost_q,
  output logic                       quant_entropy_valid_q,
  output group_code_t                quant_entropy_code_q,
  output logic                       quant_out_valid_q,
  output logic        [ABOVE_AW-1:0] quant_out_x_q,
  output logic        [ COUNT_W-1:0] quant_out_count_q,
  output ycc_t        [ GROUP_N-1:0] quant_out_recon_q
);

  typedef logic signed [BITS_W-1:0] bits_t;

  function automatic calc_t half_step(input logic [SHIFT_W-1:0] shift);
    return (shift == '0) ? calc_t'(0) : calc_t'(1) <<< (shift - 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Left reference of the group
  // ---------------------------------------------------------------------------
  ycc_t                    reference;
  comp_vec_t               reference_vec;
  comp_vec_t [GROUP_N-1:0] source_vec;

  always_comb begin
    for (int j = 0; j < GROUP_N; j++) begin
      source_vec[j] = ycc_vec(group_data_q.source[j]);
    end
  end

  always_comb begin
    reference = quant_pred_left_q;
    if (group_data_q.first) begin
      reference = group_data_q.ctx.has_above ? group_data_q.above[0] :
          vec_ycc({comp_mid(2), comp_mid(1), comp_mid(0)});
    end
  end

  assign reference_vec = ycc_vec(reference);

  // ---------------------------------------------------------------------------
  // C0 and C1: flat test at the group's qp
  // ---------------------------------------------------------------------------
  comp_vec_t [GROUP_N-1:0] flat_error;
  comp_vec_t [GROUP_N-1:0] flat_error_q;
  logic                    flat_zero;
  logic                    flat_q;

  always_comb begin
    for (int j = 0; j < GROUP_N; j++) begin
      for (int k = 0; k < NUM_COMP; k++) begin
        flat_error[j][k] = source_vec[j][k] - reference_vec[k] +
            half_step(comp_shift(rate_shift_q, k));
      end
    end
  end

  always_comb begin
    flat_zero = 1'b1;
    for (int j = 0; j < GROUP_N; j++) begin
      for (int k = 0; k < NUM_COMP; k++) begin
        if ((COUNT_W'(j) < group_data_q.count) && ((flat_error_q[j][k] >>> comp_shift(
                rate_shift_q, k
            )) != '0)) begin
          flat_zero = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_phase_q[PH_C0]) begin
      flat_error_q <= flat_error;
    end
    if (group_phase_q[PH_C1]) begin
      flat_q <= flat_zero;
    end
  end

  // ---------------------------------------------------------------------------
  // C2 and C3: midpoint quantizer at the midpoint qp
  // ---------------------------------------------------------------------------
  comp_vec_t [GROUP_N-1:0] mid_residual;
  comp_vec_t [GROUP_N-1:0] mid_residual_q;
  ycc_t      [GROUP_N-1:0] mid_recon;
  ycc_t      [GROUP_N-1:0] mid_recon_q;

  always_comb begin
    for (int j = 0; j < GROUP_N; j++) begin
      comp_vec_t value;
      for (int k = 0; k < NUM_COMP; k++) begin
        mid_residual[j][k] = (source_vec[j][k] - comp_mid(k)) >>> comp_shift(rate_mid_shift_q, k);
        value[k] = comp_mid(k) + (mid_residual_q[j][k] <<< comp_shift(rate_mid_shift_q, k)) +
            half_step(comp_shift(rate_mid_shift_q, k));
      end
      mid_recon[j] = vec_ycc(value);
    end
  end

  always_ff @(posedge clk) begin
    if (group_phase_q[PH_C2]) begin
      mid_residual_q <= mid_residual;
    end
    if (group_phase_q[PH_C3]) begin
      mid_recon_q <= mid_recon;
    end
  end

  // ---------------------------------------------------------------------------
  // C5: predicted cost and mode
  // ---------------------------------------------------------------------------
  logic        [NUM_COMP-1:0][SIZE_W-1:0] prev_size_q;
  logic        [NUM_COMP-1:0][SIZE_W-1:0] prev_size;
  logic        [NUM_COMP-1:0][SIZE_W-1:0] group_size;
  logic        [NUM_COMP-1:0][SIZE_W-1:0] delta_mag;
  logic        [NUM_COMP-1:0]             delta_neg;
  logic        [NUM_COMP-1:0][SIZE_W-1:0] mid_field;
  logic        [  COST_W-1:0]             pred_cost;
  logic                                   pred_fits;
  group_mode_e                            mode;
  logic        [  COST_W-1:0]             cost;
  ycc_t        [ GROUP_N-1:0]             final_recon;
  group_code_t                            code;
  logic        [ COUNT_W-1:0]             last_pixel;

  assign prev_size  = group_data_q.first ? '0 : prev_size_q;
  assign last_pixel = group_data_q.count - 1'b1;

  always_comb begin
    pred_cost = COST_W'(1);
    for (int k = 0; k < NUM_COMP; k++) begin
      logic [DELTA_W-1:0] delta;
      logic [ COST_W-1:0] size_bits;
      group_size[k] = '0;
      for (int j = 0; j < GROUP_N; j++) begin
        if ((COUNT_W'(j) < group_data_q.count) && (pred_quant_size[j][k] > group_size[k])) begin
          group_size[k] = pred_quant_size[j][k];
        end
      end
      delta = {1'b0, group_size[k]} - {1'b0, prev_size[k]};
      delta_neg[k] = delta[DELTA_W-1];
      delta_mag[k] = delta_neg[k] ? SIZE_W'(-delta) : delta[SIZE_W-1:0];
      size_bits    = (group_data_q.count[1] ? COST_W'({group_size[k], 1'b0}) : '0) +
          (group_data_q.count[0] ? COST_W'(group_size[k]) : '0);
      pred_cost    = pred_cost + size_bits +
          ((delta_mag[k] == '0) ? COST_W'(1) : COST_W'(delta_mag[k]) + COST_W'(2));
      mid_field[k] = comp_depth(k) - comp_shift(rate_mid_shift_q, k);
    end
    pred_fits = (bits_t'(pred_cost) <= rate_limit_q) && (pred_cost <= rate_mid_cost_q);
  end

  always_comb begin
    if (flat_q) begin
      mode = MODE_FLAT;
    end else if (pred_fits) begin
      mode = MODE_PRED;
    end else begin
      mode = MODE_MID;
    end
    unique case (mode)
      MODE_FLAT: cost = COST_W'(2);
      MODE_PRED: cost = pred_cost;
      default:   cost = rate_mid_cost_q;
    endcase
    for (int j = 0; j < GROUP_N; j++) begin
      unique case (mode)
        MODE_FLAT: final_recon[j] = reference;
        MODE_PRED: final_recon[j] = pred_quant_recon[j];
        default:   final_recon[j] = mid_recon_q[j];
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Coded group
  // ---------------------------------------------------------------------------
  always_comb begin
    code.mode        = mode;
    code.first       = group_data_q.first;
    code.last        = group_data_q.last;
    code.count       = group_data_q.count;
    code.chunk_words = group_data_q.ctx.chunk_words;
    code.prefix_on   = (mode == MODE_PRED) ? '1 : '0;
    code.delta_neg   = delta_neg;
    code.delta_mag   = delta_mag;
    code.width       = (mode == MODE_PRED) ? group_size : mid_field;
    for (int j = 0; j < GROUP_N; j++) begin
      for (int k = 0; k < NUM_COMP; k++) begin
        code.residual[j][k] = (mode == MODE_PRED) ? pred_quant_residual[j][k][RESID_W-1:0] :
            mid_residual_q[j][k][RESID_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group state and outputs
  // ---------------------------------------------------------------------------
  logic decide;
  logic unused_group;

  assign unused_group = ^{group_data_q.above_left, group_phase_q[PH_P0], group_phase_q[PH_C4],
                          group_phase_q[PH_D]};

  assign decide = group_phase_q[PH_C5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_size_q           <= '0;
      quant_rate_cost_q     <= '0;
      quant_entropy_valid_q <= 1'b0;
      quant_out_valid_q     <= 1'b0;
    end else begin
      quant_entropy_valid_q <= decide;
      quant_out_valid_q     <= decide;
      if (decide) begin
        quant_rate_cost_q <= cost;
        unique case (mode)
          MODE_FLAT: prev_size_q <= '0;
          MODE_PRED: prev_size_q <= group_size;
          default:   prev_size_q <= mid_field;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      quant_pred_left_q    <= (last_pixel < COUNT_W'(GROUP_N)) ? final_recon[last_pixel] : '0;
      quant_entropy_code_q <= code;
      quant_out_x_q        <= group_data_q.x;
      quant_out_count_q    <= group_data_q.count;
      quant_out_recon_q    <= final_recon;
    end
  end

endmodule
