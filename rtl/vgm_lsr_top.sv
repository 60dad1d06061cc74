// =============================================================================
// vgm_lsr_top.sv : Vignemale-LSR top level
// =============================================================================
module vgm_lsr_top
  import vgm_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // AXI4-Lite control slave
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [11:0]            s_axil_awaddr,
  input  logic [2:0]             s_axil_awprot,
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  input  logic [31:0]            s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  output logic [1:0]             s_axil_bresp,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  input  logic [11:0]            s_axil_araddr,
  input  logic [2:0]             s_axil_arprot,
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  output logic [31:0]            s_axil_rdata,
  output logic [1:0]             s_axil_rresp,
  output logic                   irq,

  // AXI4 read master
  output logic                   m_axi_arvalid,
  input  logic                   m_axi_arready,
  output logic [AXI_ID_W-1:0]    m_axi_arid,
  output logic [ADDR_W-1:0]      m_axi_araddr,
  output logic [7:0]             m_axi_arlen,
  output logic [2:0]             m_axi_arsize,
  output logic [1:0]             m_axi_arburst,
  output logic [3:0]             m_axi_arcache,
  output logic [2:0]             m_axi_arprot,
  input  logic                   m_axi_rvalid,
  output logic                   m_axi_rready,
  input  logic [AXI_ID_W-1:0]    m_axi_rid,
  input  logic [AXI_DATA_W-1:0]  m_axi_rdata,
  input  logic [1:0]             m_axi_rresp,
  input  logic                   m_axi_rlast,

  // Pose port
  input  logic                   pose_valid,
  output logic                   pose_ready,
  input  logic                   pose_eye,
  input  logic [BAND_W-1:0]      pose_band,
  input  logic [SEQ_W-1:0]       pose_seq,
  input  logic [NUM_COEFFS*COEFF_W-1:0] pose_coeff,

  // Eye 0 panel stream
  output logic                   m_axis_eye0_tvalid,
  input  logic                   m_axis_eye0_tready,
  output logic [AXIS_DATA_W-1:0] m_axis_eye0_tdata,
  output logic [AXIS_KEEP_W-1:0] m_axis_eye0_tkeep,
  output logic                   m_axis_eye0_tlast,
  output logic [AXIS_USER_W-1:0] m_axis_eye0_tuser,

  // Eye 1 panel stream
  output logic                   m_axis_eye1_tvalid,
  input  logic                   m_axis_eye1_tready,
  output logic [AXIS_DATA_W-1:0] m_axis_eye1_tdata,
  output logic [AXIS_KEEP_W-1:0] m_axis_eye1_tkeep,
  output logic                   m_axis_eye1_tlast,
  output logic [AXIS_USER_W-1:0] m_axis_eye1_tuser
