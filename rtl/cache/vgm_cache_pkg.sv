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
    logic                            origin_x0;     // tx0[0]
    logic                            origin_y0;     // ty0[0]
  } win_meta_t;

  // Window request, window stage to tag stage, per bank tile
  typedef struct packed {
    win_meta_t            meta;
    logic [BUFNUM_W-1:0]  num;
    logic [BANK_NUM-1:0]  need;
    tile_t [BANK_NUM-1:0] tile;
  } win_req_t;

  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [MSHR_W-1:0] mshr;
  } line_ref_t;

  // Request queue entry, tag stage to data stage
  typedef struct packed {
    win_meta_t                meta;
    logic [BANK_NUM-1:0]      need;
    line_ref_t [BANK_NUM-1:0] line;
  } queue_entry_t;

  // One tag RAM row holds a whole set
  typedef struct packed {
    logic [WAY_NUM-1:0][LTAG_W-1:0] ltag;
    logic [WAY_NUM-1:0][MSHR_W-1:0] mshr;
    logic [WAY_NUM-1:0][QSEQ_W-1:0] lastref;
    logic [2:0]                     plru;
  } tag_row_t;

  typedef struct packed {
    logic [BANK_W-1:0]   bank;
    logic [SET_W-1:0]    set;
    logic [WAY_W-1:0]    way;
    tile_t               tile;
    logic [BUFNUM_W-1:0] num;
  } mshr_info_t;

  // Prefetch probe, prefetch engine to tag stage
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

endpackage
