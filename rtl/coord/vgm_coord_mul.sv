// =============================================================================
// vgm_coord_mul.sv : pipelined signed multiplier, three stages
// =============================================================================
module vgm_coord_mul
  import vgm_coord_pkg::*;
#(
  parameter int unsigned A_W     = 32,
  parameter int unsigned B_W     = 38,
  parameter int unsigned P_W     = 70,
  parameter int unsigned CHUNK_W = 19
) (
  input  logic                  clk,
  input  logic                  mul_en,
  input  logic signed [A_W-1:0] mul_a,
  input  logic signed [B_W-1:0] mul_b,
  output logic signed [P_W-1:0] mul_p
);

  // The product is taken modulo 2^P_W, so a narrow P_W gives the low bits.
  // b is taken in radix-4 Booth digits. Each row has its sign bit inverted
  // and one constant stands for the sign extension of all rows. The rows are
  // reduced to a carry-save pair in the first stage, the low CHUNK_W bits of
  // the pair are added in the second and the rest in the third.
  localparam int unsigned DIGITS = (B_W + 1) / 2;
  localparam int unsigned ROW_W = A_W + 2;
  localparam int unsigned ROWS = DIGITS + 2;
  localparam int unsigned HIGH_W = P_W - CHUNK_W;

  function automatic logic [P_W-1:0] booth_constant();
    logic [P_W-1:0] total;
    total = '0;
    for (int d = 0; d < DIGITS; d++) begin
      if (ROW_W - 1 + 2 * d < P_W) begin
        total = total - (P_W'(1) << (ROW_W - 1 + 2 * d));
      end
    end
    return total;
  endfunction

  localparam logic [P_W-1:0] SIGN_CONST = booth_constant();

  // ---------------------------------------------------------------------------
  // Booth rows
  // ---------------------------------------------------------------------------
  logic [2*DIGITS:0]          b_ext;
  logic [  ROWS-1:0][P_W-1:0] rows;

  assign b_ext = {(2 * DIGITS)'(mul_b), 1'b0};

  always_comb begin
    logic         [ROW_W-1:0] single;
    logic         [ROW_W-1:0] double;
    logic         [ROW_W-1:0] pattern;
    booth_digit_t             digit;
    single = ROW_W'(mul_a);
    double = single << 1;
    rows   = '0;
    for (int d = 0; d < DIGITS; d++) begin
      digit = booth_digit(b_ext[2*d+:3]);
      pattern = ((digit.two ? double : single) & {ROW_W{digit.one | digit.two}}) ^
                {ROW_W{digit.negative}};
      pattern[ROW_W-1] = !pattern[ROW_W-1];
      rows[d] = P_W'(pattern) << (2 * d);
      rows[DIGITS][2*d] = digit.negative;
    end
    rows[DIGITS+1] = SIGN_CONST;
  end

  // ---------------------------------------------------------------------------
  // Carry-save reduction
  // ---------------------------------------------------------------------------
  logic [P_W-1:0] tree_sum;
  logic [P_W-1:0] tree_carry;
  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  vgm_coord_csa #(
    .ROWS (ROWS),
    .WIDTH(P_W)
  ) u_csa (
    .csa_rows (rows),
    .csa_sum  (tree_sum),
    .csa_carry(tree_carry)
  );

  always_ff @(posedge clk) begin
    if (mul_en) begin
      sum_q   <= tree_sum;
      carry_q <= tree_carry;
    end
  end

  // ---------------------------------------------------------------------------
  // Final sum, low part then high part
  // ---------------------------------------------------------------------------
  logic [  CHUNK_W:0] low_sum;
  logic [CHUNK_W-1:0] low_q;
  logic               low_carry_q;
  logic [ HIGH_W-1:0] high_sum_q;
  logic [ HIGH_W-1:0] high_carry_q;

  assign low_sum = {1'b0, sum_q[CHUNK_W-1:0]} + {1'b0, carry_q[CHUNK_W-1:0]};

  always_ff @(posedge clk) begin
    if (mul_en) begin
      low_q        <= low_sum[CHUNK_W-1:0];
      low_carry_q  <= low_sum[CHUNK_W];
      high_sum_q   <= sum_q[P_W-1:CHUNK_W];
      high_carry_q <= carry_q[P_W-1:CHUNK_W];
      mul_p        <= {high_sum_q + high_carry_q + HIGH_W'(low_carry_q), low_q};
    end
  end

endmodule
