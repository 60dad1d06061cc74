// =============================================================================
// vgm_timing.sv : per-eye raster timing and band job scheduler
// =============================================================================
module vgm_timing
  import vgm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  eye_cfg_t                       regs_timing_cfg,
    input  logic                           regs_timing_flip_arm,
    output logic         [     BAND_W-1:0] timing_regs_flip_band,
    output logic                           timing_regs_flip_pending,
    output logic                           timing_regs_flip_replaced,
    output logic                           timing_flip_valid,
    output logic         [     BAND_W-1:0] timing_flip_band,
    output src_desc_t                      timing_flip_src,
    output logic                           timing_job_valid,
    output band_job_t                      timing_job,
    output logic         [     BAND_W-1:0] timing_next_band,
    output logic         [     BAND_W-1:0] timing_num_bands,
    output logic                           timing_rollover,
    output frame_cfg_t                     timing_frame_cfg,
    output logic                           timing_frame_start,
    output src_desc_t                      timing_frame_src,
    output logic                           timing_slot_valid,
    output encode_slot_t                   timing_slot,
    output logic                           timing_vblank_start,
    output logic         [FRAME_TAG_W-1:0] timing_vblank_tag,
    input  logic                           coord_timing_line_valid,
    input  logic         [     LINE_W-1:0] coord_timing_line,
    output logic         [    SLACK_W-1:0] timing_axi_slack
);

  localparam int unsigned COUNT_W = 28;
  localparam int unsigned BLANK_W = 2 * LINE_W;
  localparam int unsigned INTERVAL_W = LINE_W + 4;
  localparam int unsigned CANDIDATES = 7;

  // Frame configuration taken at a rollover
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [EPOCH_TAG_W-1:0] epoch;
    logic                   bpp10;
    logic                   border_mode;
    logic [LINE_W-1:0]      h_total;
    logic [LINE_W-1:0]      v_total;
    logic [LINE_W-1:0]      h_active;
    logic [LINE_W-1:0]      v_active;
    logic [15:0]            job_lead;
    logic [23:0]            flip_lead;
    logic [LINE_W-1:0]      src_width;
    logic [LINE_W-1:0]      src_height;
    logic [15:0]            src_pitch;
    logic [RGB_W-1:0]       border_color;
    logic [31:0]            w_min;
  } frame_copy_t;

  // Raster configuration in use
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [EPOCH_TAG_W-1:0] epoch;
    logic                   bpp10;
    logic [LINE_W-1:0]      h_total;
    logic [LINE_W-1:0]      v_total;
    logic [LINE_W-1:0]      h_active;
    logic [LINE_W-1:0]      v_active;
  } raster_copy_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                                        run_q;
  logic                                        start_now;
  logic                                        stop_q;
  logic         [     LINE_W-1:0]              h_q;
  logic         [     LINE_W-1:0]              v_q;
  raster_copy_t                                raster_q;
  raster_copy_t                                raster_frame;
  logic                                        raster_hold;
  raster_copy_t                                raster_held_q;
  logic                                        raster_held_valid_q;
  raster_copy_t                                raster_next;
  frame_copy_t                                 frame_q;
  frame_copy_t                                 frame_sampled;
  logic         [     LINE_W-1:0]              cfg_v_total;
  logic                                        line_end;
  logic                                        frame_end;
  logic                                        slot_now;
  logic                                        vblank_now;
  logic                                        rollover_now;
  logic                                        rollover_q;
  logic                                        sched_clear;

  logic         [     LINE_W-1:0]              blank_lines;
  logic         [    BLANK_W-1:0]              blank_product_q;
  logic                                        blank_valid_q;
  logic signed  [    COUNT_W-1:0]              gap_q;
  logic                                        gap_valid_q;
  logic                                        load_next_q;
  logic                                        load_start_q;
  logic                                        sched_load;
  logic         [           15:0]              offset_job_lead;
  logic         [           23:0]              offset_flip_lead;
  logic signed  [    COUNT_W-1:0]              load_offset_q;
  logic signed  [    COUNT_W-1:0]              start_job_less_q;
  logic signed  [ CANDIDATES-1:0][COUNT_W-1:0] start_flip_less_q;
  logic signed  [    COUNT_W-1:0]              job_load_count;
  logic         [ INTERVAL_W-1:0]              load_step;
  logic signed  [ CANDIDATES-1:0][COUNT_W-1:0] load_count;
  logic         [ CANDIDATES-1:0]              load_ready;
  logic         [ CANDIDATES-1:0]              load_after;
  logic         [     BAND_W-1:0]              load_band;
  logic         [     BAND_W-1:0]              shadow_load_band;
  logic signed  [    COUNT_W-1:0]              shadow_load_count;
  logic                                        load_miss;

  logic signed  [    COUNT_W-1:0]              next_base_q;
  logic signed  [ CANDIDATES-1:0][COUNT_W-1:0] next_count;
  logic         [ CANDIDATES-1:0]              next_ready;
  logic         [     BAND_W-1:0]              next_band;
  logic                                        next_miss;
  logic                                        next_void_q;

  logic         [     BAND_W-1:0]              num_bands;
  logic         [ INTERVAL_W-1:0]              band_interval;
  logic                                        job_issue;
  logic         [     BAND_W-1:0]              job_band;
  logic                                        job_last;
  logic                                        job_armed;
  logic signed  [    COUNT_W-1:0]              job_count;
  logic                                        shadow_armed;
  logic signed  [    COUNT_W-1:0]              shadow_count;
  logic         [ INTERVAL_W-1:0]              next_step;
  logic                                        shadow_issue;
  logic         [     BAND_W-1:0]              shadow_band;
  logic                                        shadow_last;

  logic         [LINE_ADDR_W-1:0]              base_q;
  logic                                        flip_pending_q;
  logic         [     BAND_W-1:0]              flip_band_q;
  logic         [FRAME_TAG_W-1:0]              flip_tag_q;
  logic         [LINE_ADDR_W-1:0]              flip_base_q;
  logic                                        flip_replaced_q;
  logic                                        flip_take;
  logic         [     BAND_W-1:0]              arm_band;
  logic         [FRAME_TAG_W-1:0]              arm_tag;
  logic                                        flip_search_miss;

  logic                                        slack_run;
  logic         [     LINE_W-1:0]              slack_h;
  logic         [     LINE_W-1:0]              slack_v;
  logic         [     LINE_W-1:0]              slack_h_total;
  logic         [     LINE_W-1:0]              slack_v_total;
  logic         [     LINE_W-1:0]              slack_next_h_total;

  // ---------------------------------------------------------------------------
  // Configuration sampling
  // ---------------------------------------------------------------------------
  assign cfg_v_total = regs_timing_cfg.refresh72 ? regs_timing_cfg.v_total_72 :
                                                   regs_timing_cfg.v_total_90;

  always_comb begin
    frame_sampled.frame_tag    = frame_q.frame_tag + 1'b1;
    frame_sampled.epoch        = regs_timing_cfg.epoch;
    frame_sampled.bpp10        = regs_timing_cfg.bpp10;
    frame_sampled.border_mode  = regs_timing_cfg.border_mode;
    frame_sampled.h_total      = regs_timing_cfg.h_total;
    frame_sampled.v_total      = cfg_v_total;
    frame_sampled.h_active     = regs_timing_cfg.h_active;
    frame_sampled.v_active     = regs_timing_cfg.v_active;
    frame_sampled.job_lead     = regs_timing_cfg.job_lead;
    frame_sampled.flip_lead    = regs_timing_cfg.flip_lead;
    frame_sampled.src_width    = regs_timing_cfg.src_width;
    frame_sampled.src_height   = regs_timing_cfg.src_height;
    frame_sampled.src_pitch    = regs_timing_cfg.src_pitch;
    frame_sampled.border_color = regs_timing_cfg.border_color;
    frame_sampled.w_min        = regs_timing_cfg.w_min;
  end

  // The frame tag resets to all ones so that the first frame has tag zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q           <= '0;
      frame_q.frame_tag <= '1;
      stop_q            <= 1'b0;
      rollover_q        <= 1'b0;
      load_next_q       <= 1'b0;
      load_start_q      <= 1'b0;
    end else begin
      rollover_q   <= rollover_now;
      load_next_q  <= rollover_now && regs_timing_cfg.enable;
      load_start_q <= start_now;
      if (rollover_now) begin
        frame_q <= frame_sampled;
      end
      if (!run_q) begin
        stop_q <= 1'b0;
      end else if (rollover_now) begin
        stop_q <= !regs_timing_cfg.enable;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Raster counters
  // ---------------------------------------------------------------------------
  // A stopped eye starts in the first cycle that shows ENABLE. That cycle is
  // the first of its blanking and is decoded from the bank, not the counters.
  assign start_now    = !run_q && regs_timing_cfg.enable;
  assign line_end     = (h_q == raster_q.h_total - 1'b1);
  assign frame_end    = line_end && (v_q == raster_q.v_total - 1'b1);
  assign slot_now     = run_q && (h_q == '0) && (v_q < raster_q.v_active);
  assign vblank_now   = start_now || (run_q && (h_q == '0) && (v_q == raster_q.v_active));
  assign rollover_now = start_now || (job_issue && job_last);

  // The raster leaves at the first blanking line of a frame that began with
  // ENABLE low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      h_q      <= '0;
      v_q      <= '0;
      raster_q <= '0;
    end else if (!run_q) begin
      if (regs_timing_cfg.enable) begin
        run_q              <= 1'b1;
        h_q                <= LINE_W'(1);
        v_q                <= regs_timing_cfg.v_active;
        raster_q.frame_tag <= frame_sampled.frame_tag;
        raster_q.epoch     <= regs_timing_cfg.epoch;
        raster_q.bpp10     <= regs_timing_cfg.bpp10;
        raster_q.h_total   <= regs_timing_cfg.h_total;
        raster_q.v_total   <= cfg_v_total;
        raster_q.h_active  <= regs_timing_cfg.h_active;
        raster_q.v_active  <= regs_timing_cfg.v_active;
      end
    end else begin
      if (vblank_now && stop_q) begin
        run_q <= 1'b0;
      end else if (frame_end) begin
        h_q      <= '0;
        v_q      <= '0;
        raster_q <= raster_next;
      end else if (line_end) begin
        h_q <= '0;
        v_q <= v_q + 1'b1;
      end else begin
        h_q <= h_q + 1'b1;
      end
    end
  end

  // Raster copy of the next frame
  // A frame whose last band issues in the blanking before its first line has
  // frame_q overwritten by that rollover, so its raster copy is held there
  // until the first line.
  always_comb begin
    raster_frame.frame_tag = frame_q.frame_tag;
    raster_frame.epoch     = frame_q.epoch;
    raster_frame.bpp10     = frame_q.bpp10;
    raster_frame.h_total   = frame_q.h_total;
    raster_frame.v_total   = frame_q.v_total;
    raster_frame.h_active  = frame_q.h_active;
    raster_frame.v_active  = frame_q.v_active;
  end

  assign raster_hold = run_q && rollover_now && (v_q >= raster_q.v_active);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raster_held_q       <= '0;
      raster_held_valid_q <= 1'b0;
    end else begin
      if (!run_q || frame_end) begin
        raster_held_valid_q <= 1'b0;
      end else if (raster_hold) begin
        raster_held_valid_q <= 1'b1;
      end
      if (raster_hold) begin
        raster_held_q <= raster_frame;
      end
    end
  end

  assign raster_next = raster_held_valid_q ? raster_held_q : raster_frame;

  // ---------------------------------------------------------------------------
  // Frame gap
  // ---------------------------------------------------------------------------
  // The blanking plus the last band of the frame being prepared, (v_total -
  // v_active + 16) lines, is multiplied out in the rollover cycle from the
  // values the frame copy takes. Band 0 of the frame after it issues that many
  // cycles plus the old JOB_LEAD minus the new one after the next rollover.
  assign blank_lines = cfg_v_total - regs_timing_cfg.v_active + LINE_W'(16);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_product_q <= '0;
      blank_valid_q   <= 1'b0;
    end else begin
      if (rollover_now || !run_q || stop_q) begin
        blank_product_q <= BLANK_W'(regs_timing_cfg.h_total) * BLANK_W'(blank_lines);
      end
      if (rollover_now) begin
        blank_valid_q <= 1'b1;
      end else if (sched_clear) begin
        blank_valid_q <= 1'b0;
      end
    end
  end

  // The gap of the old frame copy stays in gap_q until the load after the
  // rollover has used it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q       <= '0;
      gap_valid_q <= 1'b0;
    end else begin
      gap_valid_q <= run_q && blank_valid_q && !rollover_q;
      if (blank_valid_q && !rollover_q) begin
        gap_q <= COUNT_W'(blank_product_q) + COUNT_W'(frame_q.job_lead);
      end
    end
  end

  // Band offset of candidate b, shared by every candidate set
  function automatic logic signed [COUNT_W-1:0] band_offset(input logic [INTERVAL_W-1:0] step,
                                                            input logic [2:0] band);
    return (band[0] ? COUNT_W'(step) : '0) + (band[1] ? COUNT_W'({step, 1'b0}) : '0) +
        (band[2] ? COUNT_W'({step, 2'b00}) : '0);
  endfunction

  // A start has no old frame, so its band 0 issues (v_total - v_active) lines
  // less JOB_LEAD after the start cycle. Everything but the product is summed
  // per candidate in every cycle of a stopped or stopping eye, so the schedule
  // loads in the cycle after a start with one subtraction on the path to the
  // flip band.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_job_less_q  <= '0;
      start_flip_less_q <= '0;
    end else if (!run_q || stop_q) begin
      start_job_less_q <= COUNT_W'({regs_timing_cfg.h_total, 4'b0000}) +
          COUNT_W'(regs_timing_cfg.job_lead) + COUNT_W'(2);
      for (int b = 0; b < CANDIDATES; b++) begin
        start_flip_less_q[b] <= COUNT_W'({regs_timing_cfg.h_total, 4'b0000}) +
            COUNT_W'(regs_timing_cfg.job_lead) + COUNT_W'(regs_timing_cfg.flip_lead) +
            COUNT_W'((regs_timing_cfg.flip_lead == '0) ? 3 : 2) -
            band_offset({regs_timing_cfg.h_total, 4'b0000}, 3'(b));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Schedule load
  // ---------------------------------------------------------------------------
  // Both schedulers load in the cycle after a rollover. Candidate b is one
  // less than the count, in the load cycle, to the cycle flip_lead ahead of
  // band b's issue. The leads of the new frame come from the bank in the
  // rollover cycle, before frame_q holds them.
  assign offset_job_lead  = rollover_now ? regs_timing_cfg.job_lead : frame_q.job_lead;
  assign offset_flip_lead = rollover_now ? regs_timing_cfg.flip_lead : frame_q.flip_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_offset_q <= '0;
    end else begin
      load_offset_q <= gap_q - COUNT_W'(offset_job_lead) - COUNT_W'(offset_flip_lead) -
          COUNT_W'((offset_flip_lead == '0) ? 3 : 2);
    end
  end

  assign sched_load = load_next_q;
  assign job_load_count = load_start_q ? COUNT_W'(blank_product_q) - start_job_less_q :
                                         gap_q - COUNT_W'(frame_q.job_lead) - COUNT_W'(2);
  assign load_step = {frame_q.h_total, 4'b0000};

  // An arm in the load cycle takes the first band not yet passed, one whose
  // candidate is at least -1. The shadow starts at the first band still ahead
  // after this cycle, or catches up from the last candidate when FLIP_LEAD
  // reaches further.
  // An arm in the start cycle reads the start candidates a cycle early, from
  // the product and sums of the cycle before, and takes a band whose candidate
  // is at least -2. They equal the start cycle's own, because an arm follows a
  // BUF_BASE_HI write and the bank changes only after another write.
  always_comb begin
    for (int b = 0; b < CANDIDATES; b++) begin
      load_count[b] = (load_start_q || start_now) ? COUNT_W'(blank_product_q) - start_flip_less_q[b] :
          load_offset_q + band_offset(load_step, 3'(b));
      load_after[b] = !load_count[b][COUNT_W-1] && (BAND_W'(b) < num_bands);
      load_ready[b] = (!load_count[b][COUNT_W-1] || (&load_count[b]) ||
                       (start_now && (&load_count[b][COUNT_W-1:1]))) && (BAND_W'(b) < num_bands);
    end
  end

  always_comb begin
    load_band         = '0;
    shadow_load_band  = '0;
    shadow_load_count = load_count[0];
    for (int b = 0; b < CANDIDATES; b++) begin
      if (BAND_W'(b) < num_bands) begin
        load_band         = BAND_W'(b);
        shadow_load_band  = BAND_W'(b);
        shadow_load_count = load_count[b];
      end
    end
    for (int b = CANDIDATES - 1; b >= 0; b--) begin
      if (load_ready[b]) begin
        load_band = BAND_W'(b);
      end
      if (load_after[b]) begin
        shadow_load_band  = BAND_W'(b);
        shadow_load_count = load_count[b];
      end
    end
    load_miss = !(|load_ready);
  end

  // ---------------------------------------------------------------------------
  // Band schedulers
  // ---------------------------------------------------------------------------
  // The shadow scheduler issues every band flip_lead cycles ahead of the real
  // one, so its band is the flip band of a flip armed now.
  // Before the first rollover the pose unit checks bands against the register
  // bank. In the start cycle frame_q is loaded only at its end, so the bank
  // still stands for the frame being prepared there too.
  assign num_bands = run_q ? frame_q.v_active[LINE_W-1:4] : regs_timing_cfg.v_active[LINE_W-1:4];
  assign band_interval = {frame_q.h_total, 4'b0000};
  assign sched_clear = !run_q;

  vgm_band_sched #(
      .COUNT_W(COUNT_W)
  ) u_job_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timing_sched_clear     (sched_clear),
      .timing_sched_load      (sched_load),
      .timing_sched_load_count(job_load_count),
      .timing_sched_load_band ('0),
      .timing_sched_num_bands (num_bands),
      .timing_sched_interval  (band_interval),
      .sched_timing_armed     (job_armed),
      .sched_timing_count     (job_count),
      .sched_timing_issue     (job_issue),
      .sched_timing_band      (job_band),
      .sched_timing_last      (job_last)
  );

  vgm_band_sched #(
      .COUNT_W(COUNT_W)
  ) u_shadow_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timing_sched_clear     (sched_clear),
      .timing_sched_load      (sched_load),
      .timing_sched_load_count(shadow_load_count),
      .timing_sched_load_band (shadow_load_band),
      .timing_sched_num_bands (num_bands),
      .timing_sched_interval  (band_interval),
      .sched_timing_armed     (shadow_armed),
      .sched_timing_count     (shadow_count),
      .sched_timing_issue     (shadow_issue),
      .sched_timing_band      (shadow_band),
      .sched_timing_last      (shadow_last)
  );

  // ---------------------------------------------------------------------------
  // Next-frame flip band
  // ---------------------------------------------------------------------------
  // From the shadow's last band to the rollover the flip band lies in the next
  // frame, whose jobs are timed with the bank as it stands. next_base_q starts
  // at the gap to that frame's band 0 and counts down from the shadow's last
  // band, which comes exactly flip_lead cycles before the rollover.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_base_q <= '0;
    end else if (shadow_issue && shadow_last) begin
      next_base_q <= gap_q - 1'b1;
    end else if (run_q) begin
      next_base_q <= next_base_q - 1'b1;
    end
  end

  // The next-frame search is void after a shadow load that had to catch up,
  // or when the frame gap was not yet in at the shadow's last band.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_void_q <= 1'b0;
    end else if (sched_clear) begin
      next_void_q <= 1'b0;
    end else if (sched_load) begin
      next_void_q <= !(|load_after);
    end else if (shadow_issue && shadow_last) begin
      next_void_q <= next_void_q || !gap_valid_q;
    end
  end

  assign next_step = {regs_timing_cfg.h_total, 4'b0000};

  always_comb begin
    for (int b = 0; b < CANDIDATES; b++) begin
      next_count[b] = next_base_q - COUNT_W'(regs_timing_cfg.job_lead) +
          band_offset(next_step, 3'(b));
      next_ready[b] = !next_count[b][COUNT_W-1] &&
          (BAND_W'(b) < regs_timing_cfg.v_active[LINE_W-1:4]);
    end
    next_band = BAND_W'(CANDIDATES - 1);
    next_miss = !(|next_ready);
    for (int b = CANDIDATES - 1; b >= 0; b--) begin
      if (next_ready[b]) begin
        next_band = BAND_W'(b);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flips
  // ---------------------------------------------------------------------------
  // Flip band of an arm in this cycle. An eye that is stopped or stopping
  // issues nothing before its next start, which drops the flip. The start
  // cycle has no schedule yet and searches the start candidates.
  always_comb begin
    flip_search_miss = 1'b0;
    if (start_now) begin
      arm_band         = load_band;
      arm_tag          = frame_sampled.frame_tag;
      flip_search_miss = load_miss;
    end else if (!run_q || stop_q || (rollover_now && !regs_timing_cfg.enable)) begin
      arm_band = '0;
      arm_tag  = (rollover_now ? frame_sampled.frame_tag : frame_q.frame_tag) + 1'b1;
    end else if (sched_load) begin
      arm_band         = load_band;
      arm_tag          = frame_q.frame_tag;
      flip_search_miss = load_miss;
    end else if (shadow_armed) begin
      arm_band         = shadow_band;
      arm_tag          = frame_q.frame_tag;
      flip_search_miss = shadow_count[COUNT_W-1];
    end else begin
      arm_band         = next_band;
      arm_tag          = frame_q.frame_tag + 1'b1;
      flip_search_miss = next_miss || next_void_q;
    end
  end

  assign flip_take = flip_pending_q && job_issue && (job_band == flip_band_q) &&
      (frame_q.frame_tag == flip_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q          <= '0;
      flip_pending_q  <= 1'b0;
      flip_band_q     <= '0;
      flip_tag_q      <= '0;
      flip_base_q     <= '0;
      flip_replaced_q <= 1'b0;
    end else begin
      flip_replaced_q <= regs_timing_flip_arm && flip_pending_q && !flip_take;

      if (start_now) begin
        base_q <= regs_timing_cfg.buf_base;
      end else if (flip_take) begin
        base_q <= flip_base_q;
      end

      if (regs_timing_flip_arm) begin
        flip_pending_q <= 1'b1;
        flip_band_q    <= arm_band;
        flip_tag_q     <= arm_tag;
        flip_base_q    <= regs_timing_cfg.buf_base;
      end else if (start_now || flip_take) begin
        flip_pending_q <= 1'b0;
      end
    end
  end

  assign timing_regs_flip_band     = flip_band_q;
  assign timing_regs_flip_pending  = flip_pending_q;
  assign timing_regs_flip_replaced = flip_replaced_q;
  assign timing_flip_valid         = flip_pending_q;
  assign timing_flip_band          = flip_band_q;

  // The armed buffer with the frame configuration its flip band will use. A
  // flip band in a frame not yet prepared takes the configuration that the
  // next rollover would sample.
  always_comb begin
    timing_flip_src      = '0;
    timing_flip_src.base = flip_base_q;
    if (flip_tag_q == frame_q.frame_tag) begin
      timing_flip_src.pitch        = frame_q.src_pitch;
      timing_flip_src.width        = frame_q.src_width;
      timing_flip_src.height       = frame_q.src_height;
      timing_flip_src.border_mode  = frame_q.border_mode;
      timing_flip_src.border_color = frame_q.border_color;
    end else begin
      timing_flip_src.pitch        = regs_timing_cfg.src_pitch;
      timing_flip_src.width        = regs_timing_cfg.src_width;
      timing_flip_src.height       = regs_timing_cfg.src_height;
      timing_flip_src.border_mode  = regs_timing_cfg.border_mode;
      timing_flip_src.border_color = regs_timing_cfg.border_color;
    end
  end

  // ---------------------------------------------------------------------------
  // Band job
  // ---------------------------------------------------------------------------
  assign timing_job_valid = job_issue;
  assign timing_next_band = job_band;
  assign timing_num_bands = num_bands;

  always_comb begin
    timing_job                  = '0;
    timing_job.band             = job_band;
    timing_job.last_band        = job_last;
    timing_job.frame_tag        = frame_q.frame_tag;
    timing_job.epoch            = frame_q.epoch;
    timing_job.flip             = flip_take;
    timing_job.h_active         = frame_q.h_active;
    timing_job.v_active         = frame_q.v_active;
    timing_job.w_min            = frame_q.w_min;
    timing_job.src.base         = flip_take ? flip_base_q : base_q;
    timing_job.src.pitch        = frame_q.src_pitch;
    timing_job.src.width        = frame_q.src_width;
    timing_job.src.height       = frame_q.src_height;
    timing_job.src.border_mode  = frame_q.border_mode;
    timing_job.src.border_color = frame_q.border_color;
  end

  // ---------------------------------------------------------------------------
  // Rollover
  // ---------------------------------------------------------------------------
  assign timing_rollover = rollover_now;

  always_comb begin
    timing_frame_cfg            = '0;
    timing_frame_cfg.frame_tag  = frame_sampled.frame_tag;
    timing_frame_cfg.epoch      = regs_timing_cfg.epoch;
    timing_frame_cfg.h_active   = regs_timing_cfg.h_active;
    timing_frame_cfg.v_active   = regs_timing_cfg.v_active;
    timing_frame_cfg.mesh_base  = regs_timing_cfg.mesh_base;
    timing_frame_cfg.mesh_pitch = regs_timing_cfg.mesh_pitch;
    timing_frame_cfg.w_min      = regs_timing_cfg.w_min;
  end

  // Buffer of the next frame's band 0, for the band-0 warm-up. A flip still
  // armed for that band is warmed by the flip trace instead.
  assign timing_frame_start = start_now;

  always_comb begin
    timing_frame_src = '0;
    if (start_now) begin
      timing_frame_src.base = regs_timing_cfg.buf_base;
    end else if (flip_take) begin
      timing_frame_src.base = flip_base_q;
    end else begin
      timing_frame_src.base = base_q;
    end
    timing_frame_src.pitch = regs_timing_cfg.src_pitch;
    timing_frame_src.width = regs_timing_cfg.src_width;
    timing_frame_src.height = regs_timing_cfg.src_height;
    timing_frame_src.border_mode = regs_timing_cfg.border_mode;
    timing_frame_src.border_color = regs_timing_cfg.border_color;
  end

  // ---------------------------------------------------------------------------
  // Encode slots
  // ---------------------------------------------------------------------------
  assign timing_slot_valid   = slot_now;
  assign timing_vblank_start = vblank_now;

  // Tag of the frame whose lines follow this blanking. The raster's first
  // blanking line coincides with its start rollover, before frame_q is loaded.
  assign timing_vblank_tag   = rollover_now ? frame_sampled.frame_tag : frame_q.frame_tag;

  always_comb begin
    timing_slot            = '0;
    timing_slot.line       = v_q;
    timing_slot.first_line = (v_q == '0);
    timing_slot.last_line  = (v_q == raster_q.v_active - 1'b1);
    timing_slot.frame_tag  = raster_q.frame_tag;
    timing_slot.epoch      = raster_q.epoch;
    timing_slot.bpp10      = raster_q.bpp10;
    timing_slot.h_active   = raster_q.h_active;
  end

  // The lookahead setting belongs to the coordinate generator, the job
  // countdown state is not needed here, and the search miss is watched by the
  // bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{regs_timing_cfg.lookahead_lines, job_armed, job_count, flip_search_miss};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Deadline slack
  // ---------------------------------------------------------------------------
  // The start cycle is the first cycle of the raster, before its counters
  // and copies are loaded.
  assign slack_run = run_q || start_now;
  assign slack_h = start_now ? '0 : h_q;
  assign slack_v = start_now ? regs_timing_cfg.v_active : v_q;
  assign slack_h_total = start_now ? regs_timing_cfg.h_total : raster_q.h_total;
  assign slack_v_total = start_now ? cfg_v_total : raster_q.v_total;
  assign slack_next_h_total = start_now ? regs_timing_cfg.h_total : raster_next.h_total;

  vgm_timing_slack u_slack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .timing_slack_run         (slack_run),
      .timing_slack_h           (slack_h),
      .timing_slack_v           (slack_v),
      .timing_slack_h_total     (slack_h_total),
      .timing_slack_v_total     (slack_v_total),
      .timing_slack_next_h_total(slack_next_h_total),
      .coord_timing_line_valid  (coord_timing_line_valid),
      .coord_timing_line        (coord_timing_line),
      .timing_axi_slack         (timing_axi_slack)
  );

endmodule
