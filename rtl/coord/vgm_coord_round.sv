// =============================================================================
// vgm_coord_round.sv : midpoint sign test and saturation of one coordinate
// =============================================================================
module vgm_coord_round
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
#(
  parameter int unsigned K_W       = 27,
  parameter int unsigned EST_W     = 59,
  parameter int unsigned EST_SHIFT = 32,
  parameter int unsigned WMAG_W    = 79,
  parameter int unsigned LOW_U_W   = 60
) (
  input  logic                      clk,
  input  logic                      round_en,
  input  logic                      round_valid,
  input  logic                      round_ovf,    // |U / W| beyond the estimate range
  input  logic                      round_sign,   // sign of U
  input  logic signed [  EST_W-1:0] round_est,    // 2^EST_SHIFT x estimate of 2^20 U / W
  input  logic        [LOW_U_W-1:0] round_low,    // low bits of U
  input  logic        [ WMAG_W-1:0] round_w,      // W, one stage after the estimate
  output logic signed [COORD_W-1:0] round_coord
);

  // D = 2^21 U - (2k + 1) W lies strictly between -2W and 2W, so with W below
  // 2^WMAG_W it is exact modulo 2^(WMAG_W + 2) and its top bit there is its
  // sign. The product takes -(2k + 1) = {~k, 1} in radix-4 Booth digits, whose
  // rows are cut at the top bit, so none needs sign extension.
  localparam int unsigned TEST_W = WMAG_W + 2;
  localparam int unsigned MULT_W = COORD_W + 1;
  localparam int unsigned DIGITS = (MULT_W + 1) / 2;
  localparam int unsigned ROWS = DIGITS + 2;
  localparam int unsigned U_SHIFT = TEST_W - LOW_U_W;

  localparam logic signed [K_W-1:0] K_MAX = K_W'((1 << (COORD_W - 1)) - 1);
  localparam logic signed [K_W-1:0] K_MIN = -K_W'(1 << (COORD_W - 1));
  localparam logic signed [COORD_W-1:0] COORD_MAX = {1'b0, {(COORD_W - 1) {1'b1}}};
  localparam logic signed [COORD_W-1:0] COORD_MIN = {1'b1, {(COORD_W - 1) {1'b0}}};

  typedef struct packed {
    logic                      valid;
    logic                      sat_high;
    logic                      sat_low;
    logic signed [COORD_W-1:0] k;
  } cand_t;

  // Booth digit d = -2 b2 + b1 + b0 times W, modulo 2^TEST_W before the +1
  // that completes a negation
  function automatic logic [TEST_W-1:0] booth_row(input booth_digit_t digit,
                                                  input logic [WMAG_W-1:0] w);
    logic [TEST_W-1:0] single;
    logic [TEST_W-1:0] double;
    single = TEST_W'(w);
    double = TEST_W'(w) << 1;
    return ((digit.two ? double : single) & {TEST_W{digit.one | digit.two}}) ^
           {TEST_W{digit.negative}};
  endfunction

  // ---------------------------------------------------------------------------
  // Candidate k and saturation
  // ---------------------------------------------------------------------------
  logic signed [    K_W-1:0] k;
  cand_t                     cand_k_q;
  logic        [LOW_U_W-1:0] low_k_q;

  assign k = K_W'(round_est >>> EST_SHIFT);

  always_ff @(posedge clk) begin
    if (round_en) begin
      cand_k_q.valid    <= round_valid;
      cand_k_q.sat_high <= round_ovf ? !round_sign : (k >= K_MAX);
      cand_k_q.sat_low  <= round_ovf ? round_sign : (k < K_MIN);
      cand_k_q.k        <= COORD_W'(k);
      low_k_q           <= round_low;
    end
  end

  // ---------------------------------------------------------------------------
  // Rows of 2^21 U - (2k + 1) W
  // ---------------------------------------------------------------------------
  logic [MULT_W:0]             multiplier;
  logic [ROWS-1:0][TEST_W-1:0] rows;

  assign multiplier = {~cand_k_q.k[COORD_W-1], ~cand_k_q.k, 1'b1};

  always_comb begin
    rows = '0;
    for (int d = 0; d < DIGITS; d++) begin
      booth_digit_t digit;
      digit = booth_digit((d == 0) ? {multiplier[1:0], 1'b0} : multiplier[2*d+1-:3]);
      rows[d] = booth_row(digit, round_w) << (2 * d);
      rows[DIGITS][2*d] = digit.negative;
    end
    rows[DIGITS+1] = {low_k_q, U_SHIFT'(0)};
  end

  // ---------------------------------------------------------------------------
  // Carry-save reduction
  // ---------------------------------------------------------------------------
  logic [TEST_W-1:0] tree_sum;
  logic [TEST_W-1:0] tree_carry;

  vgm_coord_csa #(
    .ROWS (ROWS),
    .WIDTH(TEST_W)
  ) u_csa (
    .csa_rows (rows),
    .csa_sum  (tree_sum),
    .csa_carry(tree_carry)
  );

  logic  [TEST_W-1:0] sum_c_q;
  logic  [TEST_W-1:0] carry_c_q;
  cand_t              cand_c_q;

  always_ff @(posedge clk) begin
    if (round_en) begin
      sum_c_q   <= tree_sum;
      carry_c_q <= tree_carry;
      cand_c_q  <= cand_k_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Sign and result
  // ---------------------------------------------------------------------------
  // Only the top bit of the sum is used, so the adder reduces to its carry
  // into that bit. k + 1 is formed beside it rather than after it.
  logic [TEST_W-1:0] difference;
  logic              up;

  assign difference = sum_c_q + carry_c_q;
  assign up         = !difference[TEST_W-1];

  always_ff @(posedge clk) begin
    if (round_en) begin
      if (!cand_c_q.valid) begin
        round_coord <= '0;
      end else if (cand_c_q.sat_high) begin
        round_coord <= COORD_MAX;
      end else if (cand_c_q.sat_low) begin
        round_coord <= COORD_MIN;
      end else if (up) begin
        round_coord <= cand_c_q.k + 1'b1;
      end else begin
        round_coord <= cand_c_q.k;
      end
    end
  end

endmodule
