// =============================================================================
// vgm_cache_prefetch_pkg.sv : prefetch engine ranges, rectangles and tests
// =============================================================================
package vgm_cache_prefetch_pkg;
  import vgm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned RECT_PER_CHAN = 4;  // top, bottom, left, right
  localparam int unsigned RECT_NUM = NUM_CHANNELS * RECT_PER_CHAN;
  localparam int unsigned RECT_IW = $clog2(RECT_PER_CHAN);
  localparam int unsigned BLOCK_W = TILE_W - 1;  // 2x2-tile block index

  typedef struct packed {
    logic        valid;
    tile_range_t range;
  } chan_range_t;

  typedef chan_range_t [NUM_CHANNELS-1:0] store_word_t;

  typedef struct packed {
    logic        any;
    tile_range_t box;
  } rect_t;

  // ---------------------------------------------------------------------------
  // Rectangle helpers
  // ---------------------------------------------------------------------------
  function automatic logic [TILE_W-1:0] tile_min(input logic [TILE_W-1:0] a,
                                                 input logic [TILE_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [TILE_W-1:0] tile_max(input logic [TILE_W-1:0] a,
                                                 input logic [TILE_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic rect_in_range(input tile_range_t box, input chan_range_t range);
    return range.valid &&
        box.lo.tx >= range.range.lo.tx && box.hi.tx <= range.range.hi.tx &&
        box.lo.ty >= range.range.lo.ty && box.hi.ty <= range.range.hi.ty;
  endfunction

  function automatic logic rect_clear_of(input tile_range_t box, input chan_range_t range);
    return !range.valid ||
        box.hi.tx < range.range.lo.tx || box.lo.tx > range.range.hi.tx ||
        box.hi.ty < range.range.lo.ty || box.lo.ty > range.range.hi.ty;
  endfunction

  // New range minus old range as four disjoint rectangles
  function automatic rect_t [RECT_PER_CHAN-1:0] range_minus(input chan_range_t new_range,
                                                            input chan_range_t old_range);
    rect_t       [RECT_PER_CHAN-1:0] rects;
    tile_range_t                     n;
    tile_range_t                     o;
    logic                            rows_shared;
    logic        [       TILE_W-1:0] shared_lo;
    logic        [       TILE_W-1:0] shared_hi;
    n                  = new_range.range;
    o                  = old_range.range;
    shared_lo          = tile_max(n.lo.ty, o.lo.ty);
    shared_hi          = tile_min(n.hi.ty, o.hi.ty);
    rows_shared        = shared_lo <= shared_hi;

    // rows above
    rects[0].any       = new_range.valid && (!old_range.valid || n.lo.ty < o.lo.ty);
    rects[0].box.lo    = n.lo;
    rects[0].box.hi.tx = n.hi.tx;
    rects[0].box.hi.ty = old_range.valid ? tile_min(n.hi.ty, o.lo.ty - 1'b1) : n.hi.ty;

    // rows below
    rects[1].any       = new_range.valid && old_range.valid && n.hi.ty > o.hi.ty;
    rects[1].box.lo.tx = n.lo.tx;
    rects[1].box.lo.ty = tile_max(n.lo.ty, o.hi.ty + 1'b1);
    rects[1].box.hi    = n.hi;

    // shared rows, left of the old range
    rects[2].any       = new_range.valid && old_range.valid && rows_shared && n.lo.tx < o.lo.tx;
    rects[2].box.lo.tx = n.lo.tx;
    rects[2].box.lo.ty = shared_lo;
    rects[2].box.hi.tx = tile_min(n.hi.tx, o.lo.tx - 1'b1);
    rects[2].box.hi.ty = shared_hi;

    // shared rows, right of the old range
    rects[3].any       = new_range.valid && old_range.valid && rows_shared && n.hi.tx > o.hi.tx;
    rects[3].box.lo.tx = tile_max(n.lo.tx, o.hi.tx + 1'b1);
    rects[3].box.lo.ty = shared_lo;
    rects[3].box.hi.tx = n.hi.tx;
    rects[3].box.hi.ty = shared_hi;
    return rects;
  endfunction

  function automatic logic [RECT_IW-1:0] first_rect(input logic [RECT_PER_CHAN-1:0] mask);
    logic [RECT_IW-1:0] index;
    index = '0;
    for (int r = RECT_PER_CHAN - 1; r >= 0; r--) begin
      if (mask[r]) begin
        index = RECT_IW'(r);
      end
    end
    return index;
  endfunction

  // Column and row tests of a 2x2-tile block against one range, two each
  function automatic logic [1:0] span_in(input logic [BLOCK_W-1:0] block,
                                         input logic [TILE_W-1:0] lo, input logic [TILE_W-1:0] hi);
    logic [1:0] hit;
    for (int i = 0; i < 2; i++) begin
      hit[i] = ({block, 1'(i)} >= lo) && ({block, 1'(i)} <= hi);
    end
    return hit;
  endfunction

endpackage
