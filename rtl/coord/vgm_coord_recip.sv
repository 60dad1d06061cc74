// =============================================================================
// vgm_coord_recip.sv : Newton-Raphson reciprocal of a normalized mantissa
// =============================================================================
module vgm_coord_recip (
  input  logic        clk,
  input  logic        recip_en,
  input  logic [26:0] recip_mant,  // 1.26, bit 26 set
  output logic [27:0] recip_value  // 0.28 approximation of 1 / mantissa
);

  import vgm_coord_pkg::MUL_LAT;

  localparam int unsigned MANT_W = 27;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned MANT1_W = 20;  // mantissa bits used by iteration 1
  localparam int unsigned R1_W = 26;  // 2.24 after iteration 1
  localparam int unsigned P2_W = 36;  // m r1 modulo 2^36
  localparam int unsigned DELTA_W = 16;  // residual in 2^-30
  localparam int unsigned R1_TOP_W = 16;  // r1 in 2^-14 for the correction
  localparam int unsigned CORR_W = DELTA_W + R1_TOP_W + 1;
  localparam int unsigned R1_HOLD = 2 * MUL_LAT + 1;

  logic        [  SEED_W-1:0] seed_value;
  logic        [  SEED_W-1:0] seed1_q;
  logic        [  SEED_W-1:0] seed2_q;
  logic        [  SEED_W-1:0] seed3_q;
  logic        [  MANT_W-1:0] mant1_q;
  logic        [  MANT_W-1:0] mant2_q;
  logic        [  MANT_W-1:0] mant3_q;
  logic        [  MANT_W-1:0] mant4_q;
  logic        [        29:0] prod1_q;
  logic        [        30:0] err1_q;
  // Only the bits kept by each iteration are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        40:0] r1_full;
  logic signed [    P2_W-1:0] delta_full;
  logic signed [  CORR_W-1:0] corr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    R1_W-1:0] r1_q;
  logic signed [    P2_W-1:0] prod2;
  logic signed [ DELTA_W-1:0] delta_q;
  logic        [    R1_W-1:0] r1_pipe_q   [R1_HOLD];
  logic        [R1_TOP_W-1:0] r1_at_delta;
  logic        [    R1_W-1:0] r1_at_corr;

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  vgm_coord_recip_table u_table (
    .seed_index(recip_mant[25:19]),
    .seed_value(seed_value)
  );

  always_ff @(posedge clk) begin
    if (recip_en) begin
      seed1_q <= seed_value;
      mant1_q <= recip_mant;
    end
  end

  // ---------------------------------------------------------------------------
  // Iteration 1 on a 20-bit mantissa: r1 = r0 (2 - m r0)
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (recip_en) begin
      prod1_q <= mant1_q[MANT_W-1-:MANT1_W] * seed1_q;
      seed2_q <= seed1_q;
      mant2_q <= mant1_q;
      err1_q  <= 31'(1 << 30) - 31'(prod1_q);
      seed3_q <= seed2_q;
      mant3_q <= mant2_q;
      r1_q    <= r1_full[15+:R1_W];
      mant4_q <= mant3_q;
    end
  end

  assign r1_full = seed3_q * err1_q;

  // ---------------------------------------------------------------------------
  // Iteration 2: r2 = r1 + r1 (1 - m r1)
  // ---------------------------------------------------------------------------
  vgm_coord_mul #(
    .A_W    (MANT_W + 1),
    .B_W    (R1_W + 1),
    .P_W    (P2_W),
    .CHUNK_W(14)
  ) u_mul_mr1 (
    .clk   (clk),
    .mul_en(recip_en),
    .mul_a ({1'b0, mant4_q}),
    .mul_b ({1'b0, r1_q}),
    .mul_p (prod2)
  );

  // The residual 2^50 - m r1 (2^-50 units) is below 2^35 in magnitude, so it
  // is exact modulo 2^36, where the 2^50 term vanishes. Its bits below 2^-30
  // are dropped.
  assign delta_full = -prod2;

  always_ff @(posedge clk) begin
    if (recip_en) begin
      delta_q <= delta_full[P2_W-1-:DELTA_W];
    end
  end

  always_ff @(posedge clk) begin
    if (recip_en) begin
      r1_pipe_q[0] <= r1_q;
      for (int i = 1; i < R1_HOLD; i++) begin
        r1_pipe_q[i] <= r1_pipe_q[i-1];
      end
    end
  end

  assign r1_at_delta = r1_pipe_q[MUL_LAT][R1_W-1-:R1_TOP_W];
  assign r1_at_corr  = r1_pipe_q[R1_HOLD-1];

  vgm_coord_mul #(
    .A_W    (DELTA_W),
    .B_W    (R1_TOP_W + 1),
    .P_W    (CORR_W),
    .CHUNK_W(9)
  ) u_mul_corr (
    .clk   (clk),
    .mul_en(recip_en),
    .mul_a (delta_q),
    .mul_b ({1'b0, r1_at_delta}),
    .mul_p (corr)
  );

  // The correction is in 2^-44 and the result in 2^-28
  always_ff @(posedge clk) begin
    if (recip_en) begin
      recip_value <= ({2'b0, r1_at_corr} << 4) + 28'(corr >>> 16);
    end
  end

endmodule
