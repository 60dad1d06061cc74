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
  localparam int unsigned HEADER_BITS = 8;
  localparam int unsigned FIELD_W = 64;  // widest field into the bit packer
  localparam int unsigned FIELD_LEN_W = 7;

  // ---------------------------------------------------------------------------
  // Pixel in YCoCg-R, also the above-line store word
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LUMA_W-1:0]   y;
    logic [CHROMA_W-1:0] co;  // two's complement
    logic [CHROMA_W-1:0] cg;  // two's complement
  } ycc_t;

  localparam int unsigned YCC_W = $bits(ycc_t);

  // Signed component arithmetic
  typedef logic signed [CALC_W-1:0] calc_t;

  localparam calc_t COMP_HIGH = calc_t'(1023);

  // Sign-extended component values
  function automatic calc_t luma_calc(input logic [LUMA_W-1:0] value);
    return calc_t'({1'b0, value});
  endfunction

  function automatic calc_t chroma_calc(input logic [CHROMA_W-1:0] value);
    return calc_t'(signed'(value));
  endfunction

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

  // ---------------------------------------------------------------------------
  // Groups, quantizer and rate control
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_COMP = 3;  // Y, Co, Cg
  localparam int unsigned GROUP_N = 3;
  localparam int unsigned GROUP_SPACING = 6;  // cycles between group starts
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned QP_W = 4;
  localparam int unsigned QP_MAX = 12;
  localparam int unsigned NUM_THRESHOLDS = 12;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SIZE_W = 4;  // residual size, 0 to 12
  localparam int unsigned DELTA_W = SIZE_W + 1;
  localparam int unsigned RESID_W = 12;  // widest coded residual
  localparam int unsigned BITS_W = 14;  // signed fullness and guard limit
  localparam int unsigned COST_W = 8;  // group cost, at most 151 bits
  localparam int unsigned MID_WIDTH_W = 6;  // midpoint bits per pixel
  localparam int unsigned COMP_FIELD_W = 50;  // longest prefix and residuals
  localparam int unsigned COMP_LEN_W = 6;
  localparam int unsigned ACTIVITY_SPLIT = 38;
  localparam int unsigned PHASE_N = 8;  // P0, C0 to C5, D

  // Phase of a group, one-hot in the group stage vector
  localparam int unsigned PH_P0 = 0;
  localparam int unsigned PH_C0 = 1;
  localparam int unsigned PH_C1 = 2;
  localparam int unsigned PH_C2 = 3;
  localparam int unsigned PH_C3 = 4;
  localparam int unsigned PH_C4 = 5;
  localparam int unsigned PH_C5 = 6;
  localparam int unsigned PH_D = 7;

  typedef logic [PHASE_N-1:0] phase_t;

  // Mode codes as written in the chunk, predicted one bit, the others two
  typedef enum logic [1:0] {
    MODE_PRED = 2'b00,
    MODE_MID  = 2'b10,
    MODE_FLAT = 2'b11
  } group_mode_e;

  typedef calc_t [NUM_COMP-1:0] comp_vec_t;  // 0 Y, 1 Co, 2 Cg
  typedef logic [NUM_COMP-1:0][SIZE_W-1:0] comp_size_t;

  typedef struct packed {
    logic [SHIFT_W-1:0] luma;
    logic [SHIFT_W-1:0] chroma;
  } qp_shift_t;

  // Line values every group carries
  typedef struct packed {
    logic                     has_above;
    logic                     bpp10;
    logic [RATE_PTR_W-1:0]    chunk_words;
    logic signed [BITS_W-1:0] first_limit;  // guard limit of group 0
  } line_ctx_t;

  typedef struct packed {
    line_ctx_t           ctx;
    logic                first;
    logic                last;
    logic [COUNT_W-1:0]  count;       // pixels in the group, 1 to 3
    logic [ABOVE_AW-1:0] x;           // first pixel
    ycc_t                above_left;
    ycc_t [GROUP_N-1:0]  above;
    ycc_t [GROUP_N-1:0]  source;
  } group_t;

  // Coded group, mode decision to entropy coder
  typedef struct packed {
    group_mode_e                                   mode;
    logic                                          first;
    logic                                          last;
    logic [COUNT_W-1:0]                            count;
    logic [RATE_PTR_W-1:0]                         chunk_words;
    logic [NUM_COMP-1:0]                           prefix_on;
    logic [NUM_COMP-1:0]                           delta_neg;
    logic [NUM_COMP-1:0][SIZE_W-1:0]               delta_mag;
    logic [NUM_COMP-1:0][SIZE_W-1:0]               width;
    logic [GROUP_N-1:0][NUM_COMP-1:0][RESID_W-1:0] residual;
  } group_code_t;

  // ---------------------------------------------------------------------------
  // Component constants
  // ---------------------------------------------------------------------------
  function automatic calc_t comp_mid(input int k);
    return (k == 0) ? calc_t'(512) : calc_t'(0);
  endfunction

  function automatic calc_t comp_low(input int k);
    return (k == 0) ? calc_t'(0) : -calc_t'(1024);
  endfunction

  function automatic logic [SIZE_W-1:0] comp_depth(input int k);
    return (k == 0) ? SIZE_W'(10) : SIZE_W'(11);
  endfunction

  function automatic logic [SHIFT_W-1:0] comp_shift(input qp_shift_t shift, input int k);
    return (k == 0) ? shift.luma : shift.chroma;
  endfunction

  function automatic comp_vec_t ycc_vec(input ycc_t value);
    comp_vec_t vec;
    vec[0] = luma_calc(value.y);
    vec[1] = chroma_calc(value.co);
    vec[2] = chroma_calc(value.cg);
    return vec;
  endfunction

  function automatic ycc_t vec_ycc(input comp_vec_t vec);
    ycc_t value;
    value.y  = vec[0][LUMA_W-1:0];
    value.co = vec[1][CHROMA_W-1:0];
    value.cg = vec[2][CHROMA_W-1:0];
    return value;
  endfunction

  function automatic calc_t clamp_comp(input calc_t value, input int k);
    if (value > COMP_HIGH) return COMP_HIGH;
    if (value < comp_low(k)) return comp_low(k);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Quantizer tables
  // ---------------------------------------------------------------------------
  function automatic qp_shift_t qp_shift(input logic [QP_W-1:0] qp);
    qp_shift_t shift;
    unique case (qp)
      4'd0:    shift = '{luma: 4'd0, chroma: 4'd0};
      4'd1:    shift = '{luma: 4'd0, chroma: 4'd1};
      4'd2:    shift = '{luma: 4'd1, chroma: 4'd2};
      4'd3:    shift = '{luma: 4'd2, chroma: 4'd3};
      4'd4:    shift = '{luma: 4'd3, chroma: 4'd4};
      4'd5:    shift = '{luma: 4'd4, chroma: 4'd5};
      4'd6:    shift = '{luma: 4'd5, chroma: 4'd6};
      4'd7:    shift = '{luma: 4'd6, chroma: 4'd7};
      4'd8:    shift = '{luma: 4'd7, chroma: 4'd8};
      4'd9:    shift = '{luma: 4'd7, chroma: 4'd9};
      4'd10:   shift = '{luma: 4'd8, chroma: 4'd9};
      4'd11:   shift = '{luma: 4'd8, chroma: 4'd10};
      default: shift = '{luma: 4'd9, chroma: 4'd10};
    endcase
    return shift;
  endfunction

  // Midpoint bits per pixel, (10 - sY) + 2 (11 - sC)
  function automatic logic [MID_WIDTH_W-1:0] mid_width(input logic [QP_W-1:0] qp);
    qp_shift_t shift;
    shift = qp_shift(qp);
    return MID_WIDTH_W'(10) - MID_WIDTH_W'(shift.luma) +
        ((MID_WIDTH_W'(11) - MID_WIDTH_W'(shift.chroma)) << 1);
  endfunction

  // Midpoint group cost, 2 + n x width
  function automatic logic [COST_W-1:0] mid_cost(input logic [QP_W-1:0] qp,
                                                 input logic [COUNT_W-1:0] count);
    logic [COST_W-1:0] width;
    width = COST_W'(mid_width(qp));
    return COST_W'(2) + (count[1] ? width << 1 : '0) + (count[0] ? width : '0);
  endfunction

  // Rate-control thresholds T_1 to T_12
  function automatic logic signed [BITS_W-1:0] rate_threshold(input logic bpp10, input int j);
    logic signed [BITS_W-1:0] value;
    if (bpp10) begin
      unique case (j)
        0:       value = -BITS_W'(160);
        1:       value = -BITS_W'(136);
        2:       value = -BITS_W'(40);
        3:       value = -BITS_W'(16);
        4:       value = BITS_W'(8);
        5:       value = BITS_W'(16);
        6:       value = BITS_W'(40);
        7:       value = BITS_W'(56);
        8:       value = BITS_W'(88);
        9:       value = BITS_W'(112);
        10:      value = BITS_W'(128);
        default: value = BITS_W'(192);
      endcase
    end else begin
      unique case (j)
        0:       value = -BITS_W'(192);
        1:       value = -BITS_W'(144);
        2:       value = -BITS_W'(104);
        3:       value = -BITS_W'(56);
        4:       value = BITS_W'(8);
        5:       value = BITS_W'(8);
        6:       value = BITS_W'(32);
        7:       value = BITS_W'(56);
        8:       value = BITS_W'(104);
        9:       value = BITS_W'(128);
        10:      value = BITS_W'(128);
        default: value = BITS_W'(192);
      endcase
    end
    return value;
  endfunction

  // Two's complement width of a residual, 0 for 0
  function automatic logic [SIZE_W-1:0] residual_size(input calc_t q);
    calc_t magnitude;
    logic [SIZE_W-1:0] size;
    magnitude = q[CALC_W-1] ? ~q : q;
    size = '0;
    for (int b = 0; b < CALC_W - 1; b++) begin
      if (magnitude[b]) size = SIZE_W'(b + 1);
    end
    return (q == '0) ? '0 : size + 1'b1;
  endfunction

endpackage
