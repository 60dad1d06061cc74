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
  parameter int unsigned LOW_U_W   = 61
) (
  input  logic                      clk,
  input  logic                      round_en,
  input  logic                      round_valid,
  input  logic                      round_ovf,    // |U / W| beyond the estimate range
  input  logic                      round_sign,   // sign of U
  input  logic signed [  EST_W-1:0] round_est,    // 2^EST_SHIFT x estimate of 2^20 U / W
  input  logic        [LOW_U_W-1:0] round_low,    // low bits of U
  input  logic        [ WMAG_W-1:0] round_w,
  output logic signed [COORD_W-1:0] round_coord
);

  localparam int unsigned ODD_W = COORD_W + 1;
  localparam int unsigned TEST_W = LOW_U_W + 21;
  localparam int unsigned HALF_W = TEST_W / 2;
  localparam int unsigned HIGH_W = TEST_W - HALF_W;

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

  // ---------------------------------------------------------------------------
  // Candidate k and saturation
  // ---------------------------------------------------------------------------
  logic signed [    K_W-1:0] k;
  cand_t                     cand_k_q;
  logic signed [  ODD_W-1:0] odd_k_q;
  logic        [LOW_U_W-1:0] low_k_q;
  logic        [ WMAG_W-1:0] w_k_q;

  assign k = K_W'(round_est >>> EST_SHIFT);

  always_ff @(posedge clk) begin
    if (round_en) begin
      cand_k_q.valid    <= round_valid;
      cand_k_q.sat_high <= round_ovf ? !round_sign : (k >= K_MAX);
      cand_k_q.sat_low  <= round_ovf ? round_sign : (k < K_MIN);
      cand_k_q.k        <= COORD_W'(k);
      odd_k_q           <= {k[ODD_W-2:0], 1'b1};
      low_k_q           <= round_low;
      w_k_q             <= round_w;
    end
  end

  // ---------------------------------------------------------------------------
  // (2k + 1) W modulo 2^TEST_W
  // ---------------------------------------------------------------------------
  logic signed [ TEST_W-1:0] odd_w;
  cand_t                     cand_m;
  logic        [LOW_U_W-1:0] low_m;

  vgm_coord_mul #(
    .A_W    (ODD_W),
    .B_W    (WMAG_W + 1),
    .P_W    (TEST_W),
    .CHUNK_W(20)
  ) u_mul_odd (
    .clk   (clk),
    .mul_en(round_en),
    .mul_a (odd_k_q),
    .mul_b ({1'b0, w_k_q}),
    .mul_p (odd_w)
  );

  vgm_coord_delay #(
    .WIDTH($bits(cand_t) + LOW_U_W),
    .DEPTH(MUL_LAT)
  ) u_delay_mul (
    .clk      (clk),
    .delay_en (round_en),
    .delay_in ({cand_k_q, low_k_q}),
    .delay_out({cand_m, low_m})
  );

  // ---------------------------------------------------------------------------
  // Sign of 2^21 U - (2k + 1) W, split in two halves
  // ---------------------------------------------------------------------------
  logic  [TEST_W-1:0] scaled_u;
  logic  [  HALF_W:0] low_diff;
  logic               borrow_q;
  logic  [HIGH_W-1:0] high_u_q;
  logic  [HIGH_W-1:0] high_m_q;
  logic  [HIGH_W-1:0] high_diff;
  cand_t              cand_s1_q;
  cand_t              cand_s2_q;
  logic               up_s2_q;

  assign scaled_u  = {low_m, 21'b0};
  assign low_diff  = {1'b0, scaled_u[HALF_W-1:0]} - {1'b0, odd_w[HALF_W-1:0]};
  assign high_diff = high_u_q - high_m_q - HIGH_W'(borrow_q);

  always_ff @(posedge clk) begin
    if (round_en) begin
      borrow_q  <= low_diff[HALF_W];
      high_u_q  <= scaled_u[TEST_W-1:HALF_W];
      high_m_q  <= odd_w[TEST_W-1:HALF_W];
      cand_s1_q <= cand_m;
      up_s2_q   <= !high_diff[HIGH_W-1];
      cand_s2_q <= cand_s1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (round_en) begin
      if (!cand_s2_q.valid) begin
        round_coord <= '0;
      end else if (cand_s2_q.sat_high) begin
        round_coord <= COORD_MAX;
      end else if (cand_s2_q.sat_low) begin
        round_coord <= COORD_MIN;
      end else begin
        round_coord <= cand_s2_q.k + COORD_W'(up_s2_q);
      end
    end
  end

endmodule