`ifdef VGM_STATS
  ,
  // Cache statistics of a performance build
  output logic                   stat_eye0_pair_offered,
  output logic                   stat_eye0_pair_taken,
  output logic                   stat_eye0_lb_blocked,
  output logic                   stat_eye1_pair_offered,
  output logic                   stat_eye1_pair_taken,
  output logic                   stat_eye1_lb_blocked,
  output logic [            2:0] stat_eye0_probe_tiles,
  output logic [            2:0] stat_eye1_probe_tiles,
  output logic [vgm_cache_pkg::RCOUNT_W-1:0] stat_eye0_rid_busy,
  output logic [vgm_cache_pkg::RCOUNT_W-1:0] stat_eye1_rid_busy,
  output logic [vgm_cache_pkg::SCOUNT_W-1:0] stat_eye0_slot_busy,
  output logic [vgm_cache_pkg::SCOUNT_W-1:0] stat_eye1_slot_busy,
  output logic                   stat_eye0_slot_wait,
  output logic                   stat_eye1_slot_wait,
  output logic                   stat_eye0_data_cycle,
  output logic                   stat_eye1_data_cycle,
  // Flip prefetch statistics of a performance build
  output vgm_pkg::flip_stats_t   stat_eye0_flip,
  output vgm_pkg::flip_stats_t   stat_eye1_flip
`endif
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  vgm_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  eye_cfg_t   [NUM_EYES-1:0]              regs_eye_cfg;
  logic       [NUM_EYES-1:0]              regs_eye_flip_arm;
  logic       [NUM_EYES-1:0]              eye_regs_rollover;
  logic       [NUM_EYES-1:0][BAND_W-1:0]  eye_regs_flip_band;
  logic       [NUM_EYES-1:0]              eye_regs_flip_pending;
  eye_event_t [NUM_EYES-1:0]              eye_unit_event;
  eye_event_t [NUM_EYES-1:0]              eye_regs_event;
  logic       [NUM_EYES-1:0][31:0]        eye_regs_frame_crc;

  logic       [NUM_EYES-1:0]              eye_pose_job_valid;
  band_job_t  [NUM_EYES-1:0]              eye_pose_job;
  logic       [NUM_EYES-1:0][BAND_W-1:0]  eye_pose_next_band;
  logic       [NUM_EYES-1:0][BAND_W-1:0]  eye_pose_num_bands;
  logic       [NUM_EYES-1:0]              eye_pose_flip_valid;
  logic       [NUM_EYES-1:0][BAND_W-1:0]  eye_pose_flip_band;
  logic       [NUM_EYES-1:0]              regs_pose_enable;
  logic       [NUM_EYES-1:0]              pose_eye_line_valid;
  logic       [NUM_EYES-1:0]              eye_pose_line_ready;
  coord_line_t [NUM_EYES-1:0]             pose_eye_line;
  logic       [NUM_EYES-1:0]              pose_eye_peek_valid;
  homography_t [NUM_EYES-1:0]             pose_eye_peek_hom;
  logic       [NUM_EYES-1:0]              pose_eye_flip_valid;
  homography_t [NUM_EYES-1:0]             pose_eye_flip_hom;
  logic       [NUM_EYES-1:0]              pose_eye_flip_new;
  logic       [NUM_EYES-1:0]              pose_regs_reject;

  logic       [NUM_EYES-1:0]              eye_axi_fill_valid;
  logic       [NUM_EYES-1:0]              axi_eye_fill_ready;
  fill_req_t  [NUM_EYES-1:0]              eye_axi_fill;
  logic       [NUM_EYES-1:0]              axi_eye_fill_beat_valid;
  fill_beat_t [NUM_EYES-1:0]              axi_eye_fill_beat;
  logic       [NUM_EYES-1:0]              eye_axi_mesh_valid;
  logic       [NUM_EYES-1:0]              axi_eye_mesh_ready;
  mesh_req_t  [NUM_EYES-1:0]              eye_axi_mesh;
  logic       [NUM_EYES-1:0]              axi_eye_mesh_beat_valid;
  mesh_beat_t [NUM_EYES-1:0]              axi_eye_mesh_beat;
  logic       [NUM_EYES-1:0][SLACK_W-1:0] eye_axi_slack;

  logic       [NUM_EYES-1:0]                  eye_axis_tvalid;
  logic       [NUM_EYES-1:0]                  eye_axis_tready;
  logic       [NUM_EYES-1:0][AXIS_DATA_W-1:0] eye_axis_tdata;
  logic       [NUM_EYES-1:0][AXIS_KEEP_W-1:0] eye_axis_tkeep;
  logic       [NUM_EYES-1:0]                  eye_axis_tlast;
  logic       [NUM_EYES-1:0][AXIS_USER_W-1:0] eye_axis_tuser;
  eye_stats_t [NUM_EYES-1:0]                  eye_stats;
  flip_stats_t [NUM_EYES-1:0]                 eye_flip_stats;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  vgm_regs u_regs (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awprot        (s_axil_awprot),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_arprot        (s_axil_arprot),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .irq                  (irq),
    .regs_eye_cfg         (regs_eye_cfg),
    .regs_eye_flip_arm    (regs_eye_flip_arm),
    .regs_pose_enable     (regs_pose_enable),
    .eye_regs_rollover    (eye_regs_rollover),
    .eye_regs_flip_band   (eye_regs_flip_band),
    .eye_regs_flip_pending(eye_regs_flip_pending),
    .eye_regs_event       (eye_regs_event),
    .eye_regs_frame_crc   (eye_regs_frame_crc)
  );

  // ---------------------------------------------------------------------------
  // Pose unit
  // ---------------------------------------------------------------------------
  // The pose unit follows ENABLE of the bank each eye runs now, not the pending
  // one, so an eye that takes a cleared ENABLE at a rollover keeps its poses
  // for the frame it finishes.
  vgm_pose u_pose (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .pose_valid        (pose_valid),
    .pose_ready        (pose_ready),
    .pose_eye          (pose_eye),
    .pose_band         (pose_band),
    .pose_seq          (pose_seq),
    .pose_coeff        (pose_coeff),
    .timing_pose_job_valid (eye_pose_job_valid),
    .timing_pose_job       (eye_pose_job),
    .timing_pose_next_band (eye_pose_next_band),
    .timing_pose_num_bands (eye_pose_num_bands),
    .regs_pose_enable      (regs_pose_enable),
    .timing_flip_valid     (eye_pose_flip_valid),
    .timing_flip_band      (eye_pose_flip_band),
    .pose_coord_line_valid (pose_eye_line_valid),
    .coord_pose_line_ready (eye_pose_line_ready),
    .pose_coord_line       (pose_eye_line),
    .pose_coord_peek_valid (pose_eye_peek_valid),
    .pose_coord_peek_hom   (pose_eye_peek_hom),
    .pose_coord_flip_valid (pose_eye_flip_valid),
    .pose_coord_flip_hom   (pose_eye_flip_hom),
    .pose_coord_flip_new   (pose_eye_flip_new),
    .pose_regs_reject      (pose_regs_reject)
  );

  // ---------------------------------------------------------------------------
  // AXI read master
  // ---------------------------------------------------------------------------
  vgm_axi_rd u_axi_rd (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_arcache       (m_axi_arcache),
    .m_axi_arprot        (m_axi_arprot),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rdata         (m_axi_rdata),
    .m_axi_rresp         (m_axi_rresp),
    .m_axi_rlast         (m_axi_rlast),
    .cache_axi_fill_valid(eye_axi_fill_valid),
    .axi_cache_fill_ready(axi_eye_fill_ready),
    .cache_axi_fill      (eye_axi_fill),
    .axi_cache_beat_valid(axi_eye_fill_beat_valid),
    .axi_cache_beat      (axi_eye_fill_beat),
    .mesh_axi_req_valid  (eye_axi_mesh_valid),
    .axi_mesh_req_ready  (axi_eye_mesh_ready),
    .mesh_axi_req        (eye_axi_mesh),
    .axi_mesh_beat_valid (axi_eye_mesh_beat_valid),
    .axi_mesh_beat       (axi_eye_mesh_beat),
    .timing_axi_slack    (eye_axi_slack)
  );

  // ---------------------------------------------------------------------------
  // Eye pipelines
  // ---------------------------------------------------------------------------
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    vgm_eye #(
      .EYE(1'(eye))
    ) u_eye (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .regs_eye_cfg           (regs_eye_cfg[eye]),
      .regs_eye_flip_arm      (regs_eye_flip_arm[eye]),
      .eye_regs_rollover      (eye_regs_rollover[eye]),
      .eye_regs_flip_band     (eye_regs_flip_band[eye]),
      .eye_regs_flip_pending  (eye_regs_flip_pending[eye]),
      .eye_regs_event         (eye_unit_event[eye]),
      .eye_regs_frame_crc     (eye_regs_frame_crc[eye]),
      .eye_pose_job_valid     (eye_pose_job_valid[eye]),
      .eye_pose_job           (eye_pose_job[eye]),
      .eye_pose_next_band     (eye_pose_next_band[eye]),
      .eye_pose_num_bands     (eye_pose_num_bands[eye]),
      .eye_pose_flip_valid    (eye_pose_flip_valid[eye]),
      .eye_pose_flip_band     (eye_pose_flip_band[eye]),
      .pose_eye_line_valid    (pose_eye_line_valid[eye]),
      .eye_pose_line_ready    (eye_pose_line_ready[eye]),
      .pose_eye_line          (pose_eye_line[eye]),
      .pose_eye_peek_valid    (pose_eye_peek_valid[eye]),
      .pose_eye_peek_hom      (pose_eye_peek_hom[eye]),
      .pose_eye_flip_valid    (pose_eye_flip_valid[eye]),
      .pose_eye_flip_hom      (pose_eye_flip_hom[eye]),
      .pose_eye_flip_new      (pose_eye_flip_new[eye]),
      .eye_axi_fill_valid     (eye_axi_fill_valid[eye]),
      .axi_eye_fill_ready     (axi_eye_fill_ready[eye]),
      .eye_axi_fill           (eye_axi_fill[eye]),
      .axi_eye_fill_beat_valid(axi_eye_fill_beat_valid[eye]),
      .axi_eye_fill_beat      (axi_eye_fill_beat[eye]),
      .eye_axi_mesh_valid     (eye_axi_mesh_valid[eye]),
      .axi_eye_mesh_ready     (axi_eye_mesh_ready[eye]),
      .eye_axi_mesh           (eye_axi_mesh[eye]),
      .axi_eye_mesh_beat_valid(axi_eye_mesh_beat_valid[eye]),
      .axi_eye_mesh_beat      (axi_eye_mesh_beat[eye]),
      .eye_axi_slack          (eye_axi_slack[eye]),
      .m_axis_tvalid          (eye_axis_tvalid[eye]),
      .m_axis_tready          (eye_axis_tready[eye]),
      .m_axis_tdata           (eye_axis_tdata[eye]),
      .m_axis_tkeep           (eye_axis_tkeep[eye]),
      .m_axis_tlast           (eye_axis_tlast[eye]),
      .m_axis_tuser           (eye_axis_tuser[eye]),
      .eye_stats              (eye_stats[eye]),
      .eye_flip_stats         (eye_flip_stats[eye])
    );

    always_comb begin
      eye_regs_event[eye]               = eye_unit_event[eye];
      eye_regs_event[eye].pose_rejected = pose_regs_reject[eye];
    end
  end

  // ---------------------------------------------------------------------------
  // Panel streams
  // ---------------------------------------------------------------------------
  assign m_axis_eye0_tvalid = eye_axis_tvalid[0];
  assign m_axis_eye0_tdata  = eye_axis_tdata[0];
  assign m_axis_eye0_tkeep  = eye_axis_tkeep[0];
  assign m_axis_eye0_tlast  = eye_axis_tlast[0];
  assign m_axis_eye0_tuser  = eye_axis_tuser[0];
  assign eye_axis_tready[0] = m_axis_eye0_tready;

  assign m_axis_eye1_tvalid = eye_axis_tvalid[1];
  assign m_axis_eye1_tdata  = eye_axis_tdata[1];
  assign m_axis_eye1_tkeep  = eye_axis_tkeep[1];
  assign m_axis_eye1_tlast  = eye_axis_tlast[1];
  assign m_axis_eye1_tuser  = eye_axis_tuser[1];
  assign eye_axis_tready[1] = m_axis_eye1_tready;

