// =============================================================================
// vgm_cache_window_twin.sv : random timing, pairs and tag stage for vgm_cache_window
// =============================================================================
module vgm_cache_window_twin
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  localparam int unsigned BUFFERS = 3;
  localparam int unsigned RUNS    = 4;
  localparam int unsigned RUN_W   = 2;
  localparam int unsigned BANDS   = 255;

  // Buffers 0 and 2 share a base and differ in pitch
  localparam logic [BUFFERS-1:0][LINE_ADDR_W-1:0] BUFFER_BASE = {
    LINE_ADDR_W'(34'h3_0000_0040), LINE_ADDR_W'(34'h0_1234_5678), LINE_ADDR_W'(34'h3_0000_0040)
  };
  localparam logic [BUFFERS-1:0][PITCH_W-1:0] BUFFER_PITCH = {
    PITCH_W'(16'd80), PITCH_W'(16'd64), PITCH_W'(16'd64)
  };

  function automatic logic [1:0] buffer_pick(input logic [7:0] dice);
    return 2'(dice % 8'(BUFFERS));
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                          offer_valid_q;
  logic                          pair_ready;
  coord_pair_t                   offer_q;
  logic                          flip_valid_q;
  logic        [            1:0] flip_buffer_q;
  logic        [            1:0] current_q;
  logic        [FRAME_TAG_W-1:0] frame_tag_q;
  logic        [     BAND_W-1:0] band_q;
  logic                          band_issue;
  logic                          band_last;
  logic                          band_flip;
  logic                          band_stop;
  logic                          raster_start;
  logic        [            1:0] start_buffer;
  logic                          flip_arm;
  logic        [            1:0] arm_buffer;
  logic                          rollover;
  logic                          flip_taken;
  src_desc_t                     flip_src;
  src_desc_t                     frame_src;
  logic        [FRAME_TAG_W-1:0] probe_frame;
  logic        [ BUFNUM_NUM-1:0] num_busy;
  logic                          claim;
  logic        [   BUFNUM_W-1:0] claim_num;
  logic                          newest_valid;
  logic        [   BUFNUM_W-1:0] newest_num;
  logic                          tag_flip_valid;
  logic        [   BUFNUM_W-1:0] tag_flip_num;
  logic                          win_valid;
  logic                          win_ready;
  win_req_t                      win;
  logic        [          127:0] dice_q;

  assign rollover   = raster_start || (band_issue && band_last);
  assign flip_taken = band_issue && band_flip;

  vgm_cache_window dut (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .pair_valid                 (offer_valid_q),
    .pair_ready                 (pair_ready),
    .pair                       (offer_q),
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
    .window_rid_num_base        (),
    .window_rid_num_pitch       (),
    .window_tag_newest_valid    (newest_valid),
    .window_tag_newest_num      (newest_num),
    .window_tag_flip_valid      (tag_flip_valid),
    .window_tag_flip_num        (tag_flip_num),
    .win_valid                  (win_valid),
    .win_ready                  (win_ready),
    .win                        (win)
  );

  always_ff @(posedge clk) dice_q <= {$urandom, $urandom, $urandom, $urandom};

  // ---------------------------------------------------------------------------
  // Rates
  // ---------------------------------------------------------------------------
  // The rates change every 1,024 cycles, so that pairs run both far behind
  // their bands and close behind them, and numbers are sometimes scarce.
  logic [9:0] phase_q;
  logic [1:0] band_rate_q;
  logic [1:0] pair_rate_q;
  logic       win_slow_q;
  logic       busy_heavy_q;
  logic       flip_eager_q;
  logic       short_frames_q;
  logic       band_chance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= '0;
      band_rate_q    <= 2'd2;
      pair_rate_q    <= 2'd1;
      win_slow_q     <= 1'b0;
      busy_heavy_q   <= 1'b0;
      flip_eager_q   <= 1'b1;
      short_frames_q <= 1'b0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == '1) begin
        band_rate_q    <= 2'($urandom);
        pair_rate_q    <= 2'($urandom_range(2, 0));
        win_slow_q     <= $urandom_range(3, 0) == 0;
        busy_heavy_q   <= 1'($urandom);
        flip_eager_q   <= 1'($urandom);
        short_frames_q <= $urandom_range(3, 0) == 0;
      end
    end
  end

  // One band in 2, 4, 8 or 16 cycles
  assign band_chance = (dice_q[3:0] & ((4'd2 << band_rate_q) - 1'b1)) == '0;

  // ---------------------------------------------------------------------------
  // Timing unit
  // ---------------------------------------------------------------------------
  // Bands issue in order while the raster runs, and a frame ends at a last
  // band, which is its rollover. A raster start comes only while the raster
  // is stopped. The flip band issues at the earliest in the cycle after the
  // arm and takes the armed buffer, and a flip armed in the issue cycle stays
  // up with the new buffer. Arms come in bursts and around raster starts, so
  // that a flip is often replaced and armed again a cycle later.
  logic       running_q;
  logic       arm_burst_q;
  logic [1:0] start_recent_q;
  logic       band_flip_want;
  logic [1:0] band_buffer;
  logic       roll_blocked;
  logic       run_blocked;
  logic       tail_match;

  always_comb begin
    band_flip_want = flip_valid_q && (dice_q[6] || (flip_eager_q && dice_q[5]));
    band_buffer    = band_flip_want ? flip_buffer_q : current_q;
    band_last      = (dice_q[9:7] == '0) || (short_frames_q && dice_q[4]) ||
                     (band_q == BAND_W'(BANDS - 1));
    band_issue     = rst_n && running_q && band_chance && !(band_last && roll_blocked) &&
                     !(run_blocked && !tail_match);
    band_flip      = band_issue && band_flip_want;
    band_stop      = band_issue && band_last && (dice_q[11:10] == '0);
    raster_start   = rst_n && !running_q && (dice_q[15:12] == '0) && !roll_blocked;
    start_buffer   = buffer_pick(dice_q[23:16]);
    flip_arm       = rst_n && ((dice_q[28:24] == '0) || (arm_burst_q && (dice_q[30:29] == '0)) ||
                               ((raster_start || (start_recent_q != '0)) && dice_q[40]));
    arm_buffer     = buffer_pick(dice_q[39:32]);
  end

  // Base and pitch name a buffer, the other fields are free
  always_comb begin
    flip_src               = '0;
    flip_src.base          = BUFFER_BASE[flip_buffer_q];
    flip_src.pitch         = BUFFER_PITCH[flip_buffer_q];
    flip_src.width         = LINE_W'(dice_q[75:64]);
    flip_src.height        = LINE_W'(dice_q[87:76]);
    flip_src.border_mode   = dice_q[88];
    flip_src.border_color  = RGB_W'(dice_q[127:98]);
    frame_src              = '0;
    frame_src.base         = LINE_ADDR_W'({dice_q[127:113], dice_q[63:44]});
    frame_src.pitch        = PITCH_W'(dice_q[79:64]);
    frame_src.width        = LINE_W'(dice_q[100:89]);
    frame_src.height       = LINE_W'(dice_q[112:101]);
    frame_src.border_mode  = dice_q[41];
    frame_src.border_color = RGB_W'(dice_q[97:68]);
    if (raster_start) begin
      frame_src.base  = BUFFER_BASE[start_buffer];
      frame_src.pitch = BUFFER_PITCH[start_buffer];
    end else if (band_issue && band_last) begin
      frame_src.base  = BUFFER_BASE[band_buffer];
      frame_src.pitch = BUFFER_PITCH[band_buffer];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      arm_burst_q    <= 1'b0;
      start_recent_q <= '0;
      flip_valid_q   <= 1'b0;
      flip_buffer_q  <= '0;
      current_q      <= '0;
      frame_tag_q    <= '0;
      band_q         <= '0;
    end else begin
      if (raster_start) running_q <= 1'b1;
      else if (band_stop) running_q <= 1'b0;

      if (flip_arm) arm_burst_q <= 1'b1;
      else if (dice_q[31]) arm_burst_q <= 1'b0;
      if (raster_start) start_recent_q <= 2'd2;
      else if (start_recent_q != '0) start_recent_q <= start_recent_q - 1'b1;

      if (flip_arm) begin
        flip_valid_q  <= 1'b1;
        flip_buffer_q <= arm_buffer;
      end else if (flip_taken || raster_start) begin
        flip_valid_q <= 1'b0;
      end

      if (raster_start) current_q <= start_buffer;
      else if (flip_taken) current_q <= flip_buffer_q;

      if (rollover) begin
        frame_tag_q <= frame_tag_q + 1'b1;
        band_q      <= '0;
      end else if (band_issue) begin
        band_q <= band_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Runs of bands
  // ---------------------------------------------------------------------------
  // A run holds the bands of one buffer and frame from which pairs may still
  // come, from the band of the last pair taken to the last band issued before
  // this cycle. Its age counts the rollovers since it was opened, and a run
  // two frames old is dropped. At most four runs wait. A band that opens a
  // fifth drops the oldest, as if the next pairs skipped it, unless the
  // waiting pair belongs to that run.
  logic [  RUNS-1:0][            1:0] run_buffer_q;
  logic [  RUNS-1:0][FRAME_TAG_W-1:0] run_tag_q;
  logic [  RUNS-1:0][     BAND_W-1:0] run_low_q;
  logic [  RUNS-1:0][     BAND_W-1:0] run_high_q;
  logic [  RUNS-1:0][            1:0] run_age_q;
  logic [ RUN_W-1:0]                  run_head_q;
  logic [   RUN_W:0]                  run_count_q;
  logic [ RUN_W-1:0]                  run_last;
  logic [ RUN_W-1:0]                  offer_run_q;
  logic [BAND_W-1:0]                  offer_band_q;

  assign run_last    = RUN_W'(run_head_q + RUN_W'(run_count_q) - 1'b1);
  assign tail_match  = (run_count_q != '0) && (run_buffer_q[run_last] == band_buffer) &&
                       (run_tag_q[run_last] == frame_tag_q);
  assign run_blocked = (run_count_q == (RUN_W + 1)'(RUNS)) && offer_valid_q &&
                       (offer_run_q == run_head_q);

  // A waiting pair of the frame before would be left two frames behind
  assign roll_blocked = offer_valid_q && !pair_ready && (run_age_q[offer_run_q] != '0);

  // ---------------------------------------------------------------------------
  // Pair offers
  // ---------------------------------------------------------------------------
  // A pair comes from a run, mostly the oldest, at or after the band of the
  // last pair taken, so pairs keep band order. An offer holds until it is
  // taken. Coordinates, channel flags and the size and border fields are
  // free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_buffer_q  <= '0;
      run_tag_q     <= '0;
      run_low_q     <= '0;
      run_high_q    <= '0;
      run_age_q     <= '0;
      run_head_q    <= '0;
      run_count_q   <= '0;
      offer_valid_q <= 1'b0;
      offer_run_q   <= '0;
      offer_band_q  <= '0;
      offer_q       <= '0;
    end else begin
      logic        [  RUNS-1:0][            1:0] buffer;
      logic        [  RUNS-1:0][FRAME_TAG_W-1:0] tag;
      logic        [  RUNS-1:0][     BAND_W-1:0] low;
      logic        [  RUNS-1:0][     BAND_W-1:0] high;
      logic        [  RUNS-1:0][            1:0] age;
      logic        [ RUN_W-1:0]                  head;
      logic        [   RUN_W:0]                  count;
      logic                                      waiting;
      logic                                      extend;
      logic        [ RUN_W-1:0]                  last;
      logic        [ RUN_W-1:0]                  run;
      logic        [BAND_W-1:0]                  band;
      coord_pair_t                               pair;

      buffer  = run_buffer_q;
      tag     = run_tag_q;
      low     = run_low_q;
      high    = run_high_q;
      age     = run_age_q;
      head    = run_head_q;
      count   = run_count_q;
      waiting = offer_valid_q && !pair_ready;

      // taken pair, which ends every earlier run
      if (offer_valid_q && pair_ready) begin
        count          = count - (RUN_W + 1)'(RUN_W'(offer_run_q - head));
        head           = offer_run_q;
        low[head]      = offer_band_q;
        offer_valid_q <= 1'b0;
      end

      // ages, and runs two frames old
      for (int r = 0; r < RUNS; r++) begin
        if (rollover && (age[r] != 2'd2)) age[r] = age[r] + 1'b1;
      end
      for (int r = 0; r < RUNS; r++) begin
        if ((count != '0) && (age[head] == 2'd2)) begin
          head  = head + 1'b1;
          count = count - 1'b1;
        end
      end

      // room for a new run
      last   = RUN_W'(head + RUN_W'(count) - 1'b1);
      extend = (count != '0) && (buffer[last] == band_buffer) && (tag[last] == frame_tag_q);
      if (band_issue && !extend && (count == (RUN_W + 1)'(RUNS))) begin
        head  = head + 1'b1;
        count = count - 1'b1;
      end

      // next offer, from the bands issued before this cycle
      if (!waiting && (count != '0) && ($urandom_range(3, 0) < 4 - 32'(pair_rate_q))) begin
        run = head;
        if ($urandom_range(3, 0) == 0) run = RUN_W'(head + RUN_W'($urandom_range(32'(count) - 1, 0)));
        band = low[run];
        case ($urandom_range(7, 0))
          0:       band = high[run];
          1, 2:    band = low[run] + BAND_W'($urandom_range(32'(high[run] - low[run]), 0));
          3:       if (band != high[run]) band = band + 1'b1;
          default: ;
        endcase

        pair                  = '0;
        pair.tag.line         = {band, LINE_IN_BAND_W'($urandom)};
        pair.tag.x            = LINE_W'($urandom);
        pair.tag.epoch        = EPOCH_TAG_W'($urandom);
        pair.tag.frame_tag    = tag[run];
        pair.tag.last_in_line = $urandom_range(7, 0) == 0;
        pair.src.base         = BUFFER_BASE[buffer[run]];
        pair.src.pitch        = BUFFER_PITCH[buffer[run]];
        pair.src.width        = LINE_W'($urandom_range(64, 8));
        pair.src.height       = LINE_W'($urandom_range(64, 8));
        pair.src.border_mode  = 1'($urandom);
        pair.src.border_color = RGB_W'($urandom);
        pair.chan_valid       = FOOTPRINTS'($urandom);
        for (int f = 0; f < FOOTPRINTS; f++) begin
          pair.coord[f].u = COORD_W'(($urandom_range(80, 0) - 8) * 256 + $urandom_range(255, 0));
          pair.coord[f].v = COORD_W'(($urandom_range(80, 0) - 8) * 256 + $urandom_range(255, 0));
        end

        offer_valid_q <= 1'b1;
        offer_run_q   <= run;
        offer_band_q  <= band;
        offer_q       <= pair;
      end

      // band issued in this cycle
      if (band_issue) begin
        if (extend) begin
          high[last] = band_q;
        end else begin
          last         = RUN_W'(head + RUN_W'(count));
          buffer[last] = band_buffer;
          tag[last]    = frame_tag_q;
          low[last]    = band_q;
          high[last]   = band_q;
          age[last]    = 2'(rollover);
          count        = count + 1'b1;
        end
      end

      run_buffer_q <= buffer;
      run_tag_q    <= tag;
      run_low_q    <= low;
      run_high_q   <= high;
      run_age_q    <= age;
      run_head_q   <= head;
      run_count_q  <= count;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag stage
  // ---------------------------------------------------------------------------
  // A number is raised busy only once it has been sent since its last claim,
  // on a request or as the flip or lookahead number. Probes name the frame in
  // flight, the one before or any other.
  logic [BUFNUM_NUM-1:0] sent_q;
  logic [BUFNUM_NUM-1:0] sent;
  logic [BUFNUM_NUM-1:0] claimed;
  logic [BUFNUM_NUM-1:0] hold_q;

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      claimed[n] = claim && (claim_num == BUFNUM_W'(n));
      sent[n]    = (win_valid && win_ready && (win.num == BUFNUM_W'(n))) ||
                   (tag_flip_valid && (tag_flip_num == BUFNUM_W'(n))) ||
                   (newest_valid && (newest_num == BUFNUM_W'(n)));
    end
    num_busy  = sent_q & hold_q;
    win_ready = win_slow_q ? (dice_q[43:42] == '0) : (dice_q[43:42] != '0);
    case (dice_q[45:44])
      2'd0:    probe_frame = frame_tag_q - 1'b1;
      2'd1:    probe_frame = dice_q[47:46];
      default: probe_frame = frame_tag_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      hold_q <= '0;
    end else begin
      sent_q <= sent | (sent_q & ~claimed);
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        if (hold_q[n]) hold_q[n] <= $urandom_range(busy_heavy_q ? 15 : 3, 0) != 0;
        else hold_q[n] <= $urandom_range(busy_heavy_q ? 1 : 15, 0) == 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Withdrawn buffers
  // ---------------------------------------------------------------------------
  // A buffer is withdrawn at a flip band to another buffer, at a raster start
  // with another buffer, and once it is neither armed, current nor read by a
  // run or the pair in the stage. Arming a withdrawn buffer is a re-arm.
  logic [BUFFERS-1:0] withdrawn_q;
  logic [BUFFERS-1:0] withdrawn_next;
  logic [BUFFERS-1:0] buffer_read;
  logic               stage_valid_q;
  logic [        1:0] stage_buffer_q;
  logic               rearm;

  always_comb begin
    buffer_read = '0;
    for (int r = 0; r < RUNS; r++) begin
      if ((RUN_W + 1)'(RUN_W'(RUN_W'(r) - run_head_q)) < run_count_q) buffer_read[run_buffer_q[r]] = 1'b1;
    end
    if (stage_valid_q) buffer_read[stage_buffer_q] = 1'b1;

    withdrawn_next = withdrawn_q;
    if (raster_start) begin
      withdrawn_next               = '1;
      withdrawn_next[start_buffer] = 1'b0;
    end
    if (flip_taken) begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (2'(b) != flip_buffer_q) withdrawn_next[b] = 1'b1;
      end
    end
    for (int b = 0; b < BUFFERS; b++) begin
      if (!(flip_valid_q && (flip_buffer_q == 2'(b))) && (current_q != 2'(b)) &&
          !(raster_start && (start_buffer == 2'(b))) && !buffer_read[b]) begin
        withdrawn_next[b] = 1'b1;
      end
    end
    rearm = flip_arm && withdrawn_next[arm_buffer];
    if (rearm) withdrawn_next[arm_buffer] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdrawn_q    <= '1;
      stage_valid_q  <= 1'b0;
      stage_buffer_q <= '0;
    end else begin
      withdrawn_q <= withdrawn_next;
      if (offer_valid_q && pair_ready) begin
        stage_valid_q  <= 1'b1;
        stage_buffer_q <= run_buffer_q[offer_run_q];
      end else if (win_valid && win_ready && win.meta.last) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------
  int unsigned pair_count;
  int unsigned start_pair_count;
  int unsigned flip_count;
  int unsigned rearm_count;
  int unsigned start_count;
  int unsigned old_claim_count;
  int unsigned withdrawn_hit_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count          <= 0;
      start_pair_count    <= 0;
      flip_count          <= 0;
      rearm_count         <= 0;
      start_count         <= 0;
      old_claim_count     <= 0;
      withdrawn_hit_count <= 0;
    end else begin
      pair_count          <= pair_count + 32'(offer_valid_q && pair_ready);
      start_pair_count    <= start_pair_count + 32'(offer_valid_q && pair_ready && raster_start);
      flip_count          <= flip_count + 32'(flip_taken);
      rearm_count         <= rearm_count + 32'(rearm);
      start_count         <= start_count + 32'(raster_start);
      old_claim_count     <= old_claim_count + 32'(dut.pair_claim && dut.pair_behind);
      withdrawn_hit_count <= withdrawn_hit_count +
                             32'(dut.s_load && dut.num_hit && dut.num_withdrawn_q[dut.num_pick]);
    end
  end

  // A run that misses one of these cases cannot catch a fault in it
  final begin
    $display(
        "twin: %0d pairs (%0d in a raster start cycle), %0d flip bands, %0d re-arms, %0d raster starts, %0d old-pair claims, %0d withdrawn hits",
        pair_count,
        start_pair_count,
        flip_count,
        rearm_count,
        start_count,
        old_claim_count,
        withdrawn_hit_count
    );
    if ((pair_count == 0) || (start_pair_count == 0) || (flip_count == 0) || (rearm_count == 0) ||
        (start_count == 0) || (old_claim_count == 0) || (withdrawn_hit_count == 0)) begin
      $error("twin: an activity count is zero");
    end
  end

endmodule
