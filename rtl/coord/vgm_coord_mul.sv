// =============================================================================
// vgm_coord_mul.sv : pipelined signed multiplier, three stages
// =============================================================================
module vgm_coord_mul #(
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

  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned count;
    count = ROWS;
    for (int unsigned l = 0; l < level; l++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned count;
    int unsigned levels;
    count  = ROWS;
    levels = 0;
    while (count > 2) begin
      count  = 2 * (count / 3) + count % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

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

  localparam int unsigned LEVELS = tree_levels();
  localparam logic [P_W-1:0] SIGN_CONST = booth_constant();

  // ---------------------------------------------------------------------------
  // Booth rows
  // ---------------------------------------------------------------------------
  logic [2*DIGITS:0]          b_ext;
  logic [  ROWS-1:0][P_W-1:0] rows;
  logic [  ROWS-1:0][P_W-1:0] level_rows[LEVELS+1];

  assign b_ext = {(2 * DIGITS)'(mul_b), 1'b0};

  always_comb begin
    logic [ROW_W-1:0] single;
    logic [ROW_W-1:0] double;
    logic [ROW_W-1:0] pattern;
    logic [      2:0] window;
    logic             one;
    logic             two;
    single = ROW_W'(mul_a);
    double = single << 1;
    rows   = '0;
    for (int d = 0; d < DIGITS; d++) begin
      window = b_ext[2*d+:3];
      one = window[1] ^ window[0];
      two = (window[2] & !window[1] & !window[0]) | (!window[2] & window[1] & window[0]);
      pattern = ((two ? double : single) & {ROW_W{one | two}}) ^ {ROW_W{window[2]}};
      pattern[ROW_W-1] = !pattern[ROW_W-1];
      rows[d] = P_W'(pattern) << (2 * d);
      rows[DIGITS][2*d] = window[2];
    end
    rows[DIGITS+1] = SIGN_CONST;
  end

  // ---------------------------------------------------------------------------
  // Carry-save reduction
  // ---------------------------------------------------------------------------
  assign level_rows[0] = rows;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN = rows_at(l);
    localparam int unsigned GROUPS = IN / 3;
    localparam int unsigned OUT = rows_at(l + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [P_W-1:0] a;
      logic [P_W-1:0] b;
      logic [P_W-1:0] c;

      assign a = level_rows[l][3*g];
      assign b = level_rows[l][3*g+1];
      assign c = level_rows[l][3*g+2];
      assign level_rows[l+1][2*g] = a ^ b ^ c;
      assign level_rows[l+1][2*g+1] = ((a & b) | ((a ^ b) & c)) << 1;
    end

    for (genvar r = 0; r < IN - 3 * GROUPS; r++) begin : g_pass
      assign level_rows[l+1][2*GROUPS+r] = level_rows[l][3*GROUPS+r];
    end

    for (genvar r = OUT; r < ROWS; r++) begin : g_unused
      assign level_rows[l+1][r] = '0;
    end
  end

  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  always_ff @(posedge clk) begin
    if (mul_en) begin
      sum_q   <= level_rows[LEVELS][0];
      carry_q <= level_rows[LEVELS][1];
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
