// =============================================================================
// vgm_cache_window_formal.sv : buffer numbers of armed and re-armed buffers
// =============================================================================
module vgm_cache_window_formal
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter int unsigned SEGMENTS = 4,
    parameter int unsigned PAIRS    = 4,
    parameter int unsigned BANDS    = 255
) (
    input logic                        clk,
    input logic                        rst_n,
    // timing events
    input logic                        band_issue,
    input logic                        band_last,
    input logic                        band_flip,
    input logic                        band_stop,
    input logic                        raster_start,
    input logic      [            1:0] start_buffer,
    input logic                        first_flip,
    input logic                        pitch_change,
    input logic                        flip_arm,
    input logic      [            1:0] arm_buffer,
    input src_desc_t                   flip_src_free,
    input src_desc_t                   frame_src_free,
    // pixel pairs and the offset of their segment from the oldest one
    input logic                        pair_valid,
    input coord_pair_t                 pair,
    input logic      [            1:0] pair_segment,
    // tag stage
    input logic      [FRAME_TAG_W-1:0] probe_frame,
    input logic      [ BUFNUM_NUM-1:0] num_busy,
    input logic                        win_ready,
    // end of the oldest run without a further pair
    input logic                        run_end
);

  localparam int unsigned BUFFERS = 3;
  localparam logic [1:0]  NONE    = 2'd3;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  // Buffers 0 and 2 share a base and differ in pitch. Symbolic values slow the
  // solver more than tenfold, so the descriptors are constants.
  localparam logic [BUFFERS-1:0][LINE_ADDR_W-1:0] BUFFER_BASE = {
    LINE_ADDR_W'(34'h3_0000_0040), LINE_ADDR_W'(34'h0_1234_5678), LINE_ADDR_W'(34'h3_0000_0040)
  };
  localparam logic [BUFFERS-1:0][PITCH_W-1:0] BUFFER_PITCH = {
    PITCH_W'(16'd80), PITCH_W'(16'd64), PITCH_W'(16'd64)
  };

  logic [BUFFERS-1:0][LINE_ADDR_W-1:0] buffer_base;
  logic [BUFFERS-1:0][    PITCH_W-1:0] buffer_pitch;

  assign buffer_base  = BUFFER_BASE;
  assign buffer_pitch = BUFFER_PITCH;

  always_comb begin
    assume (start_buffer < 2'(BUFFERS));
    assume (arm_buffer < 2'(BUFFERS));
  end

  function automatic logic [1:0] buffer_of(input logic [LINE_ADDR_W-1:0] base,
                                           input logic [PITCH_W-1:0] pitch);
    logic [1:0] found;
    found = NONE;
    for (int b = 0; b < BUFFERS; b++) begin
      if ((base == buffer_base[b]) && (pitch == buffer_pitch[b])) found = 2'(b);
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                                        pair_ready;
  logic                                        flip_valid_q;
  logic      [1:0]                             flip_buffer_q;
  logic      [1:0]                             current_q;
  logic      [FRAME_TAG_W-1:0]                 frame_tag_q;
  logic      [BAND_W-1:0]                      band_q;
  logic                                        rollover;
  logic                                        flip_taken;
  src_desc_t                                   flip_src;
  src_desc_t                                   frame_src;
  logic                                        claim;
  logic      [BUFNUM_W-1:0]                    claim_num;
  logic      [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] num_base;
  logic      [BUFNUM_NUM-1:0][PITCH_W-1:0]     num_pitch;
  logic                                        newest_valid;
  logic      [BUFNUM_W-1:0]                    newest_num;
  logic                                        tag_flip_valid;
  logic      [BUFNUM_W-1:0]                    tag_flip_num;
  logic                                        win_valid;
  win_req_t                                    win;

  logic       band_rollover;
  logic       flip_next;
  logic [1:0] first_buffer;
  logic [1:0] frame_buffer;

  assign rollover      = raster_start || band_rollover;
  assign band_rollover = band_issue && band_last;
  assign flip_taken    = band_issue && band_flip;
  assign flip_next     = flip_arm || (flip_valid_q && !flip_taken);

  // Buffer of the next frame's band 0
  always_comb begin
    first_buffer = flip_taken ? flip_buffer_q : current_q;
    if (first_flip) first_buffer = flip_arm ? arm_buffer : flip_buffer_q;
    frame_buffer = pitch_change ? (first_buffer ^ 2'd2) : first_buffer;
    if (raster_start) frame_buffer = start_buffer;
  end

  always_comb begin
    flip_src       = flip_src_free;
    flip_src.base  = buffer_base[flip_buffer_q];
    flip_src.pitch = buffer_pitch[flip_buffer_q];
    frame_src      = frame_src_free;
    if (rollover) begin
      frame_src.base  = buffer_base[frame_buffer];
      frame_src.pitch = buffer_pitch[frame_buffer];
    end
  end

  vgm_cache_window dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .pair_valid                 (pair_valid),
      .pair_ready                 (pair_ready),
      .pair                       (pair),
      .timing_flip_valid          (flip_valid_q),
      .timing_flip_src            (flip_src),
      .timing_flip_taken          (flip_taken),
      .timing_flip_taken_tag      (frame_tag_q),
      .timing_flip_taken_band     (band_q),
      .timing_frame_start         (raster_start),
      .timing_rollover            (rollover),
      .timing_frame_tag           (frame_tag_q + 1'b1),
      .timing_frame_src           (frame_src),
      .prefetch_window_probe_frame(probe_frame),
      .tag_window_num_busy        (num_busy),
      .window_tag_num_claim       (claim),
      .window_tag_claim_num       (claim_num),
      .window_rid_num_base        (num_base),
      .window_rid_num_pitch       (num_pitch),
      .window_tag_newest_valid    (newest_valid),
      .window_tag_newest_num      (newest_num),
      .window_tag_flip_valid      (tag_flip_valid),
      .window_tag_flip_num        (tag_flip_num),
      .win_valid                  (win_valid),
      .win_ready                  (win_ready),
      .win                        (win)
  );

  // ---------------------------------------------------------------------------
  // Number owners
  // ---------------------------------------------------------------------------
  // The buffer a number names is the base and pitch its fills are read from.
  logic [BUFNUM_NUM-1:0][1:0] owner;
  logic [BUFNUM_NUM-1:0]      claimed;
  logic [BUFFERS-1:0]         named;

  always_comb begin
    named = '0;
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      owner[n]   = buffer_of(num_base[n], num_pitch[n]);
      claimed[n] = claim && (claim_num == BUFNUM_W'(n));
      if (owner[n] != NONE) named[owner[n]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Band stream
  // ---------------------------------------------------------------------------
  // The job issue of a flip band withdraws every buffer but the flip's, and a
  // raster start withdraws every buffer but the one it starts with. The
  // renderer may also write a buffer while no buffer at its base is armed,
  // current or read by a run or pair below, so such a buffer counts as
  // withdrawn and written. Buffers 0 and 2 share their memory, so neither is
  // written while the other is in use. Arming a withdrawn buffer starts its
  // next generation in the cycle of the arm, whose buffer the window stage
  // sees a cycle later. A raster start starts the generation of its buffer at
  // once, and so does a rollover whose pitch change names a written buffer.
  logic               running_q;
  logic               first_force_q;
  logic               first_forbid_q;
  logic               arm_seen_q;
  logic [1:0]         arm_last_q;
  logic [BUFFERS-1:0] withdrawn_q;
  logic [BUFFERS-1:0] written_q;
  logic [1:0]         band_buffer;
  logic [BUFFERS-1:0] in_use;
  logic [BUFFERS-1:0] writable;
  logic [BUFFERS-1:0] withdrawn_next;
  logic [BUFFERS-1:0] rearm_next;
  logic [BUFFERS-1:0] rearm_now;
  logic [BUFFERS-1:0] generation_step;
  logic [BUFFERS-1:0] buffer_read;

  assign band_buffer = flip_taken ? flip_buffer_q : current_q;

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      in_use[b] = (flip_valid_q && (flip_buffer_q == 2'(b))) || (current_q == 2'(b)) ||
                  (raster_start && (start_buffer == 2'(b))) || buffer_read[b];
    end
    for (int b = 0; b < BUFFERS; b++) begin
      writable[b] = 1'b1;
      for (int other = 0; other < BUFFERS; other++) begin
        if (in_use[other] && (buffer_base[other] == buffer_base[b])) writable[b] = 1'b0;
      end
    end
  end

  always_comb begin
    withdrawn_next = withdrawn_q | writable;
    rearm_next     = '0;
    rearm_now      = '0;

    if (raster_start) begin
      withdrawn_next               = '1;
      withdrawn_next[start_buffer] = 1'b0;
      rearm_now[start_buffer]      = 1'b1;
    end
    if (flip_taken) begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (2'(b) != flip_buffer_q) withdrawn_next[b] = 1'b1;
      end
    end

    if (pitch_change) begin
      withdrawn_next[frame_buffer] = 1'b0;
      rearm_now[frame_buffer]      = written_q[frame_buffer];
    end

    if (flip_arm && withdrawn_next[arm_buffer]) begin
      withdrawn_next[arm_buffer] = 1'b0;
      rearm_next[arm_buffer]     = 1'b1;
    end

    generation_step = rearm_next | rearm_now;
  end

  // Bands issue in order while the raster runs, a raster start comes only
  // while it is stopped and never with a band, and the flip band issues at the
  // earliest in the cycle after the arming cycle. The frame's last band is its
  // rollover. A flip whose band is the next frame's band 0 (first_flip) is the
  // buffer that the rollover names, and a flip pending from before the
  // rollover takes band 0 only then, unless it is replaced first. A flip armed
  // in the rollover cycle may take band 0 with either buffer named, because
  // the rollover may or may not see that arm.
  always_comb begin
    if (!rst_n) assume (!band_issue && !raster_start && !flip_arm && !pair_valid);
    if (band_issue) assume (running_q);
    if (raster_start) assume (!running_q && !band_issue);
    if (band_flip) assume (band_issue && flip_valid_q);
    if (band_stop) assume (band_issue && band_last);
    if (band_issue && (band_q == BAND_W'(BANDS - 1))) assume (band_last);
    if (first_flip) assume (band_rollover && flip_next && !pitch_change);
    if (band_issue && first_force_q) assume (band_flip);
    if (band_issue && first_forbid_q) assume (!band_flip);
  end

  // A commit at a rollover can change the pitch of the next frame, which
  // moves its bands from buffer 0 to 2 or back. An eye starts at the base last
  // written, which may be the one whose write arms a flip in the start cycle.
  always_comb begin
    if (pitch_change) assume (band_rollover && (first_buffer != 2'd1));
    if (raster_start && arm_seen_q) begin
      assume ((buffer_base[start_buffer] == buffer_base[arm_last_q]) ||
              (flip_arm && (buffer_base[start_buffer] == buffer_base[arm_buffer])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      flip_valid_q   <= 1'b0;
      flip_buffer_q  <= '0;
      current_q      <= '0;
      frame_tag_q    <= '0;
      band_q         <= '0;
      withdrawn_q    <= '1;
      written_q      <= '1;
      first_force_q  <= 1'b0;
      first_forbid_q <= 1'b0;
      arm_seen_q     <= 1'b0;
      arm_last_q     <= '0;
    end else begin
      if (raster_start) running_q <= 1'b1;
      else if (band_stop) running_q <= 1'b0;

      if (flip_arm) begin
        flip_valid_q  <= 1'b1;
        flip_buffer_q <= arm_buffer;
      end else if (flip_taken || raster_start) begin
        flip_valid_q <= 1'b0;
      end

      if (raster_start) current_q <= start_buffer;
      else if (pitch_change) current_q <= frame_buffer;
      else if (flip_taken) current_q <= flip_buffer_q;

      if (band_rollover) begin
        first_force_q  <= first_flip;
        first_forbid_q <= flip_valid_q && !flip_taken && !flip_arm && !first_flip;
      end else if (band_issue || flip_arm || raster_start) begin
        first_force_q  <= 1'b0;
        first_forbid_q <= 1'b0;
      end

      if (flip_arm) begin
        arm_seen_q <= 1'b1;
        arm_last_q <= arm_buffer;
      end

      if (rollover) begin
        frame_tag_q <= frame_tag_q + 1'b1;
        band_q      <= '0;
      end else if (band_issue) begin
        band_q <= band_q + 1'b1;
      end

      withdrawn_q <= withdrawn_next;
      written_q   <= (written_q | writable) & ~generation_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Generations
  // ---------------------------------------------------------------------------
  // fresh[n][b] holds when number n has been claimed in or after the cycle in
  // which buffer b's present generation began, not counting a generation that
  // begins in this cycle. The copy of the cycle before serves an output that
  // lags the arm by a cycle.
  logic [BUFNUM_NUM-1:0][BUFFERS-1:0] fresh_q;
  logic [BUFNUM_NUM-1:0][BUFFERS-1:0] fresh_last_q;
  logic [BUFNUM_NUM-1:0][BUFFERS-1:0] fresh;
  logic [BUFNUM_NUM-1:0][BUFFERS-1:0] fresh_last;

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      for (int b = 0; b < BUFFERS; b++) begin
        fresh[n][b]      = claimed[n] || fresh_q[n][b];
        fresh_last[n][b] = claimed[n] || fresh_last_q[n][b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q      <= '0;
      fresh_last_q <= '0;
    end else begin
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        for (int b = 0; b < BUFFERS; b++) begin
          fresh_q[n][b] <= claimed[n] || (fresh_q[n][b] && !generation_step[b]);
        end
      end
      fresh_last_q <= fresh;
    end
  end

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------
  // A segment is a run of bands of one buffer and frame. Pairs come in band
  // order and may skip bands and segments, and the pairs of a band come at the
  // earliest two cycles after its issue. A pair's line lies in its band, 16
  // lines to a band. mask[n] holds when number n has been claimed since the
  // generation of the segment's bands began.
  localparam int unsigned SEG_W = $clog2(SEGMENTS);

  logic [SEGMENTS-1:0][1:0]             segment_buffer_q;
  logic [SEGMENTS-1:0][FRAME_TAG_W-1:0] segment_tag_q;
  logic [SEGMENTS-1:0][BAND_W-1:0]      segment_low_q;
  logic [SEGMENTS-1:0][BAND_W-1:0]      segment_high_q;
  logic [SEGMENTS-1:0][BUFNUM_NUM-1:0]  segment_mask_q;
  logic [SEGMENTS-1:0]                  segment_rearmed_q;
  logic [SEGMENTS-1:0]                  segment_stale_q;
  logic [SEGMENTS-1:0]                  segment_left_q;
  logic [SEGMENTS-1:0]                  segment_started_q;
  logic [SEGMENTS-1:0]                  segment_flip_q;
  logic [SEGMENTS-1:0]                  segment_used_q;
  logic [SEGMENTS-1:0][1:0]             segment_from_q;
  logic [SEGMENTS-1:0][1:0]             segment_age_q;
  logic [SEG_W-1:0]                     segment_head_q;
  logic [SEG_W:0]                       segment_count_q;
  logic                                 tail_valid_q;
  logic [1:0]                           tail_buffer_q;
  logic [FRAME_TAG_W-1:0]               tail_tag_q;
  logic                                 young_valid_q;
  logic [SEG_W-1:0]                     young_entry_q;
  logic [BAND_W-1:0]                    young_band_q;
  logic                                 segment_push;
  logic                                 segment_retire;
  logic [SEG_W-1:0]                     segment_tail;
  logic [SEG_W-1:0]                     segment_last;
  logic [SEG_W-1:0]                     band_entry;
  logic [SEG_W-1:0]                     pair_entry;
  logic [BAND_W-1:0]                    pair_band;
  logic [BUFFERS-1:0][1:0]              arm_count_q;

  // The oldest run may end with its lines missed, while it is not the newest
  assign segment_retire = run_end && !pair_valid && (segment_count_q >= (SEG_W + 1)'(2));

  assign segment_push = band_issue &&
                        !(tail_valid_q && (tail_buffer_q == band_buffer) && (tail_tag_q == frame_tag_q));
  assign segment_tail = SEG_W'(segment_head_q + SEG_W'(segment_count_q));
  assign segment_last = SEG_W'(segment_tail - 1'b1);
  assign band_entry   = segment_push ? segment_tail : segment_last;
  assign pair_entry   = SEG_W'(segment_head_q + SEG_W'(pair_segment));
  assign pair_band    = pair.tag.line[LINE_W-1:LINE_IN_BAND_W];

  // ---------------------------------------------------------------------------
  // Pairs in the stage
  // ---------------------------------------------------------------------------
  // A pair carries twice its place in arrival order in its x field, which
  // holds even pixel indices, and leaves with the request that carries last.
  localparam int unsigned PAIR_W = $clog2(PAIRS);

  logic [PAIRS-1:0][1:0]            flight_buffer_q;
  logic [PAIRS-1:0][BUFNUM_NUM-1:0] flight_mask_q;
  logic [PAIRS-1:0]                 flight_rearmed_q;
  logic [PAIRS-1:0]                 flight_stale_q;
  logic [PAIRS-1:0]                 flight_left_q;
  logic [PAIRS-1:0]                 flight_started_q;
  logic [PAIR_W-1:0]                flight_head_q;
  logic [PAIR_W:0]                  flight_count_q;
  logic [PAIR_W-1:0]                flight_tail;
  logic                             pair_take;
  logic                             win_take;
  logic                             win_lookup;
  logic                             pair_valid_q;
  logic                             pair_ready_q;
  coord_pair_t                      pair_q;
  logic [1:0]                       pair_segment_q;

  assign flight_tail = PAIR_W'(flight_head_q + PAIR_W'(flight_count_q));

  // Buffers that a run of bands or a pair in the stage still reads
  always_comb begin
    buffer_read = '0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if ((SEG_W + 1)'(SEG_W'(SEG_W'(s) - segment_head_q)) < segment_count_q) begin
        buffer_read[segment_buffer_q[s]] = 1'b1;
      end
    end
    for (int p = 0; p < PAIRS; p++) begin
      if ((PAIR_W + 1)'(PAIR_W'(PAIR_W'(p) - flight_head_q)) < flight_count_q) begin
        buffer_read[flight_buffer_q[p]] = 1'b1;
      end
    end
  end
  assign pair_take   = pair_valid && pair_ready;
  assign win_take    = win_valid && win_ready;

  always_comb begin
    win_lookup = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) win_lookup = win_lookup || (win.chan[c].need != '0);
  end

  // Pair offers follow the segments and hold until taken. A pair belongs to
  // one of the two frames in flight, the one whose bands issue or the one
  // before. That is counted in band rollovers since the run's first band,
  // because the 2-bit frame tag alone lets a pair four rollovers old pass as
  // current. A raster start follows the rollover of a stop, which prepared a
  // frame that never runs, so the start does not count, and pairs of the
  // frame before the stop may still come after it.
  always_comb begin
    if (segment_push) assume (segment_count_q < (SEG_W + 1)'(SEGMENTS));
    if (pair_valid) begin
      assume ((SEG_W + 1)'(pair_segment) < segment_count_q);
      assume ((pair_band >= segment_low_q[pair_entry]) && (pair_band <= segment_high_q[pair_entry]));
      assume (!(young_valid_q && (pair_entry == young_entry_q) && (pair_band == young_band_q)));
      assume (pair.src.base == buffer_base[segment_buffer_q[pair_entry]]);
      assume (pair.src.pitch == buffer_pitch[segment_buffer_q[pair_entry]]);
      assume (pair.tag.frame_tag == segment_tag_q[pair_entry]);
      assume (segment_age_q[pair_entry] <= 2'd1);
      assume (pair.tag.x == LINE_W'({flight_tail, 1'b0}));
      assume (flight_count_q < (PAIR_W + 1)'(PAIRS));
    end
    if (pair_valid_q && !pair_ready_q) begin
      assume (pair_valid && (pair == pair_q) && (pair_segment == pair_segment_q));
    end
  end

  // Every request names a pair in the stage, the oldest one
  always_comb begin
    if (rst_n && win_valid) begin
      assert ((flight_count_q != '0) && (win.meta.tag.x == LINE_W'({flight_head_q, 1'b0})));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_buffer_q  <= '0;
      segment_tag_q     <= '0;
      segment_low_q     <= '0;
      segment_high_q    <= '0;
      segment_mask_q    <= '0;
      segment_rearmed_q <= '0;
      segment_stale_q   <= '0;
      segment_left_q    <= '0;
      segment_started_q <= '0;
      segment_flip_q    <= '0;
      segment_used_q    <= '0;
      segment_from_q    <= '0;
      segment_age_q     <= '0;
      segment_head_q    <= '0;
      segment_count_q   <= '0;
      tail_valid_q      <= 1'b0;
      tail_buffer_q     <= '0;
      tail_tag_q        <= '0;
      young_valid_q     <= 1'b0;
      young_entry_q     <= '0;
      young_band_q      <= '0;
      arm_count_q       <= '0;
      flight_buffer_q   <= '0;
      flight_mask_q     <= '0;
      flight_rearmed_q  <= '0;
      flight_stale_q    <= '0;
      flight_left_q     <= '0;
      flight_started_q  <= '0;
      flight_head_q     <= '0;
      flight_count_q    <= '0;
      pair_valid_q      <= 1'b0;
      pair_ready_q      <= 1'b0;
      pair_q            <= '0;
      pair_segment_q    <= '0;
    end else begin
      pair_valid_q   <= pair_valid;
      pair_ready_q   <= pair_ready;
      pair_q         <= pair;
      pair_segment_q <= pair_segment;

      for (int b = 0; b < BUFFERS; b++) begin
        if (generation_step[b] && (arm_count_q[b] != 2'd3)) arm_count_q[b] <= arm_count_q[b] + 1'b1;
      end

      // segments
      for (int s = 0; s < SEGMENTS; s++) begin
        segment_mask_q[s]    <= segment_mask_q[s] | claimed;
        segment_stale_q[s]   <= segment_stale_q[s] || generation_step[segment_buffer_q[s]];
        segment_left_q[s]    <= segment_left_q[s] || (flip_taken && (flip_buffer_q != segment_buffer_q[s]));
        segment_started_q[s] <= segment_started_q[s] || raster_start;
        if (band_rollover && (segment_age_q[s] != 2'd2)) segment_age_q[s] <= segment_age_q[s] + 1'b1;
      end
      if (pair_take) begin
        segment_used_q[pair_entry] <= 1'b1;
        segment_low_q[pair_entry]  <= pair_band;
      end
      if (band_issue) begin
        young_valid_q              <= 1'b1;
        young_entry_q              <= band_entry;
        young_band_q               <= band_q;
        segment_high_q[band_entry] <= band_q;
      end else begin
        young_valid_q <= 1'b0;
      end
      if (segment_push) begin
        segment_low_q[segment_tail]     <= band_q;
        segment_stale_q[segment_tail]   <= 1'b0;
        segment_left_q[segment_tail]    <= 1'b0;
        segment_started_q[segment_tail] <= 1'b0;
        segment_used_q[segment_tail]    <= 1'b0;
        segment_flip_q[segment_tail]    <= flip_taken && (flip_buffer_q != current_q);
        segment_from_q[segment_tail]    <= current_q;
        segment_age_q[segment_tail]     <= 2'(band_rollover);
        segment_buffer_q[segment_tail]  <= band_buffer;
        segment_tag_q[segment_tail]     <= frame_tag_q;
        segment_rearmed_q[segment_tail] <= arm_count_q[band_buffer] >= 2'd2;
        for (int n = 0; n < BUFNUM_NUM; n++) begin
          segment_mask_q[segment_tail][n] <= fresh[n][band_buffer];
        end
        tail_valid_q  <= 1'b1;
        tail_buffer_q <= band_buffer;
        tail_tag_q    <= frame_tag_q;
      end
      segment_head_q  <= SEG_W'(segment_head_q + (pair_take ? SEG_W'(pair_segment) : '0) + SEG_W'(segment_retire));
      segment_count_q <= segment_count_q - (pair_take ? (SEG_W + 1)'(pair_segment) : '0) -
                         (SEG_W + 1)'(segment_retire) +
                         (SEG_W + 1)'(segment_push);

      // pairs
      for (int p = 0; p < PAIRS; p++) begin
        flight_mask_q[p]    <= flight_mask_q[p] | claimed;
        flight_left_q[p]    <= flight_left_q[p] || (flip_taken && (flip_buffer_q != flight_buffer_q[p]));
        flight_started_q[p] <= flight_started_q[p] || raster_start;
      end
      if (pair_take) begin
        flight_buffer_q[flight_tail]  <= segment_buffer_q[pair_entry];
        flight_mask_q[flight_tail]    <= segment_mask_q[pair_entry] | claimed;
        flight_rearmed_q[flight_tail] <= segment_rearmed_q[pair_entry];
        flight_stale_q[flight_tail]   <= segment_stale_q[pair_entry] ||
                                         generation_step[segment_buffer_q[pair_entry]];
        flight_left_q[flight_tail]    <= segment_left_q[pair_entry] ||
                                         (flip_taken && (flip_buffer_q != segment_buffer_q[pair_entry]));
        flight_started_q[flight_tail] <= segment_started_q[pair_entry] || raster_start;
      end
      if (win_take && win.meta.last) flight_head_q <= PAIR_W'(flight_head_q + 1'b1);
      flight_count_q <= flight_count_q + (PAIR_W + 1)'(pair_take) -
                        (PAIR_W + 1)'(win_take && win.meta.last);
    end
  end

  // ---------------------------------------------------------------------------
  // Tag stage
  // ---------------------------------------------------------------------------
  // A number can be busy only once it has been sent since its last claim, on
  // a request or as a number the probes look up under.
  logic [BUFNUM_NUM-1:0]                  sent_q;
  logic [BUFNUM_NUM-1:0]                  sent;
  logic [BUFNUM_NUM-1:0]                  waiting_q;
  logic [BUFNUM_NUM-1:0]                  claimed_last_q;
  logic [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] num_base_q;
  logic [BUFNUM_NUM-1:0][    PITCH_W-1:0] num_pitch_q;
  logic                                   steady_q;

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      sent[n] = (win_take && (win.num == BUFNUM_W'(n))) ||
                (tag_flip_valid && (tag_flip_num == BUFNUM_W'(n))) ||
                (newest_valid && (newest_num == BUFNUM_W'(n)));
    end
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      if (num_busy[n]) assume (sent_q[n]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q         <= '0;
      waiting_q      <= '0;
      claimed_last_q <= '0;
      num_base_q     <= '0;
      num_pitch_q    <= '0;
      steady_q       <= 1'b0;
    end else begin
      sent_q         <= sent | (sent_q & ~claimed);
      claimed_last_q <= claimed;
      num_base_q     <= num_base;
      num_pitch_q    <= num_pitch;
      steady_q       <= 1'b1;
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        waiting_q[n] <= win_valid && !win_ready && (win.num == BUFNUM_W'(n));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Armed flip history
  // ---------------------------------------------------------------------------
  logic       flip_valid_last_q;
  logic [1:0] flip_buffer_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_valid_last_q  <= 1'b0;
      flip_buffer_last_q <= '0;
    end else begin
      flip_valid_last_q  <= flip_valid_q;
      flip_buffer_last_q <= flip_buffer_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic flip_now_good;
  logic flip_last_good;

  assign flip_now_good  = flip_valid_q && (owner[tag_flip_num] == flip_buffer_q) &&
                          fresh[tag_flip_num][flip_buffer_q];
  assign flip_last_good = flip_valid_last_q && (owner[tag_flip_num] == flip_buffer_last_q) &&
                          fresh_last[tag_flip_num][flip_buffer_last_q];

  always_comb begin
    if (rst_n) begin
      // flip probes look up under a number claimed for the armed buffer in its
      // present generation, allowing the output a cycle behind the arm
      if (tag_flip_valid) assert (flip_now_good || flip_last_good);

      // a request looks up under a number of its own buffer, claimed in the
      // generation of its band or later
      if (win_take && win_lookup) begin
        assert (owner[win.num] == flight_buffer_q[flight_head_q]);
        assert (flight_mask_q[flight_head_q][win.num] || claimed[win.num]);
      end

      // no claim of a number still in the tag stage or on a waiting request
      if (claim) begin
        assert (!num_busy[claim_num]);
        assert (!(waiting_q[claim_num] && win_valid && (win.num == claim_num)));
      end

      // a number names another buffer only through a claim
      if (steady_q) begin
        for (int n = 0; n < BUFNUM_NUM; n++) begin
          if ((num_base[n] != num_base_q[n]) || (num_pitch[n] != num_pitch_q[n])) begin
            assert (claimed[n] || claimed_last_q[n]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  // A buffer that holds a number, left by a flip band and armed again before
  // that band's first pair, is the case the flip number rule guards. Armed
  // again in the flip band's own issue cycle, it is the buffer that band
  // withdraws.
  logic [BUFFERS-1:0] rearm_early_q;
  logic [BUFFERS-1:0] rearm_issue_q;
  logic [BUFFERS-1:0] left_open;
  logic               issue_rearm;
  logic               pair_beside_new;
  logic [1:0]         head_buffer;
  logic [SEG_W-1:0]   segment_offset;

  // Each of the following marks a buffer's present generation by the way it
  // began: armed again 1 to 4 cycles after its flip was replaced, after a pair
  // from before a raster start was taken, after an older pair of a withdrawn
  // buffer claimed a number for it, or after a flip band withdrew it while a
  // rollover's take of it waited behind pairs.
  logic [BUFFERS-1:0][2:0] replace_age_q;
  logic [BUFFERS-1:0]      rearm_replaced_q;
  logic [BUFFERS-1:0]      start_pair_q;
  logic [BUFFERS-1:0]      rearm_start_pair_q;
  logic                    old_take;
  logic                    old_take_q;
  logic [1:0]              old_buffer_q;
  logic                    old_claim_q;
  logic [BUFNUM_W-1:0]     old_claim_num_q;
  logic [1:0]              old_claim_buffer_q;
  logic [BUFFERS-1:0]      old_claimed_q;
  logic [BUFFERS-1:0]      rearm_old_claim_q;
  logic                    take_wait_q;
  logic [1:0]              take_buffer_q;
  logic [BUFFERS-1:0]      take_left_q;
  logic [BUFFERS-1:0]      rearm_take_left_q;

  assign old_take = pair_take && segment_left_q[pair_entry] && !segment_started_q[pair_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_age_q      <= '0;
      rearm_replaced_q   <= '0;
      start_pair_q       <= '0;
      rearm_start_pair_q <= '0;
      old_take_q         <= 1'b0;
      old_buffer_q       <= '0;
      old_claim_q        <= 1'b0;
      old_claim_num_q    <= '0;
      old_claim_buffer_q <= '0;
      old_claimed_q      <= '0;
      rearm_old_claim_q  <= '0;
      take_wait_q        <= 1'b0;
      take_buffer_q      <= '0;
      take_left_q        <= '0;
      rearm_take_left_q  <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (flip_arm && flip_valid_q && !flip_taken && !raster_start && (flip_buffer_q == 2'(b)) &&
            (arm_buffer != 2'(b))) begin
          replace_age_q[b] <= 3'd1;
        end else if ((replace_age_q[b] != 3'd0) && (replace_age_q[b] != 3'd7)) begin
          replace_age_q[b] <= replace_age_q[b] + 1'b1;
        end
        if (raster_start) start_pair_q[b] <= 1'b0;
        if (pair_take && (segment_started_q[pair_entry] || raster_start) &&
            (segment_buffer_q[pair_entry] == 2'(b))) begin
          start_pair_q[b] <= 1'b1;
        end
        if (generation_step[b]) begin
          rearm_replaced_q[b]   <= rearm_next[b] && named[b] && (replace_age_q[b] != 3'd0) &&
                                   (replace_age_q[b] <= 3'd4);
          rearm_start_pair_q[b] <= rearm_next[b] && start_pair_q[b] && !raster_start;
          rearm_old_claim_q[b]  <= rearm_next[b] && old_claimed_q[b];
          rearm_take_left_q[b]  <= rearm_next[b] && take_left_q[b];
        end
      end

      // older pair and the claim in its cycle or the next
      old_take_q   <= old_take;
      old_buffer_q <= segment_buffer_q[pair_entry];
      old_claim_q  <= claim && (old_take || old_take_q);
      if (claim) begin
        old_claim_num_q    <= claim_num;
        old_claim_buffer_q <= old_take ? segment_buffer_q[pair_entry] : old_buffer_q;
      end
      if (old_claim_q && (owner[old_claim_num_q] == old_claim_buffer_q)) begin
        old_claimed_q[old_claim_buffer_q] <= 1'b1;
      end

      // rollover take delayed by a pair loaded in every cycle
      if (rollover) begin
        take_wait_q   <= pair_take;
        take_buffer_q <= frame_buffer;
      end else begin
        take_wait_q <= take_wait_q && pair_take;
      end
      if (flip_taken && take_wait_q && pair_take && (flip_buffer_q != take_buffer_q)) begin
        take_left_q[take_buffer_q] <= 1'b1;
      end
    end
  end

  assign issue_rearm = flip_taken && (flip_buffer_q != current_q) && flip_arm &&
                       (arm_buffer == current_q) && named[current_q];
  assign head_buffer = flight_buffer_q[flight_head_q];

  always_comb begin
    left_open = '0;
    for (int s = 0; s < SEGMENTS; s++) begin
      segment_offset = SEG_W'(s) - segment_head_q;
      if (({1'b0, segment_offset} < segment_count_q) && segment_flip_q[s] && !segment_used_q[s]) begin
        left_open[segment_from_q[s]] = 1'b1;
      end
    end
    pair_beside_new = 1'b0;
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      if ((BUFNUM_W'(n) != win.num) && (owner[n] == head_buffer) && fresh[n][head_buffer]) begin
        pair_beside_new = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_early_q <= '0;
      rearm_issue_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (rearm_next[b]) rearm_early_q[b] <= left_open[b] && named[b];
        if (generation_step[b]) rearm_issue_q[b] <= issue_rearm && (2'(b) == current_q);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_rearm_early : cover (tag_flip_valid && flip_valid_q && rearm_early_q[flip_buffer_q] &&
                             (owner[tag_flip_num] == flip_buffer_q));
      c_rearmed_flip : cover (tag_flip_valid && flip_valid_q && (owner[tag_flip_num] == flip_buffer_q) &&
                              (arm_count_q[flip_buffer_q] >= 2'd2));
      c_rearmed_pair : cover (win_take && win_lookup && flight_rearmed_q[flight_head_q]);
      c_old_pair : cover (win_take && win_lookup && flight_stale_q[flight_head_q]);
      c_old_pair_beside_new : cover (win_take && win_lookup && flight_left_q[flight_head_q] &&
                                     !flight_started_q[flight_head_q] &&
                                     flight_stale_q[flight_head_q] && (owner[win.num] == head_buffer) &&
                                     !fresh[win.num][head_buffer] && pair_beside_new);
      c_rearm_in_issue : cover (tag_flip_valid && flip_valid_q && rearm_issue_q[flip_buffer_q] &&
                                (owner[tag_flip_num] == flip_buffer_q));
      c_rearm_replaced : cover (tag_flip_valid && flip_valid_q && rearm_replaced_q[flip_buffer_q] &&
                                (owner[tag_flip_num] == flip_buffer_q));
      c_rearm_start_pair : cover (tag_flip_valid && flip_valid_q && rearm_start_pair_q[flip_buffer_q] &&
                                  (owner[tag_flip_num] == flip_buffer_q));
      c_rearm_old_claim : cover (tag_flip_valid && flip_valid_q && rearm_old_claim_q[flip_buffer_q] &&
                                 (owner[tag_flip_num] == flip_buffer_q));
      c_rearm_take_left : cover (tag_flip_valid && flip_valid_q && rearm_take_left_q[flip_buffer_q] &&
                                 (owner[tag_flip_num] == flip_buffer_q));
      c_claim_beside_busy : cover (claim && (num_busy != '0));
      c_recycle : cover (claim && sent_q[claim_num] && (owner[claim_num] != NONE));
    end
  end

endmodule
