// =============================================================================
// vgm_cache_pkg.sv : texel cache internal sizes and structures
// =============================================================================
package vgm_cache_pkg;
  import vgm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BANK_NUM      = 4;
  localparam int unsigned BANK_W        = 2;
  localparam int unsigned WAY_NUM       = 8;
  localparam int unsigned WAY_W         = 3;
  localparam int unsigned SET_NUM       = 256;
  localparam int unsigned SET_W         = 8;
  localparam int unsigned LTAG_W        = 10;   // ty[9:5], tx[9:5]
  localparam int unsigned LINE_BITS     = 512;
  localparam int unsigned BEAT_BITS     = 256;
  localparam int unsigned BUFNUM_NUM    = 4;
  localparam int unsigned COPY_NUM      = 3;    // pair-port tag read copies per bank
  localparam int unsigned TAG_COPY_NUM  = 4;    // tag read copies per bank, probe port's last
  localparam int unsigned PROBE_COPY    = 3;
  localparam int unsigned PIN_MAX       = 4;    // lines of the armed number per set
  localparam int unsigned DATA_LINES    = SET_NUM * WAY_NUM;  // lines per channel array
  localparam int unsigned DATA_AW       = SET_W + WAY_W;
  localparam int unsigned LOOKUPS       = NUM_CHANNELS * BANK_NUM;  // tiles per request
  localparam int unsigned PITCH_W       = 16;   // buffer pitch in tiles

  // Read IDs and fill slots
  localparam int unsigned SLOT_NUM      = 320;
  localparam int unsigned SLOT_W        = 9;
  localparam int unsigned SCOUNT_W      = 9;    // 0..320 slots
  localparam int unsigned SLOT_RING     = (SLOT_NUM + BANK_NUM - 1) / BANK_NUM * BANK_NUM;
  localparam int unsigned RCOUNT_W      = READ_ID_W + 1;  // 0..128 read IDs
  localparam int unsigned FLIP_RID_MAX  = 32;   // read IDs held by flip probes
  localparam int unsigned FLIP_SLOT_MAX = 64;   // fill slots held by flip probes
  localparam int unsigned RID_RESERVE   = 2;    // read IDs kept free of probes
  localparam int unsigned SLOT_RESERVE  = 2;    // fill slots kept free of probes

  // Request queue and probe write queue
  localparam int unsigned QUEUE_DEPTH   = 512;
  localparam int unsigned QSEQ_W        = 10;   // queue position, twice the depth
  localparam int unsigned QCOUNT_W      = 10;
  localparam int unsigned PWQ_DEPTH     = 128;
  localparam int unsigned PCOUNT_W      = 8;    // 0..128 entries
  localparam int unsigned DUE_NUM       = 64;   // probe lines waiting for their writes
  localparam int unsigned DUE_COUNT_W   = 7;    // 0..64 due lines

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

  // Tiles of one channel window, at most one per bank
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

  // Prefetch probe, prefetch engine to tag stage: one window of up to four
  // tiles, one per bank. The tag stage maps the buffer to its number, the
  // armed flip buffer when next_buffer is set and otherwise the buffer of the
  // newest demand request.
  typedef struct packed {
    chan_tiles_t tiles;
    logic        next_buffer;
    logic        pin;          // flip prefetch
  } probe_t;

  // One way of a tag row
  typedef struct packed {
    logic                valid;
    logic [BUFNUM_W-1:0] num;
    logic [LTAG_W-1:0]   ltag;
  } tag_way_t;

  // One tag RAM row holds a whole set: 8 x 13 + 3 = 107 bits
  typedef struct packed {
    logic [WAY_W-1:0]              pointer;   // round-robin victim
    tag_way_t [WAY_NUM-1:0]        way;
  } tag_row_t;

  // Line used by one channel in one bank. alloc marks the one position of the
  // entry that allocated the line, and slot is valid only there.
  typedef struct packed {
    logic              need;
    logic              alloc;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [SLOT_W-1:0] slot;
  } line_ref_t;

  // Request queue entry, tag stage to data stage
  typedef struct packed {
    win_meta_t                                  meta;
    line_ref_t [NUM_CHANNELS-1:0][BANK_NUM-1:0] line;
  } queue_entry_t;

  // Probe write queue entry: a line a probe allocated, written once the data
  // stage has served every pair ahead of its mark
  typedef struct packed {
    logic [QSEQ_W-1:0] mark;     // queue position of the next pair at allocation
    logic [BANK_W-1:0] bank;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [SLOT_W-1:0] slot;
  } pwq_entry_t;

  // Allocation, tag stage to read-ID and slot file, one per bank per cycle
  typedef struct packed {
    tile_t               tile;
    logic [BUFNUM_W-1:0] num;
    logic [SLOT_W-1:0]   slot;
    logic                probe;
    logic                flip;       // allocated by a flip probe
  } alloc_t;

  // One channel of a line in a data array, with the poison bit of its fill
  typedef struct packed {
    logic                              poison;
    logic [WIN_TEXELS-1:0][COMP_W-1:0] texel;
  } chan_line_t;

  // ---------------------------------------------------------------------------
  // Set index and line tag
  // ---------------------------------------------------------------------------
  // Folded index: the low bits of each tile-pair coordinate XORed with the next
  // bits of the other, so a walk down one tile column spreads over all sets.
  // Bit 9 of each coordinate joins bit 8, so a full-width row pairs its right
  // end with the middle of the row rather than with its left end.
  function automatic logic [SET_W-1:0] set_index(input tile_t tile);
    return {tile.ty[4:1] ^ {tile.tx[8] ^ tile.tx[9], tile.tx[7:5]},
            tile.tx[4:1] ^ {tile.ty[8] ^ tile.ty[9], tile.ty[7:5]}};
  endfunction

  function automatic logic [LTAG_W-1:0] line_tag(input tile_t tile);
    return {tile.ty[9:5], tile.tx[9:5]};
  endfunction

  function automatic logic [BANK_W-1:0] tile_bank(input tile_t tile);
    return {tile.ty[0], tile.tx[0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Ring arithmetic
  // ---------------------------------------------------------------------------
  // Index step places after index in a ring of size entries, for step up to
  // size. Callers cast to their own index width.
  function automatic int unsigned ring_add(input int unsigned index, input int unsigned step,
                                           input int unsigned size);
    int unsigned sum;
    sum = index + step;
    return (sum >= size) ? sum - size : sum;
  endfunction

  // Ring position in column j of the four positions from pointer, in a ring
  // whose size is a multiple of four. Column j lies in the pointer's row, or
  // in the next row when j is left of the pointer's own column.
  function automatic int unsigned ring_column(input int unsigned pointer,
                                              input int unsigned column,
                                              input int unsigned size);
    int unsigned index;
    index = (pointer & ~(BANK_NUM - 1)) | column;
    return (column < (pointer & (BANK_NUM - 1))) ? ring_add(index, BANK_NUM, size) : index;
  endfunction

  function automatic logic [DATA_AW-1:0] data_addr(input logic [SET_W-1:0] set,
                                                   input logic [WAY_W-1:0] way);
    return {set, way};
  endfunction

endpackage
