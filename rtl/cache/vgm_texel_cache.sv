// =============================================================================
// vgm_texel_cache.sv : per-eye texel cache
// =============================================================================
module vgm_texel_cache
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // pixel pairs
    input  logic                         coord_cache_valid,
    output logic                         cache_coord_ready,
    input  coord_pair_t                  coord_cache_pair,
    // prefetch trace
    input  logic                         coord_cache_trace_valid,
    output logic                         cache_coord_trace_ready,
    input  trace_seg_t                   coord_cache_trace,
    // armed flip
    input  logic                         timing_flip_valid,
    input  logic          [  BAND_W-1:0] timing_flip_band,
    input  src_desc_t                    timing_flip_src,
    // job issue of the flip band
    input  logic                         timing_flip_taken,
    input  logic          [FRAME_TAG_W-1:0] timing_flip_taken_tag,
    input  logic          [  BAND_W-1:0] timing_flip_taken_band,
    // raster start or rollover, and the next frame's buffer
    input  logic                         timing_frame_start,
    input  logic                         timing_rollover,
    input  logic          [FRAME_TAG_W-1:0] timing_frame_tag,
    input  src_desc_t                    timing_frame_src,
    // windows to the filter
    output logic                         cache_filter_valid,
    input  logic                         filter_cache_ready,
    output cache_window_t                cache_filter_window,
    // fills
    output logic                         cache_axi_fill_valid,
    input  logic                         axi_cache_fill_ready,
    output fill_req_t                    cache_axi_fill,
    input  logic                         axi_cache_beat_valid,
    input  fill_beat_t                   axi_cache_beat,
    // events and statistics
    output logic                         cache_regs_fill_error,
    output logic          [         1:0] cache_regs_poisoned_pixels,
    output logic                         cache_stats_fill_issued,
    output logic                         cache_stats_probe_issued,
    output logic          [    BANK_W:0] cache_stats_probe_fill,
    output logic                         cache_stats_probe_busy,
    output logic          [RCOUNT_W-1:0] cache_stats_rid_busy,
    output logic          [SCOUNT_W-1:0] cache_stats_slot_busy,
    output logic                         cache_stats_slot_wait,
    output logic                         cache_stats_data_cycle,
    output logic                         cache_stats_pair_offered,
    output logic                         cache_stats_pair_accepted,
    // flip prefetch statistics
    output flip_stats_t                  cache_stats_flip
);

  // ---------------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------------
  logic              running_q;
  logic              in_push_ready;
  logic              in_valid;
  logic              in_ready;
  coord_pair_t       in_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy output of the common FIFO, not needed here
  logic        [1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ready stays low until the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign cache_coord_ready = in_push_ready && running_q;

  vgm_fifo #(
      .WIDTH($bits(coord_pair_t)),
      .DEPTH(2)
  ) u_in_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(coord_cache_valid && running_q),
      .push_ready(in_push_ready),
      .push_data (coord_cache_pair),
      .pop_valid (in_valid),
      .pop_ready (in_ready),
      .pop_data  (in_pair),
      .fifo_count(in_count)
  );

  // ---------------------------------------------------------------------------
  // Window stage
  // ---------------------------------------------------------------------------
  logic [FRAME_TAG_W-1:0] prefetch_tag_probe_frame;

  logic                                       win_valid;
  logic                                       win_ready;
  win_req_t                                   win;
  logic     [BUFNUM_NUM-1:0]                  tag_window_num_busy;
  logic                                       window_tag_num_claim;
  logic     [  BUFNUM_W-1:0]                  window_tag_claim_num;
  logic     [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] window_rid_num_base;
  logic     [BUFNUM_NUM-1:0][    PITCH_W-1:0] window_rid_num_pitch;
  logic                                       window_tag_newest_valid;
  logic     [  BUFNUM_W-1:0]                  window_tag_newest_num;
  logic                                       window_tag_flip_valid;
  logic     [  BUFNUM_W-1:0]                  window_tag_flip_num;

  vgm_cache_window u_window (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pair_valid             (in_valid),
      .pair_ready             (in_ready),
      .pair                   (in_pair),
      .timing_flip_valid      (timing_flip_valid),
      .timing_flip_src        (timing_flip_src),
      .timing_flip_taken      (timing_flip_taken),
      .timing_flip_taken_tag  (timing_flip_taken_tag),
      .timing_flip_taken_band (timing_flip_taken_band),
      .timing_frame_start     (timing_frame_start),
      .timing_rollover        (timing_rollover),
      .timing_frame_tag       (timing_frame_tag),
      .timing_frame_src       (timing_frame_src),
      .prefetch_window_probe_frame(prefetch_tag_probe_frame),
      .tag_window_num_busy    (tag_window_num_busy),
      .window_tag_num_claim   (window_tag_num_claim),
      .window_tag_claim_num   (window_tag_claim_num),
      .window_rid_num_base    (window_rid_num_base),
      .window_rid_num_pitch   (window_rid_num_pitch),
      .window_tag_newest_valid(window_tag_newest_valid),
      .window_tag_newest_num  (window_tag_newest_num),
      .window_tag_flip_valid  (window_tag_flip_valid),
      .window_tag_flip_num    (window_tag_flip_num),
      .win_valid              (win_valid),
      .win_ready              (win_ready),
      .win                    (win)
  );

  // Window buffer in front of the tag stage
  logic           tag_win_valid;
  logic           tag_win_ready;
  win_req_t       tag_win;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy output of the common FIFO, not needed here
  logic     [1:0] win_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_fifo #(
      .WIDTH($bits(win_req_t)),
      .DEPTH(2)
  ) u_win_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(win_valid),
      .push_ready(win_ready),
      .push_data (win),
      .pop_valid (tag_win_valid),
      .pop_ready (tag_win_ready),
      .pop_data  (tag_win),
      .fifo_count(win_count)
  );

  // ---------------------------------------------------------------------------
  // Tag stage
  // ---------------------------------------------------------------------------
  logic         [  RCOUNT_W-1:0]             rid_tag_rid_count;
  logic         [  SCOUNT_W-1:0]             rid_tag_slot_count;
  logic         [  RCOUNT_W-1:0]             rid_tag_flip_rid_count;
  logic         [  SCOUNT_W-1:0]             rid_tag_flip_slot_count;
  logic         [  BANK_NUM-1:0][SLOT_W-1:0] rid_tag_free_slot;
  logic         [BUFNUM_NUM-1:0]             rid_tag_num_held;
  logic         [  BANK_NUM-1:0]             tag_rid_alloc;
  alloc_t       [  BANK_NUM-1:0]             tag_rid_alloc_info;
  logic                                      tag_queue_valid;
  logic                                      queue_tag_ready;
  queue_entry_t                              tag_queue_entry;
  logic         [    QSEQ_W-1:0]             queue_tag_tail_seq;
  logic         [    QSEQ_W-1:0]             queue_tag_head_seq;
  logic         [  QCOUNT_W-1:0]             queue_tag_count;
  logic         [  BANK_NUM-1:0]             tag_pwq_valid;
  logic                                      pwq_tag_ready;
  pwq_entry_t   [  BANK_NUM-1:0]             tag_pwq_entry;
  logic                                      prefetch_tag_probe_valid;
  logic                                      tag_prefetch_probe_ready;
  probe_t                                    prefetch_tag_probe;
  logic                                      prefetch_tag_unpin;
  logic         [      BANK_W:0]             tag_stats_probe_fill;
  logic                                      tag_stats_probe_busy;
  logic                                      tag_stats_slot_wait;
  logic         [      BANK_W:0]             tag_stats_flip_fill;
  logic         [           3:0]             tag_stats_flip_drop;

  vgm_cache_tag u_tag (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .win_valid               (tag_win_valid),
      .win_ready               (tag_win_ready),
      .win                     (tag_win),
      .window_tag_issue        (win_valid && win_ready),
      .window_tag_issue_num    (win.num),
      .window_tag_num_claim    (window_tag_num_claim),
      .window_tag_claim_num    (window_tag_claim_num),
      .tag_window_num_busy     (tag_window_num_busy),
      .window_tag_newest_valid (window_tag_newest_valid),
      .window_tag_newest_num   (window_tag_newest_num),
      .window_tag_flip_valid   (window_tag_flip_valid),
      .window_tag_flip_num     (window_tag_flip_num),
      .prefetch_tag_probe_valid(prefetch_tag_probe_valid),
      .tag_prefetch_probe_ready(tag_prefetch_probe_ready),
      .prefetch_tag_probe      (prefetch_tag_probe),
      .prefetch_tag_unpin      (prefetch_tag_unpin),
      .rid_tag_rid_count       (rid_tag_rid_count),
      .rid_tag_slot_count      (rid_tag_slot_count),
      .rid_tag_flip_rid_count  (rid_tag_flip_rid_count),
      .rid_tag_flip_slot_count (rid_tag_flip_slot_count),
      .rid_tag_free_slot       (rid_tag_free_slot),
      .rid_tag_num_held        (rid_tag_num_held),
      .tag_rid_alloc           (tag_rid_alloc),
      .tag_rid_alloc_info      (tag_rid_alloc_info),
      .tag_queue_valid         (tag_queue_valid),
      .queue_tag_ready         (queue_tag_ready),
      .tag_queue_entry         (tag_queue_entry),
      .queue_tag_tail_seq      (queue_tag_tail_seq),
      .queue_tag_head_seq      (queue_tag_head_seq),
      .queue_tag_count         (queue_tag_count),
      .tag_pwq_valid           (tag_pwq_valid),
      .pwq_tag_ready           (pwq_tag_ready),
      .tag_pwq_entry           (tag_pwq_entry),
      .tag_stats_probe_fill    (tag_stats_probe_fill),
      .tag_stats_probe_busy    (tag_stats_probe_busy),
      .tag_stats_slot_wait     (tag_stats_slot_wait),
      .tag_stats_flip_fill     (tag_stats_flip_fill),
      .tag_stats_flip_drop     (tag_stats_flip_drop)
  );

  // ---------------------------------------------------------------------------
  // Prefetch engine
  // ---------------------------------------------------------------------------
  logic                        data_prefetch_pair_valid;
  pair_tag_t                   data_prefetch_pair_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // The engine's probe total, which cache_stats_probe_issued also gives
  logic      [           31:0] prefetch_cache_probe_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_cache_prefetch u_prefetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .coord_cache_trace_valid   (coord_cache_trace_valid),
      .cache_coord_trace_ready   (cache_coord_trace_ready),
      .coord_cache_trace         (coord_cache_trace),
      .timing_flip_valid         (timing_flip_valid),
      .timing_flip_band          (timing_flip_band),
      .prefetch_tag_probe_valid  (prefetch_tag_probe_valid),
      .tag_prefetch_probe_ready  (tag_prefetch_probe_ready),
      .prefetch_tag_probe        (prefetch_tag_probe),
      .prefetch_tag_probe_frame  (prefetch_tag_probe_frame),
      .prefetch_tag_unpin        (prefetch_tag_unpin),
      .data_prefetch_pair_valid  (data_prefetch_pair_valid),
      .data_prefetch_pair_tag    (data_prefetch_pair_tag),
      .prefetch_cache_probe_count(prefetch_cache_probe_count)
  );

  // ---------------------------------------------------------------------------
  // Read IDs, fill slots and fill buffer
  // ---------------------------------------------------------------------------
  logic                 rid_fill_we;
  logic                 rid_fill_half;
  logic [   SLOT_W-1:0] rid_fill_slot;
  logic [BEAT_BITS-1:0] rid_fill_wdata;
  logic [ SLOT_NUM-1:0] rid_data_slot_complete;
  logic [ SLOT_NUM-1:0] rid_data_slot_error;
  logic                 data_rid_slot_free;
  logic [   SLOT_W-1:0] data_rid_slot_free_id;
  logic                 data_fill_re;
  logic [   SLOT_W-1:0] data_fill_slot;
  logic [LINE_BITS-1:0] fill_data_rdata;

  vgm_cache_rid u_rid (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rid_tag_rid_count      (rid_tag_rid_count),
      .rid_tag_slot_count     (rid_tag_slot_count),
      .rid_tag_flip_rid_count (rid_tag_flip_rid_count),
      .rid_tag_flip_slot_count(rid_tag_flip_slot_count),
      .rid_tag_free_slot      (rid_tag_free_slot),
      .rid_tag_num_held       (rid_tag_num_held),
      .tag_rid_alloc          (tag_rid_alloc),
      .tag_rid_alloc_info     (tag_rid_alloc_info),
      .window_rid_num_base    (window_rid_num_base),
      .window_rid_num_pitch   (window_rid_num_pitch),
      .cache_axi_fill_valid   (cache_axi_fill_valid),
      .axi_cache_fill_ready   (axi_cache_fill_ready),
      .cache_axi_fill         (cache_axi_fill),
      .axi_cache_beat_valid   (axi_cache_beat_valid),
      .axi_cache_beat         (axi_cache_beat),
      .cache_regs_fill_error  (cache_regs_fill_error),
      .rid_fill_we            (rid_fill_we),
      .rid_fill_half          (rid_fill_half),
      .rid_fill_slot          (rid_fill_slot),
      .rid_fill_wdata         (rid_fill_wdata),
      .rid_data_slot_complete (rid_data_slot_complete),
      .rid_data_slot_error    (rid_data_slot_error),
      .data_rid_slot_free     (data_rid_slot_free),
      .data_rid_slot_free_id  (data_rid_slot_free_id)
  );

  vgm_cache_fill_buffer u_fill_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .rid_fill_we    (rid_fill_we),
      .rid_fill_half  (rid_fill_half),
      .rid_fill_slot  (rid_fill_slot),
      .rid_fill_wdata (rid_fill_wdata),
      .data_fill_re   (data_fill_re),
      .data_fill_slot (data_fill_slot),
      .fill_data_rdata(fill_data_rdata)
  );

  // ---------------------------------------------------------------------------
  // Request queue and probe write queue
  // ---------------------------------------------------------------------------
  logic                        queue_data_valid;
  logic                        data_queue_pop;
  queue_entry_t                queue_data_entry;
  logic         [  QSEQ_W-1:0] queue_data_seq;
  logic                        pwq_data_valid;
  logic                        data_pwq_pop;
  pwq_entry_t                  pwq_data_entry;
  logic      [DUE_COUNT_W-1:0] data_pwq_held;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tag stage checks room with the push handshake alone
  logic         [PCOUNT_W-1:0] pwq_tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_cache_queue u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .tag_queue_valid   (tag_queue_valid),
      .queue_tag_ready   (queue_tag_ready),
      .tag_queue_entry   (tag_queue_entry),
      .queue_tag_tail_seq(queue_tag_tail_seq),
      .queue_tag_head_seq(queue_tag_head_seq),
      .queue_tag_count   (queue_tag_count),
      .queue_data_valid  (queue_data_valid),
      .data_queue_pop    (data_queue_pop),
      .queue_data_entry  (queue_data_entry),
      .queue_data_seq    (queue_data_seq)
  );

  vgm_cache_pwq u_pwq (
      .clk           (clk),
      .rst_n         (rst_n),
      .tag_pwq_valid (tag_pwq_valid),
      .pwq_tag_ready (pwq_tag_ready),
      .tag_pwq_entry (tag_pwq_entry),
      .pwq_tag_count (pwq_tag_count),
      .data_pwq_held (data_pwq_held),
      .pwq_data_valid(pwq_data_valid),
      .data_pwq_pop  (data_pwq_pop),
      .pwq_data_entry(pwq_data_entry)
  );

  // ---------------------------------------------------------------------------
  // Data stage
  // ---------------------------------------------------------------------------
  vgm_cache_data u_data (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .queue_data_valid          (queue_data_valid),
      .data_queue_pop            (data_queue_pop),
      .queue_data_entry          (queue_data_entry),
      .queue_data_seq            (queue_data_seq),
      .pwq_data_valid            (pwq_data_valid),
      .data_pwq_pop              (data_pwq_pop),
      .pwq_data_entry            (pwq_data_entry),
      .data_pwq_held             (data_pwq_held),
      .rid_data_slot_complete    (rid_data_slot_complete),
      .rid_data_slot_error       (rid_data_slot_error),
      .data_rid_slot_free        (data_rid_slot_free),
      .data_rid_slot_free_id     (data_rid_slot_free_id),
      .data_fill_re              (data_fill_re),
      .data_fill_slot            (data_fill_slot),
      .fill_data_rdata           (fill_data_rdata),
      .cache_filter_valid        (cache_filter_valid),
      .filter_cache_ready        (filter_cache_ready),
      .cache_filter_window       (cache_filter_window),
      .cache_regs_poisoned_pixels(cache_regs_poisoned_pixels),
      .data_prefetch_pair_valid  (data_prefetch_pair_valid),
      .data_prefetch_pair_tag    (data_prefetch_pair_tag),
      .data_stats_cycle          (cache_stats_data_cycle)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  // A pair counts as offered in every cycle the line buffer does not hold the
  // cache's output back, which is the clocks-per-pair measurement point.
  assign cache_stats_fill_issued = cache_axi_fill_valid && axi_cache_fill_ready;
  assign cache_stats_probe_fill = tag_stats_probe_fill;
  assign cache_stats_probe_busy = tag_stats_probe_busy;
  assign cache_stats_rid_busy = RCOUNT_W'(READ_ID_NUM) - rid_tag_rid_count;
  assign cache_stats_slot_busy = SCOUNT_W'(SLOT_NUM) - rid_tag_slot_count;
  assign cache_stats_slot_wait = tag_stats_slot_wait;
  assign cache_stats_pair_offered  = coord_cache_valid && !(cache_filter_valid && !filter_cache_ready);
  assign cache_stats_pair_accepted = coord_cache_valid && cache_coord_ready;

  // ---------------------------------------------------------------------------
  // Probe statistics
  // ---------------------------------------------------------------------------
  // The probe statistics are registered and lag the probe handshake by one
  // cycle. The probe port's ready follows the window stage's number claim from
  // timing_flip_src, and that path would otherwise reach an output port with
  // both port budgets spent.
  logic probe_issued_q;
  logic flip_probe_q;
  logic flip_probe_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_issued_q    <= 1'b0;
      flip_probe_q      <= 1'b0;
      flip_probe_wait_q <= 1'b0;
    end else begin
      probe_issued_q    <= prefetch_tag_probe_valid && tag_prefetch_probe_ready;
      flip_probe_q      <= prefetch_tag_probe_valid && tag_prefetch_probe_ready &&
                           prefetch_tag_probe.pin;
      flip_probe_wait_q <= prefetch_tag_probe_valid && !tag_prefetch_probe_ready &&
                           prefetch_tag_probe.pin;
    end
  end

  assign cache_stats_probe_issued = probe_issued_q;

  // ---------------------------------------------------------------------------
  // Flip prefetch statistics
  // ---------------------------------------------------------------------------
  logic flip_segment_taken;

  assign flip_segment_taken = coord_cache_trace_valid && cache_coord_trace_ready &&
                              coord_cache_trace.flip;

  assign cache_stats_flip.segment    = flip_segment_taken;
  assign cache_stats_flip.line_done  = flip_segment_taken && coord_cache_trace.last_segment;
  assign cache_stats_flip.run_start  = flip_segment_taken && coord_cache_trace.restart &&
                                       (coord_cache_trace.segment == '0);
  assign cache_stats_flip.probe      = flip_probe_q;
  assign cache_stats_flip.probe_wait = flip_probe_wait_q;
  assign cache_stats_flip.probe_fill = tag_stats_flip_fill;
  assign cache_stats_flip.limit_drop = tag_stats_flip_drop;

endmodule
