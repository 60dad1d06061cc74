// =============================================================================
// vgm_coord_pkg.sv : coordinate generator widths and records
// =============================================================================
package vgm_coord_pkg;

  import vgm_pkg::*;

  // ---------------------------------------------------------------------------
  // Fixed-point widths
  // ---------------------------------------------------------------------------
  // Channel position P in units of 2^-16 texel, 32 x interpolated position
  // in 2^-21, transformed vertex (U, V in 2^-53, W in 2^-65) and the per-pixel
  // values 32 x (32 - b) weighted (U, V in 2^-58, W in 2^-70). The line
  // homography is 16 H_line, so every value is 16 times the true one and the
  // ratios U / W and V / W are unchanged.
  localparam int unsigned POS_W = 33;
  localparam int unsigned WEIGHT_W = 6;
  localparam int unsigned QPOS_W = 38;
  localparam int unsigned PROD_W = LCOEFF_W + QPOS_W;
  localparam int unsigned VTX_W = PROD_W + 1;
  localparam int unsigned DELTA_W = VTX_W + 1;
  localparam int unsigned INC_W = DELTA_W + 1;
  localparam int unsigned PIX_W = VTX_W + 5;
  localparam int unsigned CONST_SHIFT = 33;  // h02, h12, h22 to the product scale
  localparam int unsigned W_MIN_SHIFT = 50 + HOM_EXTRA_W;  // W_MIN 16.16 to the W scale
  localparam int unsigned DIFF_W = COEFF_W + 1;  // line-to-line homography step

  localparam int unsigned NUM_CHAN = 3;
  localparam int unsigned NUM_QTY = 9;  // 3 * channel + {0 U, 1 V, 2 W}
  localparam int unsigned QTY_W = 4;
  localparam int unsigned CELL_PAIRS = 16;
  localparam int unsigned PAIRS_W = 5;
  localparam int unsigned CELL_DEPTH = 4;
  localparam int unsigned CELL_SLOTS = CELL_DEPTH + 2;
  localparam int unsigned CELL_PTR_W = $clog2(CELL_SLOTS);
  localparam int unsigned CELL_CNT_W = $clog2(CELL_DEPTH + 1);
  localparam int unsigned MUL_LAT = 3;
  localparam int unsigned RECIP_LAT = 4 + MUL_LAT + 1 + MUL_LAT + 1;
  localparam int unsigned EST_LAT = 2;  // carry-save estimate, sum
  localparam int unsigned ROUND_LAT = 3;  // candidate, carry-save test, sign
  localparam int unsigned DIV_LAT = 2 + RECIP_LAT + EST_LAT + ROUND_LAT;
  localparam int unsigned STEP_LAT = 2;
  localparam int unsigned UV_LAG = RECIP_LAT;  // U and V steppers behind W

  // ---------------------------------------------------------------------------
  // Cell record, setup to pixel path
  // ---------------------------------------------------------------------------
  // The per-pixel value at b is 32 vertex + b delta.
  typedef struct packed {
    logic signed [VTX_W-1:0]   vertex;  // left column
    logic signed [DELTA_W-1:0] delta;   // right column minus left
  } cell_step_t;

  typedef struct packed {
    logic [LINE_W-1:0]      line;
    logic [LINE_W-1:0]      x;             // first pixel of the cell
    logic [PAIRS_W-1:0]     pairs;
    logic                   last_in_line;
    logic [EPOCH_TAG_W-1:0] epoch;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic                   error;         // a vertex of the cell had a read error
    logic [31:0]            w_min;
    src_desc_t              src;
  } cell_head_t;

  typedef struct packed {
    cell_head_t               head;
    cell_step_t [NUM_QTY-1:0] step;
  } cell_t;

  // Per-line homography step of one band, H_b - H_prev
  typedef logic [NUM_COEFFS-1:0][DIFF_W-1:0] hom_diff_t;

  // One band of line homographies
  localparam int unsigned BAND_ENTRIES = 2;

  typedef struct packed {
    logic       valid;
    logic [4:0] received;  // lines of the band taken from the stream
    band_job_t  job;
    line_hom_t  first;     // line 0
    hom_diff_t  diff;      // line l is first + l diff
  } band_entry_t;

  // Line context held by the setup while the line's columns are in flight
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [EPOCH_TAG_W-1:0] epoch;
    logic [LINE_W-1:0]      h_active;
    logic [31:0]            w_min;
    src_desc_t              src;
  } line_info_t;

  // Prefetch trace arithmetic: coefficients 16 H_line >> 11, positions in
  // 2^-8 texel, U and V in 2^-29 texel and W in 2^-41.
  localparam int unsigned CT_W = LCOEFF_W - 11;
  localparam int unsigned QT_W = 26;
  localparam int unsigned TPROD_W = CT_W + QT_W;
  localparam int unsigned TSUM_W = TPROD_W + 1;
  localparam int unsigned TSPAN_W = 14;  // signed tile index before clipping
  localparam int unsigned TPOINT_LAT = 7;

  localparam int unsigned TINDEX_W = SEG_W + 1;  // point index along a line

  typedef logic signed [NUM_COEFFS-1:0][CT_W-1:0] trace_hom_t;

  typedef struct packed {
    logic [TINDEX_W-1:0] index;
    logic [1:0]          chan;
    logic                last;
  } point_tag_t;

  typedef struct packed {
    logic signed [TSPAN_W-1:0] x_lo;
    logic signed [TSPAN_W-1:0] x_hi;
    logic signed [TSPAN_W-1:0] y_lo;
    logic signed [TSPAN_W-1:0] y_hi;
  } tile_span_t;

  // Pair context carried beside the pixel arithmetic. The source descriptor
  // stays in a two-entry table and the pair carries its entry.
  typedef struct packed {
    pair_tag_t tag;
    logic      src_slot;
  } pair_ctx_t;

  // Divide context, needed only at the divide's first stage
  typedef struct packed {
    logic [31:0] w_min;
    logic        error;
  } div_ctx_t;

  // ---------------------------------------------------------------------------
  // Radix-4 Booth digits and carry-save row counts
  // ---------------------------------------------------------------------------
  // The digit of window {b[2i+1], b[2i], b[2i-1]} is -2 b[2i+1] + b[2i] + b[2i-1].
  typedef struct packed {
    logic one;       // magnitude 1
    logic two;       // magnitude 2
    logic negative;
  } booth_digit_t;

  function automatic booth_digit_t booth_digit(input logic [2:0] window);
    booth_digit_t digit;
    digit.one      = window[1] ^ window[0];
    digit.two      = (window[2] & !window[1] & !window[0]) | (!window[2] & window[1] & window[0]);
    digit.negative = window[2];
    return digit;
  endfunction

  // Rows left after `level` 3:2 levels, and the levels that leave two
  function automatic int unsigned csa_rows_at(input int unsigned rows, input int unsigned level);
    int unsigned count;
    count = rows;
    for (int unsigned l = 0; l < level; l++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned csa_levels(input int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count  = 2 * (count / 3) + count % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  // ---------------------------------------------------------------------------
  // Transform step decode, step = 3 * channel + homography row
  // ---------------------------------------------------------------------------
  function automatic logic [1:0] qty_chan(input logic [QTY_W-1:0] step);
    unique case (step)
      4'd0, 4'd1, 4'd2: return 2'd0;
      4'd3, 4'd4, 4'd5: return 2'd1;
      default:          return 2'd2;
    endcase
  endfunction

  function automatic logic [1:0] qty_row(input logic [QTY_W-1:0] step);
    unique case (step)
      4'd0, 4'd3, 4'd6: return 2'd0;
      4'd1, 4'd4, 4'd7: return 2'd1;
      default:          return 2'd2;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Array indices held inside the array
  // ---------------------------------------------------------------------------
  // An index flop can power up past its array, and Verilator writes such an
  // index into the bits beyond a packed array. It is mapped to the last entry.
  function automatic logic [1:0] chan_index(input logic [1:0] chan);
    return (chan < 2'(NUM_CHAN)) ? chan : 2'(NUM_CHAN - 1);
  endfunction

  function automatic logic [QTY_W-1:0] qty_index(input logic [QTY_W-1:0] qty);
    return (qty < QTY_W'(NUM_QTY)) ? qty : QTY_W'(NUM_QTY - 1);
  endfunction

endpackage