`ifdef VGM_STATS
  assign stat_eye0_pair_offered = eye_stats[0].pair_offered;
  assign stat_eye0_pair_taken   = eye_stats[0].pair_accepted;
  assign stat_eye0_lb_blocked   = eye_stats[0].lb_blocked;
  assign stat_eye1_pair_offered = eye_stats[1].pair_offered;
  assign stat_eye1_pair_taken   = eye_stats[1].pair_accepted;
  assign stat_eye1_lb_blocked   = eye_stats[1].lb_blocked;

  // One count per probe taken, each of up to twelve tiles
  assign stat_eye0_probe_tiles  = 3'(eye_stats[0].probe_issued);
  assign stat_eye1_probe_tiles  = 3'(eye_stats[1].probe_issued);
  assign stat_eye0_rid_busy     = eye_stats[0].rid_busy;
  assign stat_eye1_rid_busy     = eye_stats[1].rid_busy;
  assign stat_eye0_slot_busy    = eye_stats[0].slot_busy;
  assign stat_eye1_slot_busy    = eye_stats[1].slot_busy;
  assign stat_eye0_slot_wait    = eye_stats[0].slot_wait;
  assign stat_eye1_slot_wait    = eye_stats[1].slot_wait;
  assign stat_eye0_data_cycle   = eye_stats[0].data_cycle;
  assign stat_eye1_data_cycle   = eye_stats[1].data_cycle;
`else
  // Statistics reach the ports of a performance build only
  eye_stats_t [NUM_EYES-1:0] unused_stats;
  assign unused_stats = eye_stats;
`endif

  // ---------------------------------------------------------------------------
  // Flip prefetch statistics
  // ---------------------------------------------------------------------------
`ifdef VGM_STATS
  assign stat_eye0_flip = eye_flip_stats[0];
  assign stat_eye1_flip = eye_flip_stats[1];
`else
  flip_stats_t [NUM_EYES-1:0] unused_flip_stats;
  assign unused_flip_stats = eye_flip_stats;
`endif

endmodule
