// =============================================================================
// vgm_cache_prefetch.sv : lookahead and flip prefetch probe engine
// =============================================================================
module vgm_cache_prefetch
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
  import vgm_cache_prefetch_pkg::*;
#(
    parameter int unsigned COUNT_W = 32,
    localparam int unsigned STORE_DEPTH = 2 * TRACE_SEG_NUM,
    localparam int unsigned STORE_AW = SEG_W + 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // trace from the coordinate generator
    input  logic                         coord_cache_trace_valid,
    output logic                         cache_coord_trace_ready,
    input  trace_seg_t                   coord_cache_trace,
    // armed flip
    input  logic                         timing_flip_valid,
    input  logic       [     BAND_W-1:0] timing_flip_band,
    // data-stage progress
    input  logic                         data_prefetch_pair_valid,
    input  pair_tag_t                    data_prefetch_pair_tag,
    // probes to the tag stage
    output logic                         prefetch_tag_probe_valid,
    input  logic                         tag_prefetch_probe_ready,
    output probe_t                       prefetch_tag_probe,
    output logic       [FRAME_TAG_W-1:0] prefetch_tag_probe_frame,
    output logic                         prefetch_tag_unpin,
    // statistics
    output logic       [    COUNT_W-1:0] prefetch_cache_probe_count
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned LOOK_DEPTH = 2;
  localparam int unsigned FLIP_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned LOOK_CW = $clog2(LOOK_DEPTH + 1);
  localparam int unsigned FLIP_CW = $clog2(FLIP_DEPTH + 1);
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_BITS = $bits(probe_t) + FRAME_TAG_W;
  localparam int unsigned WALK_NUM = 2;
  localparam int unsigned WALK_LOOK = 0;
  localparam int unsigned WALK_FLIP = 1;

  // Segment with the flags judged at the trace port
  typedef struct packed {
    logic       passed;
    logic       neighbor;
    logic       dead;      // flip segment accepted while no flip is armed
    trace_seg_t seg;
  } port_seg_t;

  localparam int unsigned STORE_W = $bits(store_word_t);
  localparam int unsigned PORT_W = $bits(port_seg_t);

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

  // ---------------------------------------------------------------------------
  // Trace port
  // ---------------------------------------------------------------------------
  // A lookahead segment whose line the data stage has reached when it arrives,
  // or whose frame is the one before the data stage's, is not probed. Demand
  // has looked its tiles up, and a late probe would only take a read ID from
  // the lines ahead.
  logic                        trace_open_q;
  logic                        trace_fire;
  logic                        trace_passed;
  logic                        trace_neighbor;
  logic                        look_push_ready;
  logic                        flip_push_ready;
  port_seg_t                   port_seg;

  // Last segment accepted, for the neighbour rule
  logic                        prev_valid_q;
  logic                        prev_look_q;
  logic      [FRAME_TAG_W-1:0] prev_frame_q;
  logic      [     LINE_W-1:0] prev_line_q;
  logic      [      SEG_W-1:0] prev_segment_q;

  assign trace_passed = !coord_cache_trace.flip && data_seen_q &&
      (((coord_cache_trace.frame_tag == data_frame_q) && (coord_cache_trace.line <= data_line_q)) ||
       (coord_cache_trace.frame_tag == data_frame_q - 1'b1));

  assign trace_neighbor = !coord_cache_trace.flip && prev_valid_q && prev_look_q &&
                          (prev_frame_q == coord_cache_trace.frame_tag) &&
                          (prev_line_q == coord_cache_trace.line) &&
                          (prev_segment_q + 1'b1 == coord_cache_trace.segment);

  // Ready stays low until the first edge after reset. Each trace has its own
  // queue, so a lookahead segment never waits behind flip segments.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_open_q <= 1'b0;
    end else begin
      trace_open_q <= 1'b1;
    end
  end

  assign cache_coord_trace_ready = trace_open_q &&
                                   (coord_cache_trace.flip ? flip_push_ready : look_push_ready);
  assign trace_fire = coord_cache_trace_valid && cache_coord_trace_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q   <= 1'b0;
      prev_look_q    <= 1'b0;
      prev_frame_q   <= '0;
      prev_line_q    <= '0;
      prev_segment_q <= '0;
    end else if (trace_fire) begin
      prev_valid_q   <= 1'b1;
      prev_look_q    <= !coord_cache_trace.flip && !trace_passed;
      prev_frame_q   <= coord_cache_trace.frame_tag;
      prev_line_q    <= coord_cache_trace.line;
      prev_segment_q <= coord_cache_trace.segment;
    end
  end

  assign port_seg = '{
          passed: trace_passed,
          neighbor: trace_neighbor,
          dead: coord_cache_trace.flip && !timing_flip_valid,
          seg: coord_cache_trace
      };

  // ---------------------------------------------------------------------------
  // Trace queues
  // ---------------------------------------------------------------------------
  logic                    look_head_valid;
  logic                    flip_head_valid;
  logic                    look_take;
  logic                    flip_take;
  port_seg_t               look_head;
  port_seg_t               flip_head;
  logic      [LOOK_CW-1:0] look_count;
  logic      [FLIP_CW-1:0] flip_count;

  vgm_fifo #(
      .WIDTH(PORT_W),
      .DEPTH(LOOK_DEPTH)
  ) u_look_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(coord_cache_trace_valid && trace_open_q && !coord_cache_trace.flip),
      .push_ready(look_push_ready),
      .push_data (port_seg),
      .pop_valid (look_head_valid),
      .pop_ready (look_take),
      .pop_data  (look_head),
      .fifo_count(look_count)
  );

  vgm_fifo #(
      .WIDTH(PORT_W),
      .DEPTH(FLIP_DEPTH)
  ) u_flip_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(coord_cache_trace_valid && trace_open_q && coord_cache_trace.flip),
      .push_ready(flip_push_ready),
      .push_data (port_seg),
      .pop_valid (flip_head_valid),
      .pop_ready (flip_take),
      .pop_data  (flip_head),
      .fifo_count(flip_count)
  );

  // ---------------------------------------------------------------------------
  // Flip segments of a flip that has fallen
  // ---------------------------------------------------------------------------
  // A flip segment is probed only if the flip was armed when it arrived and
  // has not fallen since, so the flip segments queued or in a stage when the
  // flip signals fall are marked dead. They still update the flip store.
  logic               flip_valid_q;
  logic               flip_fall;
  logic [FLIP_CW-1:0] dead_count_q;
  logic [FLIP_CW-1:0] flip_count_next;
  logic               flip_push_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_valid_q <= 1'b0;
    end else begin
      flip_valid_q <= timing_flip_valid;
    end
  end

  assign flip_fall       = flip_valid_q && !timing_flip_valid;
  assign flip_push_fire  = trace_fire && coord_cache_trace.flip;
  assign flip_count_next = flip_count + FLIP_CW'(flip_push_fire) - FLIP_CW'(flip_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_count_q <= '0;
    end else if (flip_fall) begin
      dead_count_q <= flip_count_next;
    end else if (flip_take && (dead_count_q != '0)) begin
      dead_count_q <= dead_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: previous ranges, read and replaced in one access
  // ---------------------------------------------------------------------------
  // Each segment reads its previous ranges and writes its own to the same
  // address in the same cycle. The RAM returns the old word then, so a later
  // line of the same segment always sees this one. A segment enters only when
  // its own trace's stage 2 will be free for it, so stage 1 never stalls and
  // neither trace waits behind the other's walker. When both traces can
  // enter, they take turns.
  logic                                        s1_valid_q;
  logic                                        s1_flip_q;
  logic        [WALK_NUM-1:0]                  s2_valid_q;
  logic        [WALK_NUM-1:0]                  s2_leave;
  logic        [WALK_NUM-1:0]                  walk_active;
  logic                                        look_admit;
  logic                                        flip_admit;
  logic                                        look_want;
  logic                                        flip_want;
  logic                                        enter_flip_last_q;
  logic                                        head_take;
  logic                                        head_dead;
  port_seg_t                                   head;
  trace_seg_t                                  trace_head;
  logic                                        head_stored;
  logic                                        head_restart;
  logic                                        head_store;
  logic        [         1:0]                  restart_pending_q;
  logic        [         1:0]                  restart_pending_next;
  logic        [STORE_AW-1:0]                  store_addr;
  store_word_t                                 store_wdata;
  store_word_t                                 store_rdata;
  logic        [         1:0][      SEG_W-1:0] line_segments_q;
  logic        [         1:0]                  open_q;
  logic        [         1:0][FRAME_TAG_W-1:0] open_frame_q;
  logic        [         1:0][     LINE_W-1:0] open_line_q;
  logic        [         1:0][      SEG_W-1:0] open_last_q;
  logic                                        head_new_line;
  logic        [   SEG_W-1:0]                  head_previous;

  assign look_admit = !(s1_valid_q && !s1_flip_q) &&
                      (!s2_valid_q[WALK_LOOK] || s2_leave[WALK_LOOK]);
  assign flip_admit = !(s1_valid_q && s1_flip_q) && (!s2_valid_q[WALK_FLIP] || s2_leave[WALK_FLIP]);
  assign look_want = look_head_valid && look_admit;
  assign flip_want = flip_head_valid && flip_admit;
  assign look_take = look_want && (!flip_want || enter_flip_last_q);
  assign flip_take = flip_want && (!look_want || !enter_flip_last_q);
  assign head_take = look_take || flip_take;
  assign head = flip_take ? flip_head : look_head;
  assign head_dead = trace_head.flip && (head.dead || (dead_count_q != '0) || flip_fall);
  assign trace_head = head.seg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enter_flip_last_q <= 1'b0;
    end else if (head_take) begin
      enter_flip_last_q <= flip_take;
    end
  end

  assign head_store = trace_head.flip;
  assign head_stored = trace_head.segment < SEG_W'(TRACE_SEG_NUM);
  // A line of a store begins with segment 0 or a segment of another line. A
  // line paused by the trace and never resumed is then the previous line as
  // far as it went.
  assign head_new_line = !open_q[head_store] || (trace_head.segment == '0) ||
                         (open_frame_q[head_store] != trace_head.frame_tag) ||
                         (open_line_q[head_store] != trace_head.line);
  assign head_previous = (head_new_line && open_q[head_store]) ? open_last_q[head_store] + 1'b1 :
                                                                 line_segments_q[head_store];
  assign head_restart  = trace_head.restart || (restart_pending_q[head_store] && !head_new_line) ||
                         !head_stored || (trace_head.segment >= head_previous);
  assign store_addr = {trace_head.segment, head_store};

  // A passed segment leaves its stored ranges as they were, so the next line
  // is compared with an older one and probes a superset. Within a restart it
  // voids them instead, because the older ranges belong to the previous run.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      store_wdata[c].valid = trace_head.chan_valid[c] && !head.passed;
      store_wdata[c].range = trace_head.range[c];
    end
  end

  // A restart voids the store for the rest of its line
  always_comb begin
    restart_pending_next = restart_pending_q;
    if (head_take) begin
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
      open_q          <= '0;
      open_frame_q    <= '0;
      open_line_q     <= '0;
      open_last_q     <= '0;
    end else if (head_take) begin
      if (trace_head.last_segment) begin
        line_segments_q[head_store] <= trace_head.segment + 1'b1;
        open_q[head_store]          <= 1'b0;
      end else begin
        line_segments_q[head_store] <= head_previous;
        open_q[head_store]          <= 1'b1;
        open_frame_q[head_store]    <= trace_head.frame_tag;
        open_line_q[head_store]     <= trace_head.line;
        open_last_q[head_store]     <= trace_head.segment;
      end
    end
  end

  vgm_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_W)
  ) u_range_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (head_take && head_stored && (!head.passed || head_restart)),
      .ram_waddr(store_addr),
      .ram_wdata(store_wdata),
      .ram_re   (head_take && head_stored),
      .ram_raddr(store_addr),
      .ram_rdata(store_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: added rectangles per channel
  // ---------------------------------------------------------------------------
  logic                          s1_passed_q;
  logic                          s1_dead_q;
  logic                          s1_neighbor_q;
  logic                          s1_restart_q;
  logic        [FRAME_TAG_W-1:0] s1_frame_q;
  store_word_t                   s1_new_q;
  store_word_t                   s1_old;
  rect_t       [   RECT_NUM-1:0] s1_rect;
  logic        [   WALK_NUM-1:0] s1_to;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= head_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_dead_q <= 1'b0;
    end else if (head_take) begin
      s1_dead_q <= head_dead;
    end else if (flip_fall) begin
      s1_dead_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) begin
      s1_flip_q     <= trace_head.flip;
      s1_passed_q   <= head.passed;
      s1_neighbor_q <= head.neighbor;
      s1_restart_q  <= head_restart;
      s1_frame_q    <= trace_head.frame_tag;
      s1_new_q      <= store_wdata;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      s1_old[c].valid = store_rdata[c].valid && !s1_restart_q;
      s1_old[c].range = store_rdata[c].range;
      s1_rect[RECT_PER_CHAN*c+:RECT_PER_CHAN] = range_minus(s1_new_q[c], s1_old[c]);
    end
  end

  assign s1_to[WALK_LOOK] = s1_valid_q && !s1_flip_q;
  assign s1_to[WALK_FLIP] = s1_valid_q && s1_flip_q;

  // ---------------------------------------------------------------------------
  // Stage 2: rectangles already probed, one stage per trace
  // ---------------------------------------------------------------------------
  // A segment probes the tiles of its channels' new ranges that none of its
  // channels' previous ranges held, each tile once. Every tile of a stored
  // range was chosen once since the last restart, so a tile that moves from
  // one channel to another is not probed again. A lookahead segment also
  // skips the tiles that the previous segment of its line chose, when that
  // segment was accepted just before it. A rectangle that lies wholly within
  // tiles to skip is dropped here at no cost, and the walkers mask partial
  // overlaps tile by tile.
  logic                          s2_passed_q    [WALK_NUM];
  logic                          s2_neighbor_q  [WALK_NUM];
  logic        [FRAME_TAG_W-1:0] s2_frame_q     [WALK_NUM];
  store_word_t                   s2_new_q       [WALK_NUM];
  store_word_t                   s2_old_q       [WALK_NUM];
  rect_t       [   RECT_NUM-1:0] s2_rect_q      [WALK_NUM];
  logic        [   RECT_NUM-1:0] s2_mask        [WALK_NUM];
  logic                          s2_flip_dead_q;
  logic        [   WALK_NUM-1:0] s2_live;
  logic        [   WALK_NUM-1:0] walk_load;
  logic        [   WALK_NUM-1:0] walk_free;
  store_word_t                   neighbor_new_q;
  store_word_t                   neighbor_old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= '0;
    end else begin
      s2_valid_q <= s1_to | (s2_valid_q & ~s2_leave);
    end
  end

  for (genvar k = 0; k < WALK_NUM; k++) begin : g_stage2
    always_ff @(posedge clk) begin
      if (s1_to[k]) begin
        s2_passed_q[k]   <= s1_passed_q;
        s2_neighbor_q[k] <= s1_neighbor_q && (k == WALK_LOOK);
        s2_frame_q[k]    <= s1_frame_q;
        s2_new_q[k]      <= s1_new_q;
        s2_old_q[k]      <= s1_old;
        s2_rect_q[k]     <= s1_rect;
      end
    end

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
            covered = covered || rect_in_range(s2_rect_q[k][r].box, s2_new_q[k][c]);
          end
          if (c != r / RECT_PER_CHAN) begin
            covered = covered || rect_in_range(s2_rect_q[k][r].box, s2_old_q[k][c]);
          end
          neighbor_new   = neighbor_new || rect_in_range(s2_rect_q[k][r].box, neighbor_new_q[c]);
          neighbor_clear = neighbor_clear && rect_clear_of(s2_rect_q[k][r].box, neighbor_old_q[c]);
        end
        covered       = covered || (s2_neighbor_q[k] && neighbor_new && neighbor_clear);
        s2_mask[k][r] = s2_rect_q[k][r].any && !covered;
      end
    end

    assign walk_load[k] = s2_live[k] && walk_free[k];
    assign s2_leave[k]  = s2_valid_q[k] && (!s2_live[k] || walk_free[k]);
  end

  // Flip segments of a fallen flip are dropped here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_flip_dead_q <= 1'b0;
    end else if (s1_to[WALK_FLIP]) begin
      s2_flip_dead_q <= s1_dead_q || flip_fall;
    end else if (flip_fall) begin
      s2_flip_dead_q <= 1'b1;
    end
  end

  assign s2_live[WALK_LOOK] = s2_valid_q[WALK_LOOK] && !s2_passed_q[WALK_LOOK] &&
                              (s2_mask[WALK_LOOK] != '0);
  assign s2_live[WALK_FLIP] = s2_valid_q[WALK_FLIP] && !s2_passed_q[WALK_FLIP] &&
                              (s2_mask[WALK_FLIP] != '0) && timing_flip_valid && !s2_flip_dead_q;

  // The neighbour is the last lookahead segment to leave stage 2. The port
  // flag tells whether it was accepted just before this one.
  always_ff @(posedge clk) begin
    if (s2_leave[WALK_LOOK]) begin
      neighbor_new_q <= s2_new_q[WALK_LOOK];
      neighbor_old_q <= s2_old_q[WALK_LOOK];
    end
  end

  // ---------------------------------------------------------------------------
  // Walkers: one aligned 2x2-tile window per cycle
  // ---------------------------------------------------------------------------
  // Each channel walks its added rectangles block by block, and a step names
  // the block's tiles that lie in the rectangle and are not skipped. The
  // walker offers the step's windows that name a tile one at a time, so a
  // probe carries up to four tiles of one channel, one per bank.
  logic        [WALK_NUM-1:0]                   walk_step;
  logic        [WALK_NUM-1:0]                   walk_cancel;
  logic        [WALK_NUM-1:0]                   walk_tiles;
  chan_tiles_t [WALK_NUM-1:0]                   walk_window;
  logic        [WALK_NUM-1:0][ FRAME_TAG_W-1:0] walk_frame;
  logic        [WALK_NUM-1:0][NUM_CHANNELS-1:0] walk_chan_active;
  tile_t       [WALK_NUM-1:0][NUM_CHANNELS-1:0] walk_cursor;
  tile_range_t [WALK_NUM-1:0][NUM_CHANNELS-1:0] walk_box;

  for (genvar k = 0; k < WALK_NUM; k++) begin : g_walk
    vgm_cache_prefetch_walk #(
        .NEIGHBOR(k == WALK_LOOK)
    ) u_walk (
        .clk              (clk),
        .rst_n            (rst_n),
        .walk_load        (walk_load[k]),
        .load_frame       (s2_frame_q[k]),
        .load_new         (s2_new_q[k]),
        .load_old         (s2_old_q[k]),
        .load_rect        (s2_rect_q[k]),
        .load_mask        (s2_mask[k]),
        .load_neighbor    (s2_neighbor_q[k]),
        .load_neighbor_new(neighbor_new_q),
        .load_neighbor_old(neighbor_old_q),
        .walk_step        (walk_step[k]),
        .walk_cancel      (walk_cancel[k]),
        .walk_active      (walk_active[k]),
        .walk_free        (walk_free[k]),
        .walk_tiles       (walk_tiles[k]),
        .walk_window      (walk_window[k]),
        .walk_frame       (walk_frame[k]),
        .walk_chan_active (walk_chan_active[k]),
        .walk_cursor      (walk_cursor[k]),
        .walk_box         (walk_box[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Probe turns
  // ---------------------------------------------------------------------------
  // When both walkers offer a window, the one that did not take the last
  // probe goes. Flip probes stop as soon as the flip band has issued or the
  // flip is gone. A step whose windows are all empty needs no room at the
  // output.
  logic                     look_offer;
  logic                     flip_offer;
  logic                     look_grant;
  logic                     flip_grant;
  logic                     probe_flip_last_q;
  logic                     probe_push;
  logic                     probe_push_ready;
  probe_t                   probe_next;
  logic   [FRAME_TAG_W-1:0] probe_frame_next;

  assign walk_cancel[WALK_LOOK] = 1'b0;
  assign walk_cancel[WALK_FLIP] = walk_active[WALK_FLIP] && !timing_flip_valid;

  assign look_offer = walk_active[WALK_LOOK] && walk_tiles[WALK_LOOK];
  assign flip_offer = walk_active[WALK_FLIP] && !walk_cancel[WALK_FLIP] && walk_tiles[WALK_FLIP];
  assign look_grant = probe_push_ready && look_offer && (!flip_offer || probe_flip_last_q);
  assign flip_grant = probe_push_ready && flip_offer && (!look_offer || !probe_flip_last_q);

  assign walk_step[WALK_LOOK] = walk_active[WALK_LOOK] && (!walk_tiles[WALK_LOOK] || look_grant);
  assign walk_step[WALK_FLIP] = walk_active[WALK_FLIP] && !walk_cancel[WALK_FLIP] &&
                                (!walk_tiles[WALK_FLIP] || flip_grant);

  assign probe_push = look_grant || flip_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_flip_last_q <= 1'b0;
    end else if (probe_push) begin
      probe_flip_last_q <= flip_grant;
    end
  end

  always_comb begin
    if (flip_grant) begin
      probe_next.tiles       = walk_window[WALK_FLIP];
      probe_next.next_buffer = 1'b1;
      probe_next.pin         = 1'b1;
      probe_frame_next       = walk_frame[WALK_FLIP];
    end else begin
      probe_next.tiles       = walk_window[WALK_LOOK];
      probe_next.next_buffer = 1'b0;
      probe_next.pin         = 1'b0;
      probe_frame_next       = walk_frame[WALK_LOOK];
    end
  end

  // ---------------------------------------------------------------------------
  // Probe output buffer
  // ---------------------------------------------------------------------------
  logic [ OUT_CW-1:0] probe_count;
  logic               probe_taken;
  logic [COUNT_W-1:0] probe_total_q;

  vgm_fifo #(
      .WIDTH(OUT_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_probe_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(probe_push),
      .push_ready(probe_push_ready),
      .push_data ({probe_frame_next, probe_next}),
      .pop_valid (prefetch_tag_probe_valid),
      .pop_ready (tag_prefetch_probe_ready),
      .pop_data  ({prefetch_tag_probe_frame, prefetch_tag_probe}),
      .fifo_count(probe_count)
  );

  assign probe_taken = prefetch_tag_probe_valid && tag_prefetch_probe_ready;

  // The total counts a probe one cycle after it is taken, because the tag
  // stage's ready arrives late in the cycle and the add would follow it.
  logic probe_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_taken_q <= 1'b0;
      probe_total_q <= '0;
    end else begin
      probe_taken_q <= probe_taken;
      if (probe_taken_q) begin
        probe_total_q <= probe_total_q + 1'b1;
      end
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

  // The line is judged at the trace port, and the queue occupancies are not
  // needed
  logic unused_trace;
  assign unused_trace = ^{trace_head.line, look_count, flip_count, probe_count};

endmodule
