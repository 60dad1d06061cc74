// =============================================================================
// vgm_eye.sv : one eye pipeline from timing to panel stream
// =============================================================================
module vgm_eye
  import vgm_pkg::*;
#(
  parameter logic EYE = 1'b0
) (
  input  logic                     clk,
  input  logic                     rst_n,

  // Register block
  input  eye_cfg_t                 regs_eye_cfg,
  input  logic                     regs_eye_flip_arm,
  output logic                     eye_regs_rollover,
  output logic [BAND_W-1:0]        eye_regs_flip_band,
  output logic                     eye_regs_flip_pending,
  output eye_event_t               eye_regs_event,
  output logic [31:0]              eye_regs_frame_crc,

  // Pose unit
  output logic                     eye_pose_job_valid,
  output band_job_t                eye_pose_job,
  output logic [BAND_W-1:0]        eye_pose_next_band,
  output logic [BAND_W-1:0]        eye_pose_num_bands,
  output logic                     eye_pose_flip_valid,
  output logic [BAND_W-1:0]        eye_pose_flip_band,
  input  logic                     pose_eye_line_valid,
  output logic                     eye_pose_line_ready,
  input  coord_line_t              pose_eye_line,
  input  logic                     pose_eye_peek_valid,
  input  homography_t              pose_eye_peek_hom,
  input  logic                     pose_eye_flip_valid,
  input  homography_t              pose_eye_flip_hom,
  input  logic                     pose_eye_flip_new,

  // AXI read master
  output logic                     eye_axi_fill_valid,
  input  logic                     axi_eye_fill_ready,
  output fill_req_t                eye_axi_fill,
  input  logic                     axi_eye_fill_beat_valid,
  input  fill_beat_t               axi_eye_fill_beat,
  output logic                     eye_axi_mesh_valid,
  input  logic                     axi_eye_mesh_ready,
  output mesh_req_t                eye_axi_mesh,
  input  logic                     axi_eye_mesh_beat_valid,
  input  mesh_beat_t               axi_eye_mesh_beat,
  output logic [SLACK_W-1:0]       eye_axi_slack,

  // Panel stream
  output logic                     m_axis_tvalid,
  input  logic                     m_axis_tready,
  output logic [AXIS_DATA_W-1:0]   m_axis_tdata,
  output logic [AXIS_KEEP_W-1:0]   m_axis_tkeep,
  output logic                     m_axis_tlast,
  output logic [AXIS_USER_W-1:0]   m_axis_tuser,

  // Performance statistics
  output eye_stats_t               eye_stats,
  // Flip prefetch statistics
  output flip_stats_t              eye_flip_stats
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic                         timing_job_valid;
  band_job_t                    timing_job;
  logic                         timing_rollover;
  frame_cfg_t                   timing_frame_cfg;
  logic                         timing_frame_start;
  src_desc_t                    timing_frame_src;
  logic                         timing_slot_valid;
  encode_slot_t                 timing_slot;
  logic                         timing_vblank_start;
  logic [FRAME_TAG_W-1:0]       timing_vblank_tag;
  logic                         timing_flip_replaced;
  logic                         timing_flip_valid;
  logic [BAND_W-1:0]            timing_flip_band;
  src_desc_t                    timing_flip_src;

  logic                         coord_mesh_line_valid;
  logic [LINE_W-1:0]            coord_mesh_line;
  logic [FRAME_TAG_W-1:0]       coord_mesh_frame_tag;
  logic                         mesh_coord_ready;
  logic                         coord_mesh_trace_line_valid;
  logic [LINE_W-1:0]            coord_mesh_trace_line;
  logic [FRAME_TAG_W-1:0]       coord_mesh_trace_frame_tag;
  logic                         mesh_coord_trace_ready;
  logic                         coord_mesh_rd_trace;
  logic                         coord_mesh_rd_en;
  logic                         coord_mesh_rd_lower;
  logic [MESH_COL_W-1:0]        coord_mesh_rd_col;
  mesh_vertex_t                 mesh_coord_rd_vertex;
  logic                         mesh_coord_rd_error;
  logic                         mesh_regs_error;

  logic [LINE_W-1:0]            coord_timing_line;
  logic                         coord_timing_line_valid;

  logic                         coord_cache_valid;
  logic                         cache_coord_ready;
  coord_pair_t                  coord_cache_pair;
  logic                         coord_cache_trace_valid;
  logic                         cache_coord_trace_ready;
  trace_seg_t                   coord_cache_trace;

  logic                         cache_filter_valid;
  logic                         filter_cache_ready;
  cache_window_t                cache_filter_window;
  logic                         cache_regs_fill_error;
  // The cache's count per pair is checked by the cache testbench. The counter
  // takes the line buffer's count per line instead, which leaves out missed
  // lines.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]                   cache_regs_poisoned_pixels;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                         filter_lb_valid;
  logic                         lb_filter_ready;
  pixel_pair_t                  filter_lb_pair;
  logic [1:0]                   filter_lb_poison;

  logic                         lb_coord_abort;
  logic [LINE_W-1:0]            lb_coord_abort_line;
  logic                         lb_regs_miss;
  logic [LINE_W-1:0]            lb_regs_poisoned;

  logic                         lb_enc_line_valid;
  line_cmd_t                    lb_enc_line;
  logic [NUM_SLICES-1:0]        lb_enc_pix_valid;
  logic [NUM_SLICES-1:0][RGB_W-1:0] lb_enc_pix;
  logic [NUM_SLICES-1:0]        enc_lb_room;

  logic                         lb_pack_line_valid;
  line_cmd_t                    lb_pack_line;
  logic [NUM_SLICES-1:0]        enc_pack_chunk_avail;
  logic [NUM_SLICES-1:0]        pack_enc_rd_en;
  logic [NUM_SLICES-1:0][AXIS_DATA_W-1:0] enc_pack_rd_data;
  logic [NUM_SLICES-1:0]        pack_enc_chunk_pop;
  logic                         pack_lb_room;
  logic                         pack_regs_frame_done;
  logic                         pack_regs_frame_dropped;

  // ---------------------------------------------------------------------------
  // Timing and band scheduler
  // ---------------------------------------------------------------------------
  vgm_timing u_timing (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_timing_cfg         (regs_eye_cfg),
    .regs_timing_flip_arm    (regs_eye_flip_arm),
    .timing_regs_flip_band   (eye_regs_flip_band),
    .timing_regs_flip_pending(eye_regs_flip_pending),
    .timing_regs_flip_replaced(timing_flip_replaced),
    .timing_flip_valid       (timing_flip_valid),
    .timing_flip_band        (timing_flip_band),
    .timing_flip_src         (timing_flip_src),
    .timing_job_valid        (timing_job_valid),
    .timing_job              (timing_job),
    .timing_next_band        (eye_pose_next_band),
    .timing_num_bands        (eye_pose_num_bands),
    .timing_rollover         (timing_rollover),
    .timing_frame_cfg        (timing_frame_cfg),
    .timing_frame_start      (timing_frame_start),
    .timing_frame_src        (timing_frame_src),
    .timing_slot_valid       (timing_slot_valid),
    .timing_slot             (timing_slot),
    .timing_vblank_start     (timing_vblank_start),
    .timing_vblank_tag       (timing_vblank_tag),
    .coord_timing_line_valid (coord_timing_line_valid),
    .coord_timing_line       (coord_timing_line),
    .timing_axi_slack        (eye_axi_slack)
  );

  assign eye_pose_job_valid  = timing_job_valid;
  assign eye_pose_job        = timing_job;
  assign eye_pose_flip_valid = timing_flip_valid;
  assign eye_pose_flip_band  = timing_flip_band;
  assign eye_regs_rollover   = timing_rollover;

  // ---------------------------------------------------------------------------
  // Mesh fetcher
  // ---------------------------------------------------------------------------
  // A rollover that takes ENABLE clear prepares a frame that never runs, so it
  // starts no mesh fetch.
  logic                         mesh_rollover;

  assign mesh_rollover = timing_rollover && regs_eye_cfg.enable;

  vgm_mesh_fetch #(
    .EYE(EYE)
  ) u_mesh_fetch (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .timing_mesh_rollover   (mesh_rollover),
    .timing_mesh_frame      (timing_frame_cfg),
    .mesh_axi_req_valid     (eye_axi_mesh_valid),
    .axi_mesh_req_ready     (axi_eye_mesh_ready),
    .mesh_axi_req           (eye_axi_mesh),
    .axi_mesh_beat_valid    (axi_eye_mesh_beat_valid),
    .axi_mesh_beat          (axi_eye_mesh_beat),
    .coord_mesh_line_valid  (coord_mesh_line_valid),
    .coord_mesh_line        (coord_mesh_line),
    .coord_mesh_frame_tag   (coord_mesh_frame_tag),
    .mesh_coord_ready       (mesh_coord_ready),
    .coord_mesh_trace_line_valid(coord_mesh_trace_line_valid),
    .coord_mesh_trace_line  (coord_mesh_trace_line),
    .coord_mesh_trace_frame_tag(coord_mesh_trace_frame_tag),
    .mesh_coord_trace_ready (mesh_coord_trace_ready),
    .coord_mesh_rd_en       (coord_mesh_rd_en),
    .coord_mesh_rd_trace    (coord_mesh_rd_trace),
    .coord_mesh_rd_lower    (coord_mesh_rd_lower),
    .coord_mesh_rd_col      (coord_mesh_rd_col),
    .mesh_coord_rd_vertex   (mesh_coord_rd_vertex),
    .mesh_coord_rd_error    (mesh_coord_rd_error),
    .mesh_regs_error        (mesh_regs_error)
  );

  // ---------------------------------------------------------------------------
  // Coordinate generator
  // ---------------------------------------------------------------------------
  vgm_coord_gen u_coord_gen (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_coord_lookahead   (regs_eye_cfg.lookahead_lines),
    .pose_coord_line_valid  (pose_eye_line_valid),
    .coord_pose_line_ready  (eye_pose_line_ready),
    .pose_coord_line        (pose_eye_line),
    .pose_coord_peek_valid  (pose_eye_peek_valid),
    .pose_coord_peek_hom    (pose_eye_peek_hom),
    .pose_coord_flip_valid  (pose_eye_flip_valid),
    .pose_coord_flip_hom    (pose_eye_flip_hom),
    .pose_coord_flip_new    (pose_eye_flip_new),
    .timing_flip_valid      (timing_flip_valid),
    .timing_flip_band       (timing_flip_band),
    .timing_flip_src        (timing_flip_src),
    .timing_frame_start     (timing_frame_start),
    .timing_rollover        (timing_rollover),
    .timing_frame_cfg       (timing_frame_cfg),
    .timing_frame_src       (timing_frame_src),
    .coord_mesh_line_valid  (coord_mesh_line_valid),
    .coord_mesh_line        (coord_mesh_line),
    .coord_mesh_frame_tag   (coord_mesh_frame_tag),
    .mesh_coord_ready       (mesh_coord_ready),
    .coord_mesh_trace_line_valid(coord_mesh_trace_line_valid),
    .coord_mesh_trace_line  (coord_mesh_trace_line),
    .coord_mesh_trace_frame_tag(coord_mesh_trace_frame_tag),
    .mesh_coord_trace_ready (mesh_coord_trace_ready),
    .coord_mesh_rd_en       (coord_mesh_rd_en),
    .coord_mesh_rd_trace    (coord_mesh_rd_trace),
    .coord_mesh_rd_lower    (coord_mesh_rd_lower),
    .coord_mesh_rd_col      (coord_mesh_rd_col),
    .mesh_coord_rd_vertex   (mesh_coord_rd_vertex),
    .mesh_coord_rd_error    (mesh_coord_rd_error),
    .coord_cache_valid      (coord_cache_valid),
    .cache_coord_ready      (cache_coord_ready),
    .coord_cache_pair       (coord_cache_pair),
    .coord_cache_trace_valid(coord_cache_trace_valid),
    .cache_coord_trace_ready(cache_coord_trace_ready),
    .coord_cache_trace      (coord_cache_trace),
    .lb_coord_abort         (lb_coord_abort),
    .lb_coord_abort_line    (lb_coord_abort_line),
    .coord_timing_line_valid(coord_timing_line_valid),
    .coord_timing_line      (coord_timing_line)
  );

  // ---------------------------------------------------------------------------
  // Texel cache
  // ---------------------------------------------------------------------------
  vgm_texel_cache u_texel_cache (
    .clk                  (clk),
    .rst_n                (rst_n),
    .coord_cache_valid    (coord_cache_valid),
    .cache_coord_ready    (cache_coord_ready),
    .coord_cache_pair     (coord_cache_pair),
    .coord_cache_trace_valid(coord_cache_trace_valid),
    .cache_coord_trace_ready(cache_coord_trace_ready),
    .coord_cache_trace    (coord_cache_trace),
    .timing_flip_valid    (timing_flip_valid),
    .timing_flip_band     (timing_flip_band),
    .timing_flip_src      (timing_flip_src),
    .timing_flip_taken    (timing_job_valid && timing_job.flip),
    .timing_flip_taken_tag(timing_job.frame_tag),
    .timing_flip_taken_band(timing_job.band),
    .timing_frame_start   (timing_frame_start),
    .timing_rollover      (timing_rollover),
    .timing_frame_tag     (timing_frame_cfg.frame_tag),
    .timing_frame_src     (timing_frame_src),
    .cache_filter_valid   (cache_filter_valid),
    .filter_cache_ready   (filter_cache_ready),
    .cache_filter_window  (cache_filter_window),
    .cache_axi_fill_valid (eye_axi_fill_valid),
    .axi_cache_fill_ready (axi_eye_fill_ready),
    .cache_axi_fill       (eye_axi_fill),
    .axi_cache_beat_valid (axi_eye_fill_beat_valid),
    .axi_cache_beat       (axi_eye_fill_beat),
    .cache_regs_fill_error(cache_regs_fill_error),
    .cache_regs_poisoned_pixels(cache_regs_poisoned_pixels),
    .cache_stats_fill_issued  (eye_stats.fill_issued),
    .cache_stats_probe_issued (eye_stats.probe_issued),
    .cache_stats_probe_fill   (eye_stats.probe_fill),
    .cache_stats_probe_busy   (eye_stats.probe_busy),
    .cache_stats_rid_busy     (eye_stats.rid_busy),
    .cache_stats_slot_busy    (eye_stats.slot_busy),
    .cache_stats_slot_wait    (eye_stats.slot_wait),
    .cache_stats_data_cycle   (eye_stats.data_cycle),
    .cache_stats_pair_offered (eye_stats.pair_offered),
    .cache_stats_pair_accepted(eye_stats.pair_accepted),
    .cache_stats_flip         (eye_flip_stats)
  );

  assign eye_stats.lb_blocked = filter_lb_valid && !lb_filter_ready;

  // ---------------------------------------------------------------------------
  // Filter
  // ---------------------------------------------------------------------------
  vgm_filter u_filter (
    .clk                (clk),
    .rst_n              (rst_n),
    .cache_filter_valid (cache_filter_valid),
    .filter_cache_ready (filter_cache_ready),
    .cache_filter_window(cache_filter_window),
    .filter_lb_valid    (filter_lb_valid),
    .lb_filter_ready    (lb_filter_ready),
    .filter_lb_pair     (filter_lb_pair),
    .filter_lb_poison   (filter_lb_poison)
  );

  // ---------------------------------------------------------------------------
  // Line buffer and slice distributor
  // ---------------------------------------------------------------------------
  vgm_line_buffer u_line_buffer (
    .clk                (clk),
    .rst_n              (rst_n),
    .filter_lb_valid    (filter_lb_valid),
    .lb_filter_ready    (lb_filter_ready),
    .filter_lb_pair     (filter_lb_pair),
    .filter_lb_poison   (filter_lb_poison),
    .timing_lb_slot_valid(timing_slot_valid),
    .timing_lb_slot     (timing_slot),
    .timing_lb_vblank   (timing_vblank_start),
    .timing_lb_vblank_tag(timing_vblank_tag),
    .lb_coord_abort     (lb_coord_abort),
    .lb_coord_abort_line(lb_coord_abort_line),
    .enc_lb_room        (enc_lb_room),
    .pack_lb_room       (pack_lb_room),
    .lb_enc_line_valid  (lb_enc_line_valid),
    .lb_enc_line        (lb_enc_line),
    .lb_enc_pix_valid   (lb_enc_pix_valid),
    .lb_enc_pix         (lb_enc_pix),
    .lb_pack_line_valid (lb_pack_line_valid),
    .lb_pack_line       (lb_pack_line),
    .lb_regs_miss       (lb_regs_miss),
    .lb_regs_poisoned   (lb_regs_poisoned)
  );

  // ---------------------------------------------------------------------------
  // Slice encoders
  // ---------------------------------------------------------------------------
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_enc
    vgm_slice_enc u_slice_enc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lb_enc_line_valid   (lb_enc_line_valid),
      .lb_enc_line         (lb_enc_line),
      .lb_enc_pix_valid    (lb_enc_pix_valid[slice]),
      .lb_enc_pix          (lb_enc_pix[slice]),
      .enc_lb_room         (enc_lb_room[slice]),
      .enc_pack_chunk_avail(enc_pack_chunk_avail[slice]),
      .pack_enc_rd_en      (pack_enc_rd_en[slice]),
      .enc_pack_rd_data    (enc_pack_rd_data[slice]),
      .pack_enc_chunk_pop  (pack_enc_chunk_pop[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Chunk packer
  // ---------------------------------------------------------------------------
  vgm_packer u_packer (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lb_pack_line_valid  (lb_pack_line_valid),
    .lb_pack_line        (lb_pack_line),
    .pack_lb_room        (pack_lb_room),
    .enc_pack_chunk_avail(enc_pack_chunk_avail),
    .pack_enc_rd_en      (pack_enc_rd_en),
    .enc_pack_rd_data    (enc_pack_rd_data),
    .pack_enc_chunk_pop  (pack_enc_chunk_pop),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .m_axis_tdata        (m_axis_tdata),
    .m_axis_tkeep        (m_axis_tkeep),
    .m_axis_tlast        (m_axis_tlast),
    .m_axis_tuser        (m_axis_tuser),
    .pack_regs_frame_done(pack_regs_frame_done),
    .pack_regs_frame_dropped(pack_regs_frame_dropped),
    .pack_regs_frame_crc (eye_regs_frame_crc)
  );

  // ---------------------------------------------------------------------------
  // Status events
  // ---------------------------------------------------------------------------
  assign eye_regs_event.frame_dropped = pack_regs_frame_dropped;
  assign eye_regs_event.line_missed   = lb_regs_miss;
  assign eye_regs_event.pose_rejected = 1'b0;
  assign eye_regs_event.fill_error    = cache_regs_fill_error;
  assign eye_regs_event.poisoned_pixels = lb_regs_poisoned;
  assign eye_regs_event.mesh_error    = mesh_regs_error;
  assign eye_regs_event.flip_replaced = timing_flip_replaced;
  assign eye_regs_event.frame_done    = pack_regs_frame_done;

endmodule
