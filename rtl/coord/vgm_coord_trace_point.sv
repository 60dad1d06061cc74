// =============================================================================
// vgm_coord_trace_point.sv : short divide of one trace point to tiles
// =============================================================================
module vgm_coord_trace_point
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     point_valid,
  input  logic signed [TSUM_W-1:0] point_u,      // 2^-29 texel
  input  logic signed [TSUM_W-1:0] point_v,
  input  logic signed [TSUM_W-1:0] point_w,      // 2^-41
  input  logic        [      31:0] point_w_min,  // unsigned 16.16
  input  logic                     point_error,
  output logic                     tile_valid,
  output logic                     tile_inside,  // W at or above W_MIN
  output tile_span_t               tile_span
);

  // With W normalized to bit WMAG_W - 1, u = U / W x 2^12 is U_n 2^-38 / m
  // for the mantissa m in [1, 2). The window U_n >> 26 holds 2^12 u m, and
  // 16 u is saturated to 2^18, which keeps a point beyond 2^14 texels outside
  // any eye buffer.
  localparam int unsigned WMAG_W = TSUM_W - 1;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned WIDE_W = 54;
  localparam int unsigned WIN_LSB = 26;
  localparam int unsigned WIN_W = WIDE_W - WIN_LSB;
  localparam int unsigned MANT_W = 20;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned ERR_W = 31;
  localparam int unsigned RECIP_W = 19;
  localparam int unsigned FIX_W = 21;  // 16 u, saturated
  localparam logic signed [FIX_W-1:0] FIX_MAX = FIX_W'(1 << 18);

  typedef struct packed {
    logic                    ovf;
    logic                    sign;
    logic signed [WIN_W-1:0] window;
  } numer_t;

  function automatic logic [SHIFT_W-1:0] lead_zeros(input logic [WMAG_W-1:0] value);
    lead_zeros = SHIFT_W'(WMAG_W);
    for (int i = 0; i < WMAG_W; i++) begin
      if (value[i]) begin
        lead_zeros = SHIFT_W'(WMAG_W - 1 - i);
      end
    end
  endfunction

  // Leading bits equal to the sign, beyond the sign itself
  function automatic logic [SHIFT_W-1:0] sign_run(input logic signed [TSUM_W-1:0] value);
    logic [TSUM_W-2:0] bits;
    bits     = value[TSUM_W-2:0] ^ {(TSUM_W - 1) {value[TSUM_W-1]}};
    sign_run = SHIFT_W'(TSUM_W - 1);
    for (int i = 0; i < TSUM_W - 1; i++) begin
      if (bits[i]) begin
        sign_run = SHIFT_W'(TSUM_W - 2 - i);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: validity and normalization shift
  // ---------------------------------------------------------------------------
  logic                      valid1_q;
  logic                      inside1_q;
  logic        [SHIFT_W-1:0] shift1_q;
  logic        [SHIFT_W-1:0] run_u1_q;
  logic        [SHIFT_W-1:0] run_v1_q;
  logic signed [ TSUM_W-1:0] u1_q;
  logic signed [ TSUM_W-1:0] v1_q;
  logic        [ WMAG_W-1:0] w1_q;

  always_ff @(posedge clk) begin
    if (point_valid) begin
      inside1_q <= !point_w[TSUM_W-1] && (point_w != '0) && !point_error &&
                   (32'(point_w[WMAG_W-1:25]) >= point_w_min);
      shift1_q <= lead_zeros(point_w[WMAG_W-1:0]);
      run_u1_q <= sign_run(point_u);
      run_v1_q <= sign_run(point_v);
      u1_q <= point_u;
      v1_q <= point_v;
      w1_q <= point_w[WMAG_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalize W, window U and V
  // ---------------------------------------------------------------------------
  // The bits below the window and the mantissa are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [WMAG_W-1:0] w_norm;
  logic signed [WIDE_W-1:0] u_norm;
  logic signed [WIDE_W-1:0] v_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [MANT_W-1:0] mant2_q;
  numer_t                   numer_u2_q;
  numer_t                   numer_v2_q;
  logic                     inside2_q;

  assign w_norm = w1_q << shift1_q;
  assign u_norm = WIDE_W'(u1_q) <<< shift1_q;
  assign v_norm = WIDE_W'(v1_q) <<< shift1_q;

  always_ff @(posedge clk) begin
    if (valid1_q) begin
      mant2_q           <= w_norm[WMAG_W-1-:MANT_W];
      inside2_q         <= inside1_q;
      numer_u2_q.ovf    <= shift1_q > run_u1_q + SHIFT_W'(WIDE_W - TSUM_W);
      numer_u2_q.sign   <= u1_q[TSUM_W-1];
      numer_u2_q.window <= u_norm[WIDE_W-1:WIN_LSB];
      numer_v2_q.ovf    <= shift1_q > run_v1_q + SHIFT_W'(WIDE_W - TSUM_W);
      numer_v2_q.sign   <= v1_q[TSUM_W-1];
      numer_v2_q.window <= v_norm[WIDE_W-1:WIN_LSB];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: seed and one Newton-Raphson step, r = 2^18 / m
  // ---------------------------------------------------------------------------
  logic        [       SEED_W-1:0] seed;
  logic        [       SEED_W-1:0] seed3_q;
  logic        [       SEED_W-1:0] seed4_q;
  logic        [MANT_W+SEED_W-1:0] prod3_q;
  logic signed [        ERR_W-1:0] err4_q;
  // The reciprocal keeps the bits above 2^21.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ SEED_W+ERR_W-1:0] recip_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      RECIP_W-1:0] recip5_q;
  numer_t                          numer_u3_q;
  numer_t                          numer_v3_q;
  numer_t                          numer_u4_q;
  numer_t                          numer_v4_q;
  numer_t                          numer_u5_q;
  numer_t                          numer_v5_q;
  logic                            inside3_q;
  logic                            inside4_q;
  logic                            inside5_q;
  logic                            valid2_q;
  logic                            valid3_q;
  logic                            valid4_q;

  vgm_coord_recip_table u_table (
    .seed_index(mant2_q[MANT_W-2-:7]),
    .seed_value(seed)
  );

  assign recip_full = seed4_q * $unsigned(err4_q);

  always_ff @(posedge clk) begin
    if (valid2_q) begin
      seed3_q    <= seed;
      prod3_q    <= mant2_q * seed;
      numer_u3_q <= numer_u2_q;
      numer_v3_q <= numer_v2_q;
      inside3_q  <= inside2_q;
    end
    if (valid3_q) begin
      seed4_q    <= seed3_q;
      err4_q     <= ERR_W'(1 << 30) - ERR_W'(prod3_q);
      numer_u4_q <= numer_u3_q;
      numer_v4_q <= numer_v3_q;
      inside4_q  <= inside3_q;
    end
    if (valid4_q) begin
      recip5_q   <= recip_full[21+:RECIP_W];
      numer_u5_q <= numer_u4_q;
      numer_v5_q <= numer_v4_q;
      inside5_q  <= inside4_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: 16 u and 16 v, saturated
  // ---------------------------------------------------------------------------
  function automatic logic signed [FIX_W-1:0] scaled(input numer_t numer,
                                                     input logic [RECIP_W-1:0] recip);
    logic signed [WIN_W+RECIP_W:0] product;
    logic signed [WIN_W+RECIP_W:0] value;
    product = $signed(numer.window) * $signed({1'b0, recip});
    value   = product >>> 26;
    if (numer.ovf) begin
      return numer.sign ? -FIX_MAX : FIX_MAX;
    end else if (value > (WIN_W + RECIP_W + 1)'(FIX_MAX)) begin
      return FIX_MAX;
    end else if (value < -(WIN_W + RECIP_W + 1)'(FIX_MAX)) begin
      return -FIX_MAX;
    end
    return FIX_W'(value);
  endfunction

  logic signed [FIX_W-1:0] fix_u6_q;
  logic signed [FIX_W-1:0] fix_v6_q;
  logic                    inside6_q;
  logic                    valid5_q;
  logic                    valid6_q;

  always_ff @(posedge clk) begin
    if (valid5_q) begin
      fix_u6_q  <= scaled(numer_u5_q, recip5_q);
      fix_v6_q  <= scaled(numer_v5_q, recip5_q);
      inside6_q <= inside5_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: tiles of the footprint, widened by a quarter texel each side
  // ---------------------------------------------------------------------------
  // The footprint reads texels floor(u) and floor(u) + 1. floor(u - 1/4) and
  // floor(u + 1/4) + 1 bound them whenever the estimate is within 3/16 texel
  // of u, which holds with a wide margin while W is at least 1/4.
  localparam logic signed [FIX_W-1:0] WIDEN = FIX_W'(4);  // 1/4 texel in 16 u

  function automatic logic signed [TSPAN_W-1:0] tile_of(input logic signed [FIX_W-1:0] fix,
                                                        input logic signed [FIX_W-1:0] shift,
                                                        input logic signed [2:0] offset);
    logic signed [FIX_W-1:0] moved;
    logic signed [FIX_W-4:0] texel;
    moved   = fix + shift;
    texel   = (FIX_W - 3)'(moved >>> 4) + (FIX_W - 3)'(offset);
    tile_of = TSPAN_W'(texel >>> 2);
  endfunction

  always_ff @(posedge clk) begin
    if (valid6_q) begin
      tile_inside    <= inside6_q;
      tile_span.x_lo <= tile_of(fix_u6_q, -WIDEN, 3'sd0);
      tile_span.x_hi <= tile_of(fix_u6_q, WIDEN, 3'sd1);
      tile_span.y_lo <= tile_of(fix_v6_q, -WIDEN, 3'sd0);
      tile_span.y_hi <= tile_of(fix_v6_q, WIDEN, 3'sd1);
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipe
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q   <= 1'b0;
      valid2_q   <= 1'b0;
      valid3_q   <= 1'b0;
      valid4_q   <= 1'b0;
      valid5_q   <= 1'b0;
      valid6_q   <= 1'b0;
      tile_valid <= 1'b0;
    end else begin
      valid1_q   <= point_valid;
      valid2_q   <= valid1_q;
      valid3_q   <= valid2_q;
      valid4_q   <= valid3_q;
      valid5_q   <= valid4_q;
      valid6_q   <= valid5_q;
      tile_valid <= valid6_q;
    end
  end

endmodule
