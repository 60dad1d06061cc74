// =============================================================================
// vgm_enc_pkg.sv : slice encoder types and quantizer constants
// =============================================================================
package vgm_enc_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LUMA_W = 10;
  localparam int unsigned CHROMA_W = 11;
  localparam int unsigned CALC_W = 13;  // signed residual arithmetic
  localparam int unsigned SLICE_W_MAX = 540;
  localparam int unsigned ABOVE_AW = 10;
  localparam int unsigned RATE_DEPTH = 256;
  localparam int unsigned RATE_AW = 8;
  localparam int unsigned RATE_PTR_W = RATE_AW + 1;
  localparam int unsigned CHUNK_FIFO_N = 4;  // complete chunks held
  localparam int unsigned CHUNK_WORDS_MAX = 85;  // 10 bpp at 540 pixels
  localparam int unsigned LUMA_Q_W = 5;  // widest luma field
  localparam int unsigned CHROMA_Q_W = 2;
  localparam int unsigned RECORD_W = 1 + LUMA_Q_W + 2 * CHROMA_Q_W;
  localparam int unsigned RECORD_LEN_W = 4;
  localparam int unsigned HEADER_BITS = 8;

  // ---------------------------------------------------------------------------
  // Pixel in YCoCg-R, also the above-line store word
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LUMA_W-1:0]   y;
    logic [CHROMA_W-1:0] co;  // two's complement
    logic [CHROMA_W-1:0] cg;  // two's complement
  } ycc_t;

  localparam int unsigned YCC_W = $bits(ycc_t);

  // Per-component residual and reference
  typedef logic signed [CALC_W-1:0] calc_t;

  typedef struct packed {
    calc_t y;
    calc_t co;
    calc_t cg;
  } ycc_calc_t;

  // ---------------------------------------------------------------------------
  // Pixel position within the slice line
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ABOVE_AW-1:0] x;
    logic                first_pixel;
    logic                first_group;
    logic                group_start;
    logic                last_pixel;
  } pix_tag_t;

  // Quantized fields of one pixel, quantizer to bit packer
  typedef struct packed {
    logic                  mode_mid;
    logic                  group_start;
    logic                  last_pixel;
    logic [LUMA_Q_W-1:0]   q_y;
    logic [CHROMA_Q_W-1:0] q_co;
    logic [CHROMA_Q_W-1:0] q_cg;
  } pix_fields_t;

  // ---------------------------------------------------------------------------
  // Quantizer steps and field widths
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] luma_shift(input logic bpp10, input logic mode_mid);
    if (mode_mid) return bpp10 ? 4'd5 : 4'd7;
    return bpp10 ? 4'd2 : 4'd3;
  endfunction

  function automatic logic [3:0] chroma_shift(input logic mode_mid);
    return mode_mid ? 4'd9 : 4'd5;
  endfunction

  function automatic calc_t round_half(input logic [3:0] shift);
    return (shift == 4'd0) ? calc_t'(0) : calc_t'(1) <<< (shift - 4'd1);
  endfunction

  function automatic calc_t luma_q_high(input logic bpp10);
    return bpp10 ? calc_t'(15) : calc_t'(3);
  endfunction

  localparam calc_t LUMA_MID = calc_t'(512);
  localparam calc_t LUMA_LOW = calc_t'(0);
  localparam calc_t CHROMA_MID = calc_t'(0);
  localparam calc_t CHROMA_LOW = -calc_t'(1024);
  localparam calc_t COMP_HIGH = calc_t'(1023);
  localparam calc_t CHROMA_Q_HI = calc_t'(1);

  // Sign-extended component values
  function automatic calc_t luma_calc(input logic [LUMA_W-1:0] value);
    return calc_t'({1'b0, value});
  endfunction

  function automatic calc_t chroma_calc(input logic [CHROMA_W-1:0] value);
    return calc_t'(signed'(value));
  endfunction

  function automatic ycc_calc_t ycc_widen(input ycc_t value);
    ycc_calc_t wide;
    wide.y  = luma_calc(value.y);
    wide.co = chroma_calc(value.co);
    wide.cg = chroma_calc(value.cg);
    return wide;
  endfunction

endpackage
