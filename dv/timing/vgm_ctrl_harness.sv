// =============================================================================
// vgm_ctrl_harness.sv : register block and both timing units together
// =============================================================================
module vgm_ctrl_harness
  import vgm_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                                    s_axil_awvalid,
  output logic                                    s_axil_awready,
  input  logic         [        11:0]             s_axil_awaddr,
  input  logic                                    s_axil_wvalid,
  output logic                                    s_axil_wready,
  input  logic         [        31:0]             s_axil_wdata,
  input  logic         [         3:0]             s_axil_wstrb,
  output logic                                    s_axil_bvalid,
  input  logic                                    s_axil_bready,
  output logic         [         1:0]             s_axil_bresp,
  input  logic                                    s_axil_arvalid,
  output logic                                    s_axil_arready,
  input  logic         [        11:0]             s_axil_araddr,
  output logic                                    s_axil_rvalid,
  input  logic                                    s_axil_rready,
  output logic         [        31:0]             s_axil_rdata,
  output logic         [         1:0]             s_axil_rresp,
  output logic                                    irq,
  output logic         [NUM_EYES-1:0]             timing_job_valid,
  output band_job_t    [NUM_EYES-1:0]             timing_job,
  output logic         [NUM_EYES-1:0][BAND_W-1:0] timing_num_bands,
  output logic         [NUM_EYES-1:0]             timing_rollover,
  output frame_cfg_t   [NUM_EYES-1:0]             timing_frame_cfg,
  output logic         [NUM_EYES-1:0]             timing_slot_valid,
  output encode_slot_t [NUM_EYES-1:0]             timing_slot,
  output logic         [NUM_EYES-1:0]             timing_flip_valid,
  output logic         [NUM_EYES-1:0][BAND_W-1:0] timing_flip_band,
  output logic         [NUM_EYES-1:0]             regs_pose_enable
);

  eye_cfg_t   [NUM_EYES-1:0]              regs_eye_cfg;
  logic       [NUM_EYES-1:0]              regs_eye_flip_arm;
  logic       [NUM_EYES-1:0][ BAND_W-1:0] eye_regs_flip_band;
  logic       [NUM_EYES-1:0]              eye_regs_flip_pending;
  eye_event_t [NUM_EYES-1:0]              eye_regs_event;

  // Outputs of the timing units that this harness leaves unused
  /* verilator lint_off UNUSEDSIGNAL */
  src_desc_t  [NUM_EYES-1:0]              timing_flip_src;
  logic       [NUM_EYES-1:0][ BAND_W-1:0] timing_next_band;
  logic       [NUM_EYES-1:0]              timing_vblank_start;
  logic       [NUM_EYES-1:0][SLACK_W-1:0] timing_axi_slack;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_regs u_regs (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awprot        (3'b000),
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
    .s_axil_arprot        (3'b000),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .irq                  (irq),
    .regs_eye_cfg         (regs_eye_cfg),
    .regs_eye_flip_arm    (regs_eye_flip_arm),
    .regs_pose_enable     (regs_pose_enable),
    .eye_regs_rollover    (timing_rollover),
    .eye_regs_flip_band   (eye_regs_flip_band),
    .eye_regs_flip_pending(eye_regs_flip_pending),
    .eye_regs_event       (eye_regs_event),
    .eye_regs_frame_crc   ('0)
  );

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    logic timing_flip_replaced;

    vgm_timing u_timing (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_timing_cfg          (regs_eye_cfg[eye]),
      .regs_timing_flip_arm     (regs_eye_flip_arm[eye]),
      .timing_regs_flip_band    (eye_regs_flip_band[eye]),
      .timing_regs_flip_pending (eye_regs_flip_pending[eye]),
      .timing_regs_flip_replaced(timing_flip_replaced),
      .timing_flip_valid        (timing_flip_valid[eye]),
      .timing_flip_band         (timing_flip_band[eye]),
      .timing_flip_src          (timing_flip_src[eye]),
      .timing_job_valid         (timing_job_valid[eye]),
      .timing_job               (timing_job[eye]),
      .timing_next_band         (timing_next_band[eye]),
      .timing_num_bands         (timing_num_bands[eye]),
      .timing_rollover          (timing_rollover[eye]),
      .timing_frame_cfg         (timing_frame_cfg[eye]),
      .timing_slot_valid        (timing_slot_valid[eye]),
      .timing_slot              (timing_slot[eye]),
      .timing_vblank_start      (timing_vblank_start[eye]),
      .timing_vblank_tag        (),
      .coord_timing_line_valid  (1'b0),
      .coord_timing_line        ('0),
      .timing_axi_slack         (timing_axi_slack[eye])
    );

    always_comb begin
      eye_regs_event[eye]               = '0;
      eye_regs_event[eye].flip_replaced = timing_flip_replaced;
    end
  end

endmodule
