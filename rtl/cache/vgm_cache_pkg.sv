// =============================================================================
// vgm_cache_pkg.sv : texel cache internal sizes and structures
// =============================================================================
package vgm_cache_pkg;
  import vgm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BANK_NUM = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned WAY_NUM = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned SET_NUM = 256;
  localparam int unsigned SET_W = 8;
  localparam int unsigned LTAG_W = 10;  // ty[9:5], tx[9:5]
  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned BEAT_BITS = 256;
  localparam int unsigned BUFNUM_NUM = 4;
  localparam int unsigned QUEUE_DEPTH = 512;
  localparam int unsigned QSEQ_W = 10;  // queue sequence, twice the depth
  localparam int unsigned QCOUNT_W = 10;
  localparam int unsigned MCOUNT_W = 7;  // 0..64 MSHRs
  localparam int unsigned PITCH_W = 16;
  localparam int unsigned GEN_W = 3;  // last-reference generation, QSEQ_W-GEN_W entries each
  localparam int unsigned DATA_LINES = SET_NUM * WAY_NUM;  // lines per channel array
  localparam int unsigned DATA_AW = SET_W + WAY_W;
  localparam int unsigned PIN_MAX = 2;  // pinned ways per set
  localparam int unsigned MSHR_RESERVE = 2;  // MSHRs kept free of probes
  localparam int unsigned SET_HALF_W = SET_W / 2;
  localparam int unsigned SET_HALF_NUM = 1 << SET_HALF_W;

  // ---------------------------------------------------------------------------
  // Structures
  // ---------------------------------------------------------------------------
  // Fields carried unchanged from the window stage to the filter
  typedef struct packed {
    pair_tag_t                       tag;
    logic                            last;
    logic [FOOTPRINTS-1:0]           chan_valid;
    logic [RGB_W-1:0]                border_color;
    footprint_sel_t [FOOTPRINTS-1:0] sel;
    logic [NUM_CHANNELS-1:0]         origin_x0;     // tx0[0] per channel window
    logic [NUM_CHANNELS-1:0]         origin_y0;     // ty0[0] per channel window
  } win_meta_t;

  // Tiles of one channel window, one per bank
  typedef struct packed {
    logic [BANK_NUM-1:0]  need;
    tile_t [BANK_NUM-1:0] tile;
  } chan_tiles_t;

  // Window request, window stage to tag stage
  typedef struct packed {
    win_meta_t                      meta;
    logic [BUFNUM_W-1:0]            num;
    chan_tiles_t [NUM_CHANNELS-1:0] chan;
  } win_req_t;

  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [MSHR_W-1:0] mshr;
  } line_ref_t;

  // Request queue entry, tag stage to data stage
  typedef struct packed {
    win_meta_t                                  meta;
    logic [NUM_CHANNELS-1:0][BANK_NUM-1:0]      need;
    line_ref_t [NUM_CHANNELS-1:0][BANK_NUM-1:0] line;
  } queue_entry_t;

  // One tag RAM row holds the tags of a whole set
  typedef struct packed {
    logic [WAY_NUM-1:0][LTAG_W-1:0] ltag;
    logic [WAY_NUM-1:0][MSHR_W-1:0] mshr;
  } tag_row_t;

  // Line and replacement state of one set, kept in flops
  typedef struct packed {
    logic [WAY_NUM-1:0]               valid;
    logic [WAY_NUM-1:0]               busy;     // fill outstanding or not yet moved
    logic [WAY_NUM-1:0]               pin;
    logic [WAY_NUM-1:0]               refd;     // lastgen names a generation in use
    logic [WAY_NUM-1:0][GEN_W-1:0]    lastgen;
    logic [WAY_NUM-1:0][BUFNUM_W-1:0] num;
    logic [2:0]                       plru;
  } set_state_t;

  typedef struct packed {
    logic [BANK_W-1:0]   bank;
    logic [SET_W-1:0]    set;
    logic [WAY_W-1:0]    way;
    tile_t               tile;
    logic [BUFNUM_W-1:0] num;
  } mshr_info_t;

  // One channel of a line in a data array, with the poison bit of its fill
  typedef struct packed {
    logic                              poison;
    logic [WIN_TEXELS-1:0][COMP_W-1:0] texel;
  } chan_line_t;

  // Prefetch probe, prefetch engine to tag stage. The tag side maps the buffer
  // to its number: the armed flip buffer when next_buffer is set, otherwise the
  // buffer of the newest demand request.
  typedef struct packed {
    tile_t tile;
    logic  next_buffer;
    logic  pin;          // flip prefetch, kept from victim choice
  } probe_t;

  // ---------------------------------------------------------------------------
  // Set index and line tag
  // ---------------------------------------------------------------------------
  // The set index folds the upper tile bits in so that a walk down one tile
  // column spreads over all sets instead of sixteen.
  function automatic logic [SET_W-1:0] set_index(input tile_t tile);
    return {tile.ty[4:1] ^ tile.tx[8:5], tile.tx[4:1] ^ tile.ty[8:5]};
  endfunction

  function automatic logic [LTAG_W-1:0] line_tag(input tile_t tile);
    return {tile.ty[9:5], tile.tx[9:5]};
  endfunction

  function automatic logic [BANK_W-1:0] tile_bank(input tile_t tile);
    return {tile.ty[0], tile.tx[0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Line state helpers
  // ---------------------------------------------------------------------------
  // Tree pseudo-LRU: bit 0 points away from the half last used, bits 1 and 2
  // away from the way last used within each half.
  function automatic logic [2:0] plru_touch(input logic [2:0] plru, input logic [WAY_W-1:0] way);
    logic [2:0] next;
    next = plru;
    if (way[1]) begin
      next[0] = 1'b0;
      next[2] = ~way[0];
    end else begin
      next[0] = 1'b1;
      next[1] = ~way[0];
    end
    return next;
  endfunction

  // One-hot set select, decoded from two halves of the index
  function automatic logic [SET_NUM-1:0] set_select(input logic enable,
                                                    input logic [SET_W-1:0] set);
    logic [SET_HALF_NUM-1:0] high;
    logic [SET_HALF_NUM-1:0] low;
    logic [SET_NUM-1:0] select;
    high = SET_HALF_NUM'(enable) << set[SET_W-1:SET_HALF_W];
    low  = SET_HALF_NUM'(1) << set[SET_HALF_W-1:0];
    for (int s = 0; s < SET_NUM; s++) begin
      select[s] = high[s/SET_HALF_NUM] && low[s%SET_HALF_NUM];
    end
    return select;
  endfunction

endpackage
