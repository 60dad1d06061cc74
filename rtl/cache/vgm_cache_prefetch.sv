// =============================================================================
// vgm_cache_prefetch.sv : lookahead and flip prefetch probe engine
// =============================================================================
module vgm_cache_prefetch
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter int unsigned COUNT_W = 32,
    localparam int unsigned STORE_DEPTH = 2 * TRACE_SEG_NUM,
    localparam int unsigned STORE_AW = SEG_W + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // trace from the coordinate generator
    input  logic                     coord_cache_trace_valid,
    output logic                     cache_coord_trace_ready,
    input  trace_seg_t               coord_cache_trace,
    // armed flip
    input  logic                     timing_flip_valid,
    input  logic       [ BAND_W-1:0] timing_flip_band,
    // data-stage progress
    input  logic                     data_prefetch_pair_valid,
    input  pair_tag_t                data_prefetch_pair_tag,
    // probes to the tag stage
    output logic                     prefetch_tag_probe_valid,
    input  logic                     tag_prefetch_probe_ready,
    output probe_t                   prefetch_tag_probe,
    output logic                     prefetch_tag_unpin,
    // statistics
    output logic       [COUNT_W-1:0] prefetch_cache_probe_count
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned RECT_PER_CHAN = 4;  // top, bottom, left, right
  localparam int unsigned RECT_NUM = NUM_CHANNELS * RECT_PER_CHAN;
  localparam int unsigned RECT_W = $clog2(RECT_NUM);
  localparam int unsigned RECT_SHIFT = $clog2(RECT_PER_CHAN);
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned IN_CW = $clog2(IN_DEPTH + 1);
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SEG_BITS = $bits(trace_seg_t);
  localparam int unsigned PROBE_BITS = $bits(probe_t);

  typedef struct packed {
    logic        valid;
    tile_range_t range;
  } chan_range_t;

  typedef chan_range_t [NUM_CHANNELS-1:0] store_word_t;

  typedef struct packed {
    logic        any;
    tile_range_t box;
  } rect_t;

  localparam int unsigned STORE_W = $bits(store_word_t);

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

  function automatic logic tile_inside(input tile_t tile, input tile_range_t range);
    return tile.tx >= range.lo.tx && tile.tx <= range.hi.tx &&
           tile.ty >= range.lo.ty && tile.ty <= range.hi.ty;
  endfunction

  function automatic logic tile_in_range(input tile_t tile, input chan_range_t range);
    return range.valid && tile_inside(tile, range.range);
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

  function automatic logic [RECT_W-1:0] first_rect(input logic [RECT_NUM-1:0] mask);
    logic [RECT_W-1:0] index;
    index = '0;
    for (int r = RECT_NUM - 1; r >= 0; r--) begin
      if (mask[r]) begin
        index = RECT_W'(r);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Data-stage position
  // ---------------------------------------------------------------------------
  logic                   data_seen_q;
  logic [FRAME_TAG_W-1:0] data_frame_q;
  logic [     LINE_W-1:0] data_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_seen_q  <= 1'b0;
      data_frame_q <= '0;
      data_line_q  <= '0;
    end else if (data_prefetch_pair_valid) begin
      data_seen_q  <= 1'b1;
      data_frame_q <= data_prefetch_pair_tag.frame_tag;
      data_line_q  <= data_prefetch_pair_tag.line;
    end
  end

  // A lookahead segment whose line the data stage has reached when it arrives,
  // or whose frame is the one before the data stage's, is not probed. Demand
  // has looked its tiles up, and a late probe would only take an MSHR from the
  // lines ahead.
  logic trace_passed;

  assign trace_passed = !coord_cache_trace.flip && data_seen_q &&
      (((coord_cache_trace.frame_tag == data_frame_q) && (coord_cache_trace.line <= data_line_q)) ||
       (coord_cache_trace.frame_tag == data_frame_q - 1'b1));

  // ---------------------------------------------------------------------------
  // Trace input buffer
  // ---------------------------------------------------------------------------
  // The buffer keeps the trace ready a flop, away from the probe handshake.
  // Ready stays low until the first edge after reset.
  logic                   trace_open_q;
  logic                   trace_push_ready;
  logic                   trace_head_valid;
  logic                   trace_head_take;
  trace_seg_t             trace_head;
  logic                   head_passed;
  logic       [IN_CW-1:0] trace_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_open_q <= 1'b0;
    end else begin
      trace_open_q <= 1'b1;
    end
  end

  assign cache_coord_trace_ready = trace_open_q && trace_push_ready;

  vgm_fifo #(
      .WIDTH(SEG_BITS + 1),
      .DEPTH(IN_DEPTH)
  ) u_trace_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(coord_cache_trace_valid && trace_open_q),
      .push_ready(trace_push_ready),
      .push_data ({trace_passed, coord_cache_trace}),
      .pop_valid (trace_head_valid),
      .pop_ready (trace_head_take),
      .pop_data  ({head_passed, trace_head}),
      .fifo_count(trace_count)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: previous ranges, read and replaced in one access
  // ---------------------------------------------------------------------------
  // Each segment reads its previous ranges and writes its own to the same
  // address in the same cycle. The RAM returns the old word then, so a later
  // line of the same segment always sees this one.
  logic                                  s1_ready;
  logic                                  head_stored;
  logic                                  head_restart;
  logic                                  head_store;
  logic        [         1:0]            restart_pending_q;
  logic        [         1:0]            restart_pending_next;
  logic        [STORE_AW-1:0]            store_addr;
  store_word_t                           store_wdata;
  store_word_t                           store_rdata;

  logic        [         1:0][SEG_W-1:0] line_segments_q;

  assign trace_head_take = trace_head_valid && s1_ready;
  assign head_store = trace_head.flip;
  assign head_stored = trace_head.segment < SEG_W'(TRACE_SEG_NUM);
  assign head_restart    = trace_head.restart || restart_pending_q[head_store] || !head_stored ||
                           trace_head.segment >= line_segments_q[head_store];
  assign store_addr = {trace_head.segment, head_store};

  // A passed segment leaves its stored ranges as they were, so the next line
  // is compared with an older one and probes a superset. Within a restart it
  // voids them instead, because the older ranges belong to the previous run.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      store_wdata[c].valid = trace_head.chan_valid[c] && !head_passed;
      store_wdata[c].range = trace_head.range[c];
    end
  end

  // A restart voids the store for the rest of its line
  always_comb begin
    restart_pending_next = restart_pending_q;
    if (trace_head_take) begin
      restart_pending_next[head_store] = head_restart && !trace_head.last_segment;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= '0;
    end else begin
      restart_pending_q <= restart_pending_next;
    end
  end

  // A segment past the end of the store's previous line has no previous range.
  // The length resets to zero, so the first line after reset is probed in full.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_segments_q <= '0;
    end else if (trace_head_take && trace_head.last_segment) begin
      line_segments_q[head_store] <= trace_head.segment + 1'b1;
    end
  end

  vgm_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_W)
  ) u_range_store (
      .clk      (clk),
      .ram_we   (trace_head_take && head_stored && (!head_passed || head_restart)),
      .ram_waddr(store_addr),
      .ram_wdata(store_wdata),
      .ram_re   (trace_head_take && head_stored),
      .ram_raddr(store_addr),
      .ram_rdata(store_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: added rectangles per channel
  // ---------------------------------------------------------------------------
  logic                       s1_valid_q;
  logic                       s1_flip_q;
  logic                       s1_passed_q;
  logic        [   SEG_W-1:0] s1_segment_q;
  logic                       s1_restart_q;
  store_word_t                s1_new_q;
  logic                       s1_advance;
  store_word_t                s1_old;
  rect_t       [RECT_NUM-1:0] s1_rect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_q <= trace_head_take;
    end
  end

  always_ff @(posedge clk) begin
    if (trace_head_take) begin
      s1_flip_q    <= trace_head.flip;
      s1_passed_q  <= head_passed;
      s1_segment_q <= trace_head.segment;
      s1_restart_q <= head_restart;
      s1_new_q     <= store_wdata;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      s1_old[c].valid = store_rdata[c].valid && !s1_restart_q;
      s1_old[c].range = store_rdata[c].range;
      s1_rect[RECT_PER_CHAN*c+:RECT_PER_CHAN] = range_minus(s1_new_q[c], s1_old[c]);
    end
  end

  assign s1_ready = !s1_valid_q || s1_advance;

  // ---------------------------------------------------------------------------
  // Stage 2: rectangles already probed
  // ---------------------------------------------------------------------------
  // A segment probes the tiles of its channels' new ranges that none of its
  // channels' previous ranges held, each tile once. Every tile of a stored
  // range was chosen once since the last restart, so a tile that moves from
  // one channel to another is not probed again. A lookahead segment also
  // skips the tiles that the previous segment of its line probed. A rectangle
  // that lies wholly within tiles to skip is dropped here at no cost. Partial
  // overlaps are dropped tile by tile in the sequencer, one cycle each.
  logic                       s2_valid_q;
  logic                       s2_flip_q;
  logic                       s2_passed_q;
  logic        [   SEG_W-1:0] s2_segment_q;
  logic                       s2_neighbor;
  logic                       neighbor_valid_q;
  logic        [   SEG_W-1:0] neighbor_segment_q;
  store_word_t                neighbor_new_q;
  store_word_t                neighbor_old_q;
  store_word_t                s2_new_q;
  store_word_t                s2_old_q;
  rect_t       [RECT_NUM-1:0] s2_rect_q;
  logic        [RECT_NUM-1:0] s2_mask;
  logic                       s2_advance;
  logic                       s2_load;
  logic                       seq_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q && s1_advance) begin
      s2_flip_q    <= s1_flip_q;
      s2_passed_q  <= s1_passed_q;
      s2_segment_q <= s1_segment_q;
      s2_new_q     <= s1_new_q;
      s2_old_q     <= s1_old;
      s2_rect_q    <= s1_rect;
    end
  end

  // Only lookahead segments serve as neighbours, because a flip segment's
  // probes can be cancelled. Any flip or passed segment in between breaks the
  // chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neighbor_valid_q <= 1'b0;
    end else if (s2_valid_q && s2_advance) begin
      neighbor_valid_q <= !s2_flip_q && !s2_passed_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_advance) begin
      neighbor_segment_q <= s2_segment_q;
      neighbor_new_q     <= s2_new_q;
      neighbor_old_q     <= s2_old_q;
    end
  end

  assign s2_neighbor = neighbor_valid_q && !s2_flip_q && s2_segment_q == neighbor_segment_q + 1'b1;

  always_comb begin
    for (int r = 0; r < RECT_NUM; r++) begin
      logic covered;
      logic neighbor_new;
      logic neighbor_clear;
      covered        = 1'b0;
      neighbor_new   = 1'b0;
      neighbor_clear = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (c < r / RECT_PER_CHAN) begin
          covered = covered || rect_in_range(s2_rect_q[r].box, s2_new_q[c]);
        end
        if (c != r / RECT_PER_CHAN) begin
          covered = covered || rect_in_range(s2_rect_q[r].box, s2_old_q[c]);
        end
        neighbor_new   = neighbor_new || rect_in_range(s2_rect_q[r].box, neighbor_new_q[c]);
        neighbor_clear = neighbor_clear && rect_clear_of(s2_rect_q[r].box, neighbor_old_q[c]);
      end
      covered    = covered || (s2_neighbor && neighbor_new && neighbor_clear);
      s2_mask[r] = s2_rect_q[r].any && !covered && !s2_passed_q;
    end
  end

  assign s2_load    = s2_valid_q && (s2_mask != '0) && seq_free;
  assign s2_advance = !s2_valid_q || (s2_mask == '0) || seq_free;
  assign s1_advance = s2_advance;

  // ---------------------------------------------------------------------------
  // Sequencer: one tile of the added rectangles per cycle
  // ---------------------------------------------------------------------------
  logic                           seq_active_q;
  logic                           seq_flip_q;
  store_word_t                    seq_new_q;
  store_word_t                    seq_old_q;
  logic                           seq_neighbor_q;
  store_word_t                    seq_neighbor_new_q;
  store_word_t                    seq_neighbor_old_q;
  rect_t       [    RECT_NUM-1:0] seq_rect_q;
  logic        [    RECT_NUM-1:0] seq_pending_q;
  logic        [      RECT_W-1:0] seq_index_q;
  tile_t                          seq_tile_q;

  logic                           probe_push;
  logic                           probe_push_ready;
  logic                           seq_step;
  logic                           seq_cancel;
  logic                           seq_done;
  tile_range_t                    seq_box;
  logic                           row_end;
  logic                           rect_end;
  logic        [      RECT_W-1:0] next_index;
  logic        [      RECT_W-1:0] load_index;
  logic                           tile_dropped;
  logic        [NUM_CHANNELS-1:0] seq_chan_onehot;

  assign seq_box    = seq_rect_q[seq_index_q].box;
  assign row_end    = seq_tile_q.tx == seq_box.hi.tx;
  assign rect_end   = row_end && seq_tile_q.ty == seq_box.hi.ty;
  assign next_index = first_rect(seq_pending_q);
  assign load_index = first_rect(s2_mask);

  // Flip probes stop as soon as the flip band has issued or the flip is gone
  assign seq_cancel = seq_active_q && seq_flip_q && !timing_flip_valid;
  assign seq_step   = seq_active_q && probe_push_ready && !seq_cancel;
  assign seq_done   = seq_cancel || (seq_step && rect_end && (seq_pending_q == '0));
  assign seq_free   = !seq_active_q || seq_done;

  // Tiles already probed
  always_comb begin
    logic in_neighbor_new;
    logic in_neighbor_old;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      seq_chan_onehot[c] = seq_index_q[RECT_W-1:RECT_SHIFT] == (RECT_W - RECT_SHIFT)'(c);
    end
    in_neighbor_new = 1'b0;
    in_neighbor_old = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      in_neighbor_new = in_neighbor_new || tile_in_range(seq_tile_q, seq_neighbor_new_q[c]);
      in_neighbor_old = in_neighbor_old || tile_in_range(seq_tile_q, seq_neighbor_old_q[c]);
    end
    tile_dropped = seq_neighbor_q && in_neighbor_new && !in_neighbor_old;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int e = 0; e < NUM_CHANNELS; e++) begin
        if (e < c) begin
          tile_dropped = tile_dropped ||
              (seq_chan_onehot[c] && tile_in_range(seq_tile_q, seq_new_q[e]));
        end
        if (e != c) begin
          tile_dropped = tile_dropped ||
              (seq_chan_onehot[c] && tile_in_range(seq_tile_q, seq_old_q[e]));
        end
      end
    end
  end

  assign probe_push = seq_step && !tile_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active_q <= 1'b0;
    end else if (seq_free) begin
      seq_active_q <= s2_load;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_load) begin
      seq_flip_q         <= s2_flip_q;
      seq_new_q          <= s2_new_q;
      seq_old_q          <= s2_old_q;
      seq_neighbor_q     <= s2_neighbor;
      seq_neighbor_new_q <= neighbor_new_q;
      seq_neighbor_old_q <= neighbor_old_q;
      seq_rect_q         <= s2_rect_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pending_q <= '0;
      seq_index_q   <= '0;
      seq_tile_q    <= '0;
    end else if (s2_load) begin
      seq_pending_q <= s2_mask & ~(RECT_NUM'(1) << load_index);
      seq_index_q   <= load_index;
      seq_tile_q    <= s2_rect_q[load_index].box.lo;
    end else if (seq_step) begin
      if (!row_end) begin
        seq_tile_q.tx <= seq_tile_q.tx + 1'b1;
      end else if (!rect_end) begin
        seq_tile_q.tx <= seq_box.lo.tx;
        seq_tile_q.ty <= seq_tile_q.ty + 1'b1;
      end else begin
        seq_pending_q <= seq_pending_q & ~(RECT_NUM'(1) << next_index);
        seq_index_q   <= next_index;
        seq_tile_q    <= seq_rect_q[next_index].box.lo;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Probe output buffer
  // ---------------------------------------------------------------------------
  probe_t               probe_next;
  logic   [ OUT_CW-1:0] probe_count;
  logic                 probe_taken;
  logic   [COUNT_W-1:0] probe_total_q;

  assign probe_next.tile        = seq_tile_q;
  assign probe_next.next_buffer = seq_flip_q;
  assign probe_next.pin         = seq_flip_q;

  vgm_fifo #(
      .WIDTH(PROBE_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_probe_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(probe_push),
      .push_ready(probe_push_ready),
      .push_data (probe_next),
      .pop_valid (prefetch_tag_probe_valid),
      .pop_ready (tag_prefetch_probe_ready),
      .pop_data  (prefetch_tag_probe),
      .fifo_count(probe_count)
  );

  assign probe_taken = prefetch_tag_probe_valid && tag_prefetch_probe_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_total_q <= '0;
    end else if (probe_taken) begin
      probe_total_q <= probe_total_q + 1'b1;
    end
  end

  assign prefetch_cache_probe_count = probe_total_q;

  // ---------------------------------------------------------------------------
  // Pin release
  // ---------------------------------------------------------------------------
  vgm_cache_prefetch_unpin u_unpin (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .timing_flip_valid       (timing_flip_valid),
      .timing_flip_band        (timing_flip_band),
      .data_prefetch_pair_valid(data_prefetch_pair_valid),
      .data_prefetch_pair_tag  (data_prefetch_pair_tag),
      .prefetch_tag_unpin      (prefetch_tag_unpin)
  );

  // The frame tag and line are judged at the trace port, and FIFO
  // occupancies are not needed
  logic unused_trace;
  assign unused_trace = ^{trace_head.frame_tag, trace_head.line, trace_count, probe_count};

endmodule
