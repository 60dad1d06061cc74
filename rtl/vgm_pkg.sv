// =============================================================================
// vgm_pkg.sv : shared parameters and inter-unit structures
// =============================================================================
package vgm_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_EYES        = 2;
  localparam int unsigned NUM_SLICES      = 4;
  localparam int unsigned LINE_W          = 12;   // line and pixel indices
  localparam int unsigned BAND_W          = 8;
  localparam int unsigned BAND_LINES      = 16;
  localparam int unsigned EPOCH_TAG_W     = 4;
  localparam int unsigned COORD_W         = 24;   // signed 16.8 texel coordinate
  localparam int unsigned FRAC_W          = 8;
  localparam int unsigned COMP_W          = 10;
  localparam int unsigned RGB_W           = 3 * COMP_W;
  localparam int unsigned TEXEL_W         = 32;   // RGB10A2 in memory
  localparam int unsigned ADDR_W          = 40;
  localparam int unsigned LINE_ADDR_W     = ADDR_W - 6;  // 64-byte line address
  localparam int unsigned AXI_DATA_W      = 256;
  localparam int unsigned AXI_ID_W        = 9;
  localparam int unsigned AXIS_DATA_W     = 64;
  localparam int unsigned AXIS_KEEP_W     = AXIS_DATA_W / 8;
  localparam int unsigned AXIS_USER_W     = 24;
  localparam int unsigned COEFF_W         = 32;
  localparam int unsigned NUM_COEFFS      = 9;
  localparam int unsigned SEQ_W           = 16;
  localparam int unsigned READ_ID_NUM     = 128;  // fills in flight per eye
  localparam int unsigned READ_ID_W       = 7;
  localparam int unsigned MESH_COLS_MAX   = 69;
  localparam int unsigned MESH_COL_W      = 7;
  localparam int unsigned MESH_ROW_W      = 7;
  localparam int unsigned SLACK_W         = 16;
  localparam int unsigned WIN_TEXELS      = 16;   // texels per tile
  localparam int unsigned FOOTPRINTS      = 6;    // 2 pixels x 3 channels
  localparam int unsigned NUM_CHANNELS    = 3;
  localparam int unsigned FRAME_TAG_W     = 2;
  localparam int unsigned HOM_EXTRA_W     = 4;    // interpolation fraction, 1/16
  localparam int unsigned LCOEFF_W        = COEFF_W + HOM_EXTRA_W;
  localparam int unsigned LINE_IN_BAND_W  = 4;
  localparam int unsigned TILE_W          = 10;   // tile index, up to 1024 tiles
  localparam int unsigned SEG_W           = 9;    // trace segment index
  localparam int unsigned TRACE_SEG_NUM   = 270;  // 2160 pixels in 8-pixel segments
  localparam int unsigned BUFNUM_W        = 2;

  // ---------------------------------------------------------------------------
  // Register-level configuration driven into each eye
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   enable;
    logic                   border_mode;   // 0 clamp, 1 border
    logic                   bpp10;         // 0 8 bpp, 1 10 bpp
    logic                   refresh72;     // 0 90 Hz, 1 72 Hz
    logic [LINE_W-1:0]      h_total;
    logic [LINE_W-1:0]      v_total_90;
    logic [LINE_W-1:0]      v_total_72;
    logic [LINE_W-1:0]      h_active;
    logic [LINE_W-1:0]      v_active;
    logic [15:0]            job_lead;
    logic [23:0]            flip_lead;
    logic [3:0]             lookahead_lines;
    logic [LINE_W-1:0]      src_width;
    logic [LINE_W-1:0]      src_height;
    logic [15:0]            src_pitch;     // tiles per tile row
    logic [LINE_ADDR_W-1:0] buf_base;      // current eye-buffer base, 64-byte units
    logic [ADDR_W-6:0]      mesh_base;     // 32-byte units
    logic [15:0]            mesh_pitch;    // bytes, multiple of 32
    logic [RGB_W-1:0]       border_color;
    logic [31:0]            w_min;         // unsigned 16.16
    logic [EPOCH_TAG_W-1:0] epoch;         // low bits of the bank's epoch
  } eye_cfg_t;

  // ---------------------------------------------------------------------------
  // Source buffer descriptor, carried with every band job
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] base;
    logic [15:0]            pitch;
    logic [LINE_W-1:0]      width;
    logic [LINE_W-1:0]      height;
    logic                   border_mode;
    logic [RGB_W-1:0]       border_color;
  } src_desc_t;

  // ---------------------------------------------------------------------------
  // Band job, timing to pose unit, mesh fetcher and coordinate generator
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BAND_W-1:0]      band;
    logic                   last_band;     // this issue is the frame rollover
    logic [FRAME_TAG_W-1:0] frame_tag;     // advances at every rollover
    logic [EPOCH_TAG_W-1:0] epoch;
    logic                   flip;          // band at which a flip takes effect
    logic [LINE_W-1:0]      h_active;
    logic [LINE_W-1:0]      v_active;
    logic [31:0]            w_min;
    src_desc_t              src;
  } band_job_t;

  // Per-frame front-end configuration, taken at the frame rollover
  typedef struct packed {
    logic [31:0]            w_min;
    logic [FRAME_TAG_W-1:0] frame_tag;     // tag of the frame being prepared
    logic [EPOCH_TAG_W-1:0] epoch;
    logic [LINE_W-1:0]      h_active;
    logic [LINE_W-1:0]      v_active;
    logic [ADDR_W-6:0]      mesh_base;     // 32-byte units
    logic [15:0]            mesh_pitch;
  } frame_cfg_t;

  // Homography H, coefficient i = 3 * row + column
  typedef logic [NUM_COEFFS-1:0][COEFF_W-1:0] homography_t;

  // Per-line homography, H_line x 2^HOM_EXTRA_W, pose unit to coordinate generator
  typedef logic [NUM_COEFFS-1:0][LCOEFF_W-1:0] line_hom_t;

  typedef struct packed {
    band_job_t                 job;
    logic [LINE_IN_BAND_W-1:0] line_in_band;
    line_hom_t                 hom;
  } coord_line_t;

  // Pose transfer on the top-level pose port
  typedef struct packed {
    logic              eye;
    logic [BAND_W-1:0] band;
    logic [SEQ_W-1:0]  seq;
    homography_t       hom;
  } pose_xfer_t;

  // ---------------------------------------------------------------------------
  // Mesh vertex (16 bytes, little endian in memory)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [15:0] dv_blue;   // bytes 15:14, s7.8
    logic signed [15:0] du_blue;   // bytes 13:12
    logic signed [15:0] dv_red;    // bytes 11:10
    logic signed [15:0] du_red;    // bytes 9:8
    logic signed [31:0] v;         // bytes 7:4, s15.16
    logic signed [31:0] u;         // bytes 3:0
  } mesh_vertex_t;

  // ---------------------------------------------------------------------------
  // Pixel pair coordinates, coordinate generator to texel cache
  // Footprint index f = 3 * pixel + channel, channel 0 R, 1 G, 2 B
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [COORD_W-1:0] u;
    logic signed [COORD_W-1:0] v;
  } texel_coord_t;

  typedef struct packed {
    logic [LINE_W-1:0]      line;
    logic [LINE_W-1:0]      x;           // even output pixel index
    logic [EPOCH_TAG_W-1:0] epoch;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic                   last_in_line;
  } pair_tag_t;

  typedef struct packed {
    pair_tag_t                         tag;
    src_desc_t                         src;
    logic [FOOTPRINTS-1:0]             chan_valid;  // w' at or above w_min
    texel_coord_t [FOOTPRINTS-1:0]     coord;
  } coord_pair_t;

  // ---------------------------------------------------------------------------
  // Prefetch trace, coordinate generator to texel cache
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TILE_W-1:0] tx;
    logic [TILE_W-1:0] ty;
  } tile_t;

  // Inclusive tile range of one channel over one segment
  typedef struct packed {
    tile_t lo;
    tile_t hi;
  } tile_range_t;

  typedef struct packed {
    logic [FRAME_TAG_W-1:0]             frame_tag;
    logic                               flip;          // traced in the armed next buffer
    logic                               restart;       // first line of a trace run, probe in full
    logic [LINE_W-1:0]                  line;
    logic [SEG_W-1:0]                   segment;
    logic                               last_segment;
    logic [NUM_CHANNELS-1:0]            chan_valid;    // channel has a range inside the buffer
    tile_range_t [NUM_CHANNELS-1:0]     range;
  } trace_seg_t;

  // ---------------------------------------------------------------------------
  // Channel windows, texel cache to filter
  // Window position (ox, oy), 0..7 each, is tile [oy/4][ox/4] word 4*(oy%4)+ox%4.
  // Footprint f = 3 * pixel + channel reads window[channel].
  // ---------------------------------------------------------------------------
  typedef logic [1:0][1:0][WIN_TEXELS-1:0][COMP_W-1:0] chan_window_t;

  typedef struct packed {
    logic       serve;     // this window supplies this footprint
    logic [2:0] x0;
    logic [2:0] x1;
    logic [2:0] y0;
    logic [2:0] y1;
    logic [3:0] outside;   // t11 t10 t01 t00 read as border color
    logic [7:0] fx;
    logic [7:0] fy;
  } footprint_sel_t;

  typedef struct packed {
    pair_tag_t                       tag;
    logic                            last;        // last window of the pair
    logic [FOOTPRINTS-1:0]           chan_valid;
    logic [FOOTPRINTS-1:0]           poison;
    logic [RGB_W-1:0]                border_color;
    footprint_sel_t [FOOTPRINTS-1:0] sel;
    chan_window_t [NUM_CHANNELS-1:0] window;
  } cache_window_t;

  // ---------------------------------------------------------------------------
  // Filtered pixel pair, filter to line buffer (pixel 0 at x, pixel 1 at x+1)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pair_tag_t             tag;
    logic [1:0][RGB_W-1:0] rgb;   // R 9:0, G 19:10, B 29:20
  } pixel_pair_t;

  // ---------------------------------------------------------------------------
  // Encode slot and line commands
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LINE_W-1:0]      line;
    logic                   first_line;  // line 0 of the frame
    logic                   last_line;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic                   bpp10;
    logic [EPOCH_TAG_W-1:0] epoch;
    logic [LINE_W-1:0]      h_active;
  } encode_slot_t;

  typedef struct packed {
    logic [LINE_W-1:0]      line;
    logic                   first_line;
    logic                   last_line;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic                   copy_above;
    logic                   bpp10;
    logic [EPOCH_TAG_W-1:0] epoch;
    logic [LINE_W-1:0]      slice_width;
  } line_cmd_t;

  // ---------------------------------------------------------------------------
  // AXI read master, requester side
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   flip;      // flip prefetch, issued only when no other read waits
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [READ_ID_W-1:0]   rid;
  } fill_req_t;

  typedef struct packed {
    logic [READ_ID_W-1:0]  rid;
    logic                  beat;      // 0 low 32 bytes, 1 high 32 bytes
    logic                  error;     // SLVERR or DECERR
    logic [AXI_DATA_W-1:0] data;
  } fill_beat_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;          // 32-byte aligned
    logic [3:0]        len;           // beats - 1
    logic [3:0]        tag;           // requester slot, one burst per tag
  } mesh_req_t;

  typedef struct packed {
    logic [3:0]            tag;
    logic                  last;
    logic                  error;
    logic [AXI_DATA_W-1:0] data;
  } mesh_beat_t;

  // ---------------------------------------------------------------------------
  // TUSER of the first beat of a chunk
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [1:0]             reserved;
    logic [LINE_W-1:0]      line;
    logic [EPOCH_TAG_W-1:0] epoch;
    logic                   bpp10;
    logic                   copy_above;
    logic [1:0]             slice;
    logic                   start_of_line;
    logic                   start_of_frame;
  } chunk_user_t;

  // ---------------------------------------------------------------------------
  // Status events from each eye to the register block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              frame_dropped;    // packer dropped a whole frame past its stall bound
    logic              line_missed;
    logic              pose_rejected;
    logic              fill_error;
    logic [LINE_W-1:0] poisoned_pixels;  // poisoned pixels of a line sent at its deadline
    logic              mesh_error;
    logic              flip_replaced;
    logic              frame_done;
  } eye_event_t;

  // ---------------------------------------------------------------------------
  // Performance statistics of each eye, one cycle each
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       fill_issued;
    logic       probe_issued;     // probe taken by the tag stage, a cycle late
    logic       probe_busy;       // probe port holding a probe
    logic [2:0] probe_fill;       // lines allocated by probes
    logic [7:0] rid_busy;         // read IDs in flight
    logic [8:0] slot_busy;        // fill slots held
    logic       slot_wait;        // allocation waited for a slot with read IDs free
    logic       data_cycle;       // data stage served an entry or wrote a line
    logic       pair_offered;     // pair valid at the cache input
    logic       pair_accepted;
    logic       lb_blocked;       // filter output held by the line buffer
  } eye_stats_t;

  // ---------------------------------------------------------------------------
  // Flip prefetch statistics of each eye, one cycle each
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       segment;          // flip trace segment accepted
    logic       line_done;        // last segment of a flip line accepted
    logic       run_start;        // first segment of a flip run accepted
    logic       probe;            // flip probe taken by the tag stage, a cycle late
    logic       probe_wait;       // flip probe offered and not taken, a cycle late
    logic [2:0] probe_fill;       // lines allocated by flip probes
    logic [3:0] limit_drop;       // flip tiles dropped at the pin limit
  } flip_stats_t;

endpackage
