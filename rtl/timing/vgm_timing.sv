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
  localparam int unsigned MUL_STEPS = LINE_W;
  localparam int unsigned STEP_W = $clog2(MUL_STEPS + 1);

  // Cycles from the vblank start to the first cycle that holds the band-0
  // countdown: one start cycle, the multiplier steps and one load cycle.
  localparam int unsigned LOAD_LATENCY = MUL_STEPS + 2;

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
  logic                           run_q;
  logic                           start_q;
  logic                           stop_q;
  logic         [     LINE_W-1:0] h_q;
  logic         [     LINE_W-1:0] v_q;
  raster_copy_t                   raster_q;
  frame_copy_t                    frame_q;
  frame_copy_t                    frame_sampled;
  logic         [     LINE_W-1:0] cfg_v_total;
  logic                           line_end;
  logic                           frame_end;
  logic                           slot_now;
  logic                           vblank_now;
  logic                           rollover_now;
  logic                           sched_go;
  logic                           sched_clear;

  logic                           mul_busy_q;
  logic         [     STEP_W-1:0] mul_step_q;
  logic         [    BLANK_W-1:0] mul_a_q;
  logic         [     LINE_W-1:0] mul_b_q;
  logic         [    BLANK_W-1:0] mul_acc_q;
  logic                           mul_done;
  logic signed  [    COUNT_W-1:0] band0_count;
  logic signed  [    COUNT_W-1:0] shadow_band0_count;
  logic         [           23:0] flip_lead_eff;
  logic signed  [    COUNT_W-1:0] job_offset_q;
  logic signed  [    COUNT_W-1:0] shadow_offset_q;

  logic         [     BAND_W-1:0] num_bands;
  logic         [ INTERVAL_W-1:0] band_interval;
  logic                           job_issue;
  logic         [     BAND_W-1:0] job_band;
  logic                           job_last;
  logic                           shadow_issue;
  logic         [     BAND_W-1:0] shadow_band;
  logic                           shadow_last;
  logic         [FRAME_TAG_W-1:0] shadow_tag_q;

  logic         [LINE_ADDR_W-1:0] base_q;
  logic                           flip_pending_q;
  logic         [     BAND_W-1:0] flip_band_q;
  logic         [FRAME_TAG_W-1:0] flip_tag_q;
  logic         [LINE_ADDR_W-1:0] flip_base_q;
  logic                           flip_replaced_q;
  logic                           flip_take;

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
    end else begin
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
  assign line_end     = (h_q == raster_q.h_total - 1'b1);
  assign frame_end    = line_end && (v_q == raster_q.v_total - 1'b1);
  assign slot_now     = run_q && (h_q == '0) && (v_q < raster_q.v_active);
  assign vblank_now   = run_q && (h_q == '0) && (v_q == raster_q.v_active);
  assign rollover_now = start_q || (job_issue && job_last);

  // The raster enters at the first blanking line and leaves at the first
  // blanking line of a frame that began with ENABLE low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      start_q  <= 1'b0;
      h_q      <= '0;
      v_q      <= '0;
      raster_q <= '0;
    end else if (!run_q) begin
      start_q <= regs_timing_cfg.enable;
      if (regs_timing_cfg.enable) begin
        run_q              <= 1'b1;
        h_q                <= '0;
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
      start_q <= 1'b0;
      if (vblank_now && stop_q) begin
        run_q <= 1'b0;
      end else if (frame_end) begin
        h_q                <= '0;
        v_q                <= '0;
        raster_q.frame_tag <= frame_q.frame_tag;
        raster_q.epoch     <= frame_q.epoch;
        raster_q.bpp10     <= frame_q.bpp10;
        raster_q.h_total   <= frame_q.h_total;
        raster_q.v_total   <= frame_q.v_total;
        raster_q.h_active  <= frame_q.h_active;
        raster_q.v_active  <= frame_q.v_active;
      end else if (line_end) begin
        h_q <= '0;
        v_q <= v_q + 1'b1;
      end else begin
        h_q <= h_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Blanking length
  // ---------------------------------------------------------------------------
  // Band 0 issues job_lead cycles before the next frame's first line, which is
  // (v_total - v_active) x h_total cycles after the vblank start. A shift-add
  // multiplier finds that length while at least 16 lines of blanking remain.
  assign sched_go = vblank_now && !stop_q && (!start_q || regs_timing_cfg.enable);
  assign mul_done = mul_busy_q && (mul_step_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_busy_q <= 1'b0;
      mul_step_q <= '0;
      mul_a_q    <= '0;
      mul_b_q    <= '0;
      mul_acc_q  <= '0;
    end else if (sched_clear) begin
      mul_busy_q <= 1'b0;
      mul_step_q <= '0;
    end else if (sched_go) begin
      mul_busy_q <= 1'b1;
      mul_step_q <= STEP_W'(MUL_STEPS);
      mul_a_q    <= BLANK_W'(raster_q.h_total);
      mul_b_q    <= raster_q.v_total - raster_q.v_active;
      mul_acc_q  <= '0;
    end else if (mul_done) begin
      mul_busy_q <= 1'b0;
    end else if (mul_busy_q) begin
      mul_step_q <= mul_step_q - 1'b1;
      mul_a_q    <= mul_a_q << 1;
      mul_b_q    <= mul_b_q >> 1;
      if (mul_b_q[0]) begin
        mul_acc_q <= mul_acc_q + mul_a_q;
      end
    end
  end

  // Lead offsets are summed ahead of the multiplier result, so the load takes a
  // single subtraction. The frame copy is stable from its rollover on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_offset_q    <= '0;
      shadow_offset_q <= '0;
    end else begin
      job_offset_q <= COUNT_W'(frame_q.job_lead) + COUNT_W'(LOAD_LATENCY);
      shadow_offset_q <= COUNT_W'(frame_q.job_lead) + COUNT_W'(flip_lead_eff) +
          COUNT_W'(LOAD_LATENCY);
    end
  end

  // ---------------------------------------------------------------------------
  // Band schedulers
  // ---------------------------------------------------------------------------
  // The shadow scheduler issues every band flip_lead cycles ahead of the
  // real one, so its next band is the flip band of a flip armed now. A lead
  // of zero is taken as one because an issue in the arming cycle does not
  // count.
  assign flip_lead_eff = (frame_q.flip_lead == '0) ? 24'd1 : frame_q.flip_lead;
  assign band0_count = COUNT_W'(mul_acc_q) - job_offset_q;
  assign shadow_band0_count = COUNT_W'(mul_acc_q) - shadow_offset_q;
  // Before the first rollover the pose unit checks bands against the register
  // bank. In the start cycle frame_q is loaded only at its end, so the bank
  // still stands for the frame being prepared there too.
  assign num_bands = (run_q && !start_q) ? frame_q.v_active[LINE_W-1:4] :
                                           regs_timing_cfg.v_active[LINE_W-1:4];
  assign band_interval = {frame_q.h_total, 4'b0000};
  assign sched_clear = !run_q;

  vgm_band_sched #(
      .COUNT_W(COUNT_W)
  ) u_job_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timing_sched_clear     (sched_clear),
      .timing_sched_load      (mul_done),
      .timing_sched_load_count(band0_count),
      .timing_sched_num_bands (num_bands),
      .timing_sched_interval  (band_interval),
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
      .timing_sched_load      (mul_done),
      .timing_sched_load_count(shadow_band0_count),
      .timing_sched_num_bands (num_bands),
      .timing_sched_interval  (band_interval),
      .sched_timing_issue     (shadow_issue),
      .sched_timing_band      (shadow_band),
      .sched_timing_last      (shadow_last)
  );

  // Shadow frame tag, realigned at each rollover
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_tag_q <= '0;
    end else if (rollover_now) begin
      shadow_tag_q <= frame_sampled.frame_tag;
    end else if (shadow_issue && shadow_last) begin
      shadow_tag_q <= shadow_tag_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Flips
  // ---------------------------------------------------------------------------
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

      if (start_q) begin
        base_q <= regs_timing_cfg.buf_base;
      end else if (flip_take) begin
        base_q <= flip_base_q;
      end

      if (regs_timing_flip_arm) begin
        flip_pending_q <= 1'b1;
        flip_band_q    <= shadow_band;
        flip_tag_q     <= rollover_now ? frame_sampled.frame_tag : shadow_tag_q;
        flip_base_q    <= regs_timing_cfg.buf_base;
      end else if (start_q || flip_take) begin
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

  // The lookahead setting belongs to the coordinate generator.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lookahead;
  assign unused_lookahead = ^regs_timing_cfg.lookahead_lines;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Deadline slack
  // ---------------------------------------------------------------------------
  vgm_timing_slack u_slack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .timing_slack_run         (run_q),
      .timing_slack_h           (h_q),
      .timing_slack_v           (v_q),
      .timing_slack_h_total     (raster_q.h_total),
      .timing_slack_v_total     (raster_q.v_total),
      .timing_slack_next_h_total(frame_q.h_total),
      .coord_timing_line_valid  (coord_timing_line_valid),
      .coord_timing_line        (coord_timing_line),
      .timing_axi_slack         (timing_axi_slack)
  );

endmodule
