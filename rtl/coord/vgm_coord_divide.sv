// =============================================================================
// vgm_coord_divide.sv : correctly rounded perspective divide of one channel
// =============================================================================
module vgm_coord_divide
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
(
  input  logic                     clk,
  input  logic                     div_en,
  input  logic signed  [PIX_W-1:0] div_u,       // 2^-58 texel, UV_LAG after W
  input  logic signed  [PIX_W-1:0] div_v,
  input  logic signed  [PIX_W-1:0] div_w,       // 2^-70
  input  logic         [PIX_W-2:0] div_w_late,  // W again, with U and V
  input  logic         [     31:0] div_w_min,   // unsigned 16.16
  input  logic                     div_error,
  output logic                     div_valid,
  output texel_coord_t             div_coord
);

  // The code is floor(2^20 U / W + 1/2). U and W are shifted together until W
  // is normalized, the reciprocal gives k = floor(estimate) with an error
  // below 1/2, and the sign of 2^21 U - (2k + 1) W picks k or k + 1. That
  // difference is below 2W < 2^(WMAG_W + 1) in magnitude, so only the low
  // WMAG_W - 19 bits of U reach the test. The estimate's error budget is in
  // the interface specification, section 5.2.
  localparam int unsigned WMAG_W = PIX_W - 1;  // W magnitude when positive
  localparam int unsigned NORM_W = PIX_W + 4;  // shifted U and V
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned RECIP_W = 28;  // 0.28 reciprocal
  localparam int unsigned TOP_W = 30;  // top bits of the shifted U and V
  localparam int unsigned EST_W = TOP_W + RECIP_W + 1;
  localparam int unsigned EST_SHIFT = 32;  // estimate to code units
  localparam int unsigned EST_DROP = 25;  // estimate row bits left out below 2^25
  localparam int unsigned K_W = EST_W - EST_SHIFT;
  localparam int unsigned LOW_U_W = WMAG_W + 2 - 21;

  typedef struct packed {
    logic               ovf;
    logic               sign;
    logic [LOW_U_W-1:0] low;
  } numer_bits_t;

  typedef struct packed {
    logic        valid;
    numer_bits_t bits;
  } numer_t;

  function automatic logic [SHIFT_W-1:0] lead_zeros(input logic [WMAG_W-1:0] value);
    lead_zeros = SHIFT_W'(WMAG_W);
    for (int i = 0; i < WMAG_W; i++) begin
      if (value[i]) begin
        lead_zeros = SHIFT_W'(WMAG_W - 1 - i);
      end
    end
  endfunction

  function automatic logic [SHIFT_W-1:0] sign_run(input logic signed [PIX_W-1:0] value);
    logic [NORM_W-2:0] bits;
    bits     = (NORM_W - 1)'(value) ^ {(NORM_W - 1) {value[PIX_W-1]}};
    sign_run = SHIFT_W'(NORM_W - 1);
    for (int i = 0; i < NORM_W - 1; i++) begin
      if (bits[i]) begin
        sign_run = SHIFT_W'(NORM_W - 2 - i);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // W stage 1: validity and leading zeros
  // ---------------------------------------------------------------------------
  logic               valid1_q;
  logic [SHIFT_W-1:0] shift1_q;
  logic [ WMAG_W-1:0] w1_q;
  logic               w_positive;
  logic               w_above_min;

  assign w_positive  = !div_w[PIX_W-1] && (div_w != '0);
  assign w_above_min = 32'(div_w[WMAG_W-1:W_MIN_SHIFT]) >= div_w_min;

  always_ff @(posedge clk) begin
    if (div_en) begin
      valid1_q <= w_positive && w_above_min && !div_error;
      shift1_q <= lead_zeros(div_w[WMAG_W-1:0]);
      w1_q     <= div_w[WMAG_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // W stage 2: mantissa
  // ---------------------------------------------------------------------------
  // Bits below the mantissa are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WMAG_W-1:0] w_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      26:0] mant2_q;
  logic              valid2_q;

  assign w_norm = w1_q << shift1_q;

  always_ff @(posedge clk) begin
    if (div_en) begin
      mant2_q  <= w_norm[WMAG_W-1-:27];
      valid2_q <= valid1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal, with W carried beside it
  // ---------------------------------------------------------------------------
  logic [RECIP_W-1:0] recip;
  logic [ WMAG_W-1:0] w_r;
  logic               valid_r;
  logic [SHIFT_W-1:0] shift_uv;

  vgm_coord_recip u_recip (
    .clk        (clk),
    .recip_en   (div_en),
    .recip_mant (mant2_q),
    .recip_value(recip)
  );

  vgm_coord_delay #(
    .WIDTH(1),
    .DEPTH(RECIP_LAT)
  ) u_delay_recip (
    .clk      (clk),
    .delay_en (div_en),
    .delay_in (valid2_q),
    .delay_out(valid_r)
  );

  // The shift meets U and V, which arrive UV_LAG advances after their W
  vgm_coord_delay #(
    .WIDTH(SHIFT_W),
    .DEPTH(UV_LAG)
  ) u_delay_shift (
    .clk      (clk),
    .delay_en (div_en),
    .delay_in (shift1_q),
    .delay_out(shift_uv)
  );

  // ---------------------------------------------------------------------------
  // U and V stage 1: sign runs
  // ---------------------------------------------------------------------------
  logic        [SHIFT_W-1:0] run_u1_q;
  logic        [SHIFT_W-1:0] run_v1_q;
  logic signed [  PIX_W-1:0] u1_q;
  logic signed [  PIX_W-1:0] v1_q;
  logic        [ WMAG_W-1:0] w_late1_q;

  always_ff @(posedge clk) begin
    if (div_en) begin
      run_u1_q  <= sign_run(div_u);
      run_v1_q  <= sign_run(div_v);
      u1_q      <= div_u;
      v1_q      <= div_v;
      w_late1_q <= div_w_late;
    end
  end

  // ---------------------------------------------------------------------------
  // U and V stage 2: normalize by the shift of W
  // ---------------------------------------------------------------------------
  // Bits below the estimate's numerator are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [NORM_W-1:0] u_norm;
  logic signed [NORM_W-1:0] v_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  numer_bits_t              numer_u2_q;
  numer_bits_t              numer_v2_q;
  logic signed [ TOP_W-1:0] top_u_r;
  logic signed [ TOP_W-1:0] top_v_r;
  numer_t                   numer_u_r;
  numer_t                   numer_v_r;

  assign u_norm = NORM_W'(u1_q) <<< shift_uv;
  assign v_norm = NORM_W'(v1_q) <<< shift_uv;

  always_ff @(posedge clk) begin
    if (div_en) begin
      numer_u2_q.ovf  <= shift_uv > run_u1_q;
      numer_u2_q.sign <= u1_q[PIX_W-1];
      numer_u2_q.low  <= u1_q[LOW_U_W-1:0];
      numer_v2_q.ovf  <= shift_uv > run_v1_q;
      numer_v2_q.sign <= v1_q[PIX_W-1];
      numer_v2_q.low  <= v1_q[LOW_U_W-1:0];
      top_u_r         <= u_norm[NORM_W-1-:TOP_W];
      top_v_r         <= v_norm[NORM_W-1-:TOP_W];
      w_r             <= w_late1_q;
    end
  end

  // Validity comes with W
  assign numer_u_r = {valid_r, numer_u2_q};
  assign numer_v_r = {valid_r, numer_v2_q};

  // ---------------------------------------------------------------------------
  // Quotient estimates, U and V
  // ---------------------------------------------------------------------------
  // R is taken in radix-4 Booth digits, which both estimates share. Each row
  // has its sign bit inverted and one constant stands for the sign extension
  // of all rows. Row bits below 2^EST_DROP are left out, which makes an
  // estimate low by less than (EST_DIGITS + 1) 2^EST_DROP = 2^29.
  localparam int unsigned EST_DIGITS = (RECIP_W + 2) / 2;
  localparam int unsigned ROW_W = TOP_W + 2;
  localparam int unsigned EST_ROWS = EST_DIGITS + 2;
  localparam int unsigned KEEP_W = EST_W - EST_DROP;

  function automatic logic [EST_W-1:0] sign_constant();
    logic [EST_W-1:0] total;
    total = '0;
    for (int d = 0; d < EST_DIGITS; d++) begin
      total = total - (EST_W'(1) << (ROW_W - 1 + 2 * d));
    end
    return total;
  endfunction

  localparam logic [EST_W-1:0] EST_CONST = sign_constant();

  logic         [   RECIP_W+1:0] recip_digits;
  booth_digit_t [EST_DIGITS-1:0] digits;
  logic signed  [     EST_W-1:0] est_u;
  logic signed  [     EST_W-1:0] est_v;
  numer_t                        numer_u_e;
  numer_t                        numer_v_e;
  logic         [    WMAG_W-1:0] w_e;

  assign recip_digits = {2'b0, recip};

  always_comb begin
    for (int d = 0; d < EST_DIGITS; d++) begin
      digits[d] = booth_digit((d == 0) ? {recip_digits[1:0], 1'b0} : recip_digits[2*d+1-:3]);
    end
  end

  for (genvar q = 0; q < 2; q++) begin : g_est
    logic signed [TOP_W-1:0] top;
    logic [EST_ROWS-1:0][KEEP_W-1:0] rows;
    logic [KEEP_W-1:0] tree_sum;
    logic [KEEP_W-1:0] tree_carry;
    logic [KEEP_W-1:0] sum_q;
    logic [KEEP_W-1:0] carry_q;
    logic [KEEP_W-1:0] est_high_q;

    assign top = (q == 0) ? top_u_r : top_v_r;

    always_comb begin
      logic [ROW_W-1:0] single;
      logic [ROW_W-1:0] double;
      logic [ROW_W-1:0] pattern;
      logic [EST_W-1:0] negatives;
      single    = ROW_W'(top);
      double    = single << 1;
      negatives = '0;
      for (int d = 0; d < EST_DIGITS; d++) begin
        pattern = ((digits[d].two ? double : single) & {ROW_W{digits[d].one | digits[d].two}}) ^
                  {ROW_W{digits[d].negative}};
        pattern[ROW_W-1] = !pattern[ROW_W-1];
        rows[d] = KEEP_W'((EST_W'(pattern) << (2 * d)) >> EST_DROP);
        negatives[2*d] = digits[d].negative;
      end
      rows[EST_DIGITS]   = KEEP_W'(negatives >> EST_DROP);
      rows[EST_DIGITS+1] = KEEP_W'(EST_CONST >> EST_DROP);
    end

    vgm_coord_csa #(
      .ROWS (EST_ROWS),
      .WIDTH(KEEP_W)
    ) u_csa (
      .csa_rows (rows),
      .csa_sum  (tree_sum),
      .csa_carry(tree_carry)
    );

    always_ff @(posedge clk) begin
      if (div_en) begin
        sum_q      <= tree_sum;
        carry_q    <= tree_carry;
        est_high_q <= sum_q + carry_q;
      end
    end

    if (q == 0) begin : g_u
      assign est_u = {est_high_q, EST_DROP'(0)};
    end else begin : g_v
      assign est_v = {est_high_q, EST_DROP'(0)};
    end
  end

  vgm_coord_delay #(
    .WIDTH(2 * $bits(numer_t) + WMAG_W),
    .DEPTH(EST_LAT)
  ) u_delay_est (
    .clk      (clk),
    .delay_en (div_en),
    .delay_in ({numer_u_r, numer_v_r, w_r}),
    .delay_out({numer_u_e, numer_v_e, w_e})
  );

  // One copy of W serves both tests
  logic [WMAG_W-1:0] w_k_q;

  always_ff @(posedge clk) begin
    if (div_en) begin
      w_k_q <= w_e;
    end
  end

  vgm_coord_round #(
    .K_W      (K_W),
    .EST_W    (EST_W),
    .EST_SHIFT(EST_SHIFT),
    .WMAG_W   (WMAG_W),
    .LOW_U_W  (LOW_U_W)
  ) u_round_u (
    .clk        (clk),
    .round_en   (div_en),
    .round_valid(numer_u_e.valid),
    .round_ovf  (numer_u_e.bits.ovf),
    .round_sign (numer_u_e.bits.sign),
    .round_est  (est_u),
    .round_low  (numer_u_e.bits.low),
    .round_w    (w_k_q),
    .round_coord(div_coord.u)
  );

  vgm_coord_round #(
    .K_W      (K_W),
    .EST_W    (EST_W),
    .EST_SHIFT(EST_SHIFT),
    .WMAG_W   (WMAG_W),
    .LOW_U_W  (LOW_U_W)
  ) u_round_v (
    .clk        (clk),
    .round_en   (div_en),
    .round_valid(numer_v_e.valid),
    .round_ovf  (numer_v_e.bits.ovf),
    .round_sign (numer_v_e.bits.sign),
    .round_est  (est_v),
    .round_low  (numer_v_e.bits.low),
    .round_w    (w_k_q),
    .round_coord(div_coord.v)
  );

  vgm_coord_delay #(
    .WIDTH(1),
    .DEPTH(ROUND_LAT)
  ) u_delay_valid (
    .clk      (clk),
    .delay_en (div_en),
    .delay_in (numer_u_e.valid),
    .delay_out(div_valid)
  );

endmodule
