// =============================================================================
// vgm_regs.sv : AXI4-Lite control, status and counter registers
// =============================================================================
module vgm_regs
  import vgm_pkg::*;
(
  input  logic                                  clk,
  // The bound checker samples rst_n in disable iff, which Verilator counts as
  // a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                  rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                  s_axil_awvalid,
  output logic                                  s_axil_awready,
  // Byte address bits 1:0 are ignored because every register is a word.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       [        11:0]             s_axil_awaddr,
  /* verilator lint_on UNUSEDSIGNAL */
  // Protection bits carry no meaning for this block.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       [         2:0]             s_axil_awprot,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                  s_axil_wvalid,
  output logic                                  s_axil_wready,
  input  logic       [        31:0]             s_axil_wdata,
  input  logic       [         3:0]             s_axil_wstrb,
  output logic                                  s_axil_bvalid,
  input  logic                                  s_axil_bready,
  output logic       [         1:0]             s_axil_bresp,
  input  logic                                  s_axil_arvalid,
  output logic                                  s_axil_arready,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       [        11:0]             s_axil_araddr,
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       [         2:0]             s_axil_arprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                  s_axil_rvalid,
  input  logic                                  s_axil_rready,
  output logic       [        31:0]             s_axil_rdata,
  output logic       [         1:0]             s_axil_rresp,
  output logic                                  irq,
  output eye_cfg_t   [NUM_EYES-1:0]             regs_eye_cfg,
  output logic       [NUM_EYES-1:0]             regs_eye_flip_arm,
  input  logic       [NUM_EYES-1:0][BAND_W-1:0] eye_regs_flip_band,
  input  logic       [NUM_EYES-1:0]             eye_regs_flip_pending,
  input  eye_event_t [NUM_EYES-1:0]             eye_regs_event,
  input  logic       [NUM_EYES-1:0][      31:0] eye_regs_frame_crc
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W_AXIL = 12;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned IRQ_W = 10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [31:0] ID_VALUE = 32'h5647_4D4C;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] W_MIN_RESET = 32'h0000_1000;

  // Global word indices
  localparam logic [INDEX_W-1:0] G_ID = 6'h00;
  localparam logic [INDEX_W-1:0] G_VERSION = 6'h01;
  localparam logic [INDEX_W-1:0] G_CTRL = 6'h02;
  localparam logic [INDEX_W-1:0] G_STATUS = 6'h03;
  localparam logic [INDEX_W-1:0] G_IRQ_STATUS = 6'h04;
  localparam logic [INDEX_W-1:0] G_IRQ_ENABLE = 6'h05;
  localparam logic [INDEX_W-1:0] G_EPOCH = 6'h06;
  localparam logic [INDEX_W-1:0] G_COMMIT_ERRORS = 6'h07;
  localparam logic [INDEX_W-1:0] G_W_MIN = 6'h08;

  // Eye word indices, RW registers first
  localparam int unsigned EYE_RW_NUM = 17;
  localparam logic [INDEX_W-1:0] E_EYE_CTRL = 6'h00;
  localparam logic [INDEX_W-1:0] E_H_TOTAL = 6'h01;
  localparam logic [INDEX_W-1:0] E_V_TOTAL_90 = 6'h02;
  localparam logic [INDEX_W-1:0] E_V_TOTAL_72 = 6'h03;
  localparam logic [INDEX_W-1:0] E_ACTIVE = 6'h04;
  localparam logic [INDEX_W-1:0] E_JOB_LEAD = 6'h05;
  localparam logic [INDEX_W-1:0] E_SRC_SIZE = 6'h06;
  localparam logic [INDEX_W-1:0] E_SRC_PITCH = 6'h07;
  localparam logic [INDEX_W-1:0] E_BUF_BASE_LO = 6'h08;
  localparam logic [INDEX_W-1:0] E_BUF_BASE_HI = 6'h09;
  localparam logic [INDEX_W-1:0] E_MESH_BASE_LO = 6'h0A;
  localparam logic [INDEX_W-1:0] E_MESH_BASE_HI = 6'h0B;
  localparam logic [INDEX_W-1:0] E_MESH_PITCH = 6'h0C;
  localparam logic [INDEX_W-1:0] E_LIVE_CTRL = 6'h0D;
  localparam logic [INDEX_W-1:0] E_BORDER_COLOR = 6'h0E;
  localparam logic [INDEX_W-1:0] E_FLIP_LEAD = 6'h0F;
  localparam logic [INDEX_W-1:0] E_LOOKAHEAD = 6'h10;
  localparam logic [INDEX_W-1:0] E_FLIP_STATUS = 6'h11;
  localparam logic [INDEX_W-1:0] E_COUNTER_FIRST = 6'h12;
  localparam logic [INDEX_W-1:0] E_FRAME_CRC = 6'h17;
  localparam logic [INDEX_W-1:0] E_FRAME_COUNT = 6'h18;

  // Eye counters in address order
  localparam int unsigned COUNTER_NUM = 5;
  localparam int unsigned CNT_MISSED = 0;
  localparam int unsigned CNT_POSE = 1;
  localparam int unsigned CNT_FILL = 2;
  localparam int unsigned CNT_MESH = 3;
  localparam int unsigned CNT_FLIP_REPL = 4;

  localparam logic [31:0] EYE_RW_RESET[EYE_RW_NUM] = '{
      32'h0000_0000,
      32'h0000_0681,
      32'h0000_08AE,
      32'h0000_0ADA,
      32'h0870_0870,
      32'h0000_09C4,
      32'h0A8C_0A8C,
      32'h0000_02A3,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0460,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_D020,
      32'h0000_0003
  };

  localparam logic [31:0] EYE_RW_MASK[EYE_RW_NUM] = '{
      32'h0000_0003,
      32'h0000_0FFF,
      32'h0000_0FFF,
      32'h0000_0FFF,
      32'h0FFF_0FFF,
      32'h0000_FFFF,
      32'h0FFF_0FFF,
      32'h0000_FFFF,
      32'hFFFF_FFC0,
      32'h0000_00FF,
      32'hFFFF_FFE0,
      32'h0000_00FF,
      32'h0000_FFE0,
      32'h0000_0003,
      32'h3FFF_FFFF,
      32'h00FF_FFFF,
      32'h0000_000F
  };

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                global_sel;
    logic [NUM_EYES-1:0] eye_sel;
    logic [INDEX_W-1:0]  index;
    logic                mapped;
  } reg_addr_t;

  function automatic reg_addr_t decode(input logic [ADDR_W_AXIL-1:2] word);
    reg_addr_t result;
    result            = '0;
    result.index      = word[7:2];
    result.global_sel = (word[11:8] == 4'h0);
    for (int e = 0; e < NUM_EYES; e++) begin
      result.eye_sel[e] = (word[11:8] == 4'(e + 1));
    end
    result.mapped = (result.global_sel && (result.index <= G_W_MIN)) ||
                    ((|result.eye_sel) && (result.index <= E_FRAME_COUNT));
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  logic                        aw_hold_q;
  logic      [ADDR_W_AXIL-1:2] aw_addr_q;
  logic                        w_hold_q;
  logic      [           31:0] w_data_q;
  logic      [            3:0] w_strb_q;
  logic                        awready_q;
  logic                        wready_q;
  logic                        bvalid_q;
  logic      [            1:0] bresp_q;

  logic                        aw_take;
  logic                        w_take;
  logic                        aw_have;
  logic                        w_have;
  logic                        wr_fire;
  logic                        aw_hold_d;
  logic                        w_hold_d;
  logic      [ADDR_W_AXIL-1:2] wr_addr;
  logic      [           31:0] wr_data;
  logic      [            3:0] wr_strb;
  logic      [           31:0] wr_byte_mask;
  reg_addr_t                   wr_dec;

  assign aw_take = s_axil_awvalid && awready_q;
  assign w_take = s_axil_wvalid && wready_q;
  assign aw_have = aw_hold_q || aw_take;
  assign w_have = w_hold_q || w_take;
  assign wr_fire = aw_have && w_have && (!bvalid_q || s_axil_bready);

  assign aw_hold_d = aw_have && !wr_fire;
  assign w_hold_d = w_have && !wr_fire;

  assign wr_addr = aw_hold_q ? aw_addr_q : s_axil_awaddr[ADDR_W_AXIL-1:2];
  assign wr_data = w_hold_q ? w_data_q : s_axil_wdata;
  assign wr_strb = w_hold_q ? w_strb_q : s_axil_wstrb;
  assign wr_dec = decode(wr_addr);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_byte_mask[8*b+:8] = {8{wr_strb[b]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_hold_q <= 1'b0;
      w_hold_q  <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      aw_hold_q <= aw_hold_d;
      w_hold_q  <= w_hold_d;
      awready_q <= !aw_hold_d;
      wready_q  <= !w_hold_d;
      if (wr_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_dec.mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr[ADDR_W_AXIL-1:2];
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign s_axil_awready = awready_q;
  assign s_axil_wready  = wready_q;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  // Write strobes per register
  logic wr_global;
  logic wr_ctrl;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_w_min;
  logic [NUM_EYES-1:0] wr_eye;

  assign wr_global     = wr_fire && wr_dec.global_sel;
  assign wr_ctrl       = wr_global && (wr_dec.index == G_CTRL);
  assign wr_irq_status = wr_global && (wr_dec.index == G_IRQ_STATUS);
  assign wr_irq_enable = wr_global && (wr_dec.index == G_IRQ_ENABLE);
  assign wr_w_min      = wr_global && (wr_dec.index == G_W_MIN);
  assign wr_eye        = {NUM_EYES{wr_fire}} & wr_dec.eye_sel;

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic [     31:0] w_min_q;
  logic [     31:0] epoch_q;
  logic             commit_done_q;
  logic             commit_fire;
  logic             irq_q;

  // The shadow and pending banks are not built, so a commit completes at once.
  assign commit_fire = wr_ctrl && wr_strb[0] && wr_data[0];

  always_comb begin
    irq_event = '0;
    for (int e = 0; e < NUM_EYES; e++) begin
      irq_event[0+e] = eye_regs_event[e].line_missed;
      irq_event[2+e] = eye_regs_event[e].pose_rejected;
      irq_event[4+e] = eye_regs_event[e].fill_error;
      irq_event[6+e] = eye_regs_event[e].mesh_error;
    end
    irq_event[8] = commit_fire;
    irq_event[9] = 1'b0;
  end

  assign irq_clear = wr_irq_status ? (wr_data[IRQ_W-1:0] & wr_byte_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q  <= '0;
      irq_status_q  <= '0;
      w_min_q       <= W_MIN_RESET;
      epoch_q       <= '0;
      commit_done_q <= 1'b0;
      irq_q         <= 1'b0;
    end else begin
      if (wr_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~wr_byte_mask[IRQ_W-1:0]) |
                        (wr_data[IRQ_W-1:0] & wr_byte_mask[IRQ_W-1:0]);
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      if (wr_w_min) begin
        w_min_q <= (w_min_q & ~wr_byte_mask) | (wr_data & wr_byte_mask);
      end
      if (commit_fire) begin
        epoch_q       <= epoch_q + 1'b1;
        commit_done_q <= 1'b1;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Eye registers
  // ---------------------------------------------------------------------------
  logic [NUM_EYES-1:0][ EYE_RW_NUM-1:0][31:0] eye_rw_q;
  logic [NUM_EYES-1:0][COUNTER_NUM-1:0][31:0] eye_count_q;
  logic [NUM_EYES-1:0][COUNTER_NUM-1:0]       eye_count_event;
  logic [NUM_EYES-1:0][           31:0]       frame_count_q;
  logic [NUM_EYES-1:0][           31:0]       frame_crc_q;
  logic [NUM_EYES-1:0]                        flip_arm_q;
  logic [NUM_EYES-1:0]                        wr_count_clear;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      eye_count_event[e][CNT_MISSED] = eye_regs_event[e].line_missed;
      eye_count_event[e][CNT_POSE] = eye_regs_event[e].pose_rejected;
      eye_count_event[e][CNT_FILL] = eye_regs_event[e].fill_error;
      eye_count_event[e][CNT_MESH] = eye_regs_event[e].mesh_error;
      eye_count_event[e][CNT_FLIP_REPL] = eye_regs_event[e].flip_replaced;
      wr_count_clear[e] = wr_eye[e] &&
                          (wr_dec.index >= E_COUNTER_FIRST) &&
                          (wr_dec.index < E_COUNTER_FIRST + INDEX_W'(COUNTER_NUM));
    end
  end

  // RW registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_EYES; e++) begin
        for (int i = 0; i < EYE_RW_NUM; i++) begin
          eye_rw_q[e][i] <= EYE_RW_RESET[i];
        end
      end
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        for (int i = 0; i < EYE_RW_NUM; i++) begin
          if (wr_eye[e] && (wr_dec.index == INDEX_W'(i))) begin
            eye_rw_q[e][i] <= (eye_rw_q[e][i] & ~(wr_byte_mask & EYE_RW_MASK[i])) |
                              (wr_data & wr_byte_mask & EYE_RW_MASK[i]);
          end
        end
      end
    end
  end

  // Counters and flip arm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_count_q   <= '0;
      frame_count_q <= '0;
      frame_crc_q   <= '0;
      flip_arm_q    <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        for (int c = 0; c < COUNTER_NUM; c++) begin
          if (wr_count_clear[e] && (wr_dec.index == E_COUNTER_FIRST + INDEX_W'(c))) begin
            eye_count_q[e][c] <= '0;
          end else if (eye_count_event[e][c] && !(&eye_count_q[e][c])) begin
            eye_count_q[e][c] <= eye_count_q[e][c] + 1'b1;
          end
        end
        if (eye_regs_event[e].frame_done && !(&frame_count_q[e])) begin
          frame_count_q[e] <= frame_count_q[e] + 1'b1;
        end
        if (eye_regs_event[e].frame_done) begin
          frame_crc_q[e] <= eye_regs_frame_crc[e];
        end
        flip_arm_q[e] <= wr_eye[e] && (wr_dec.index == E_BUF_BASE_HI);
      end
    end
  end

  assign regs_eye_flip_arm = flip_arm_q;

  // Configuration to the eyes
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      regs_eye_cfg[e].enable = eye_rw_q[e][E_EYE_CTRL][0];
      regs_eye_cfg[e].border_mode = eye_rw_q[e][E_EYE_CTRL][1];
      regs_eye_cfg[e].bpp10 = eye_rw_q[e][E_LIVE_CTRL][0];
      regs_eye_cfg[e].refresh72 = eye_rw_q[e][E_LIVE_CTRL][1];
      regs_eye_cfg[e].h_total = eye_rw_q[e][E_H_TOTAL][LINE_W-1:0];
      regs_eye_cfg[e].v_total_90 = eye_rw_q[e][E_V_TOTAL_90][LINE_W-1:0];
      regs_eye_cfg[e].v_total_72 = eye_rw_q[e][E_V_TOTAL_72][LINE_W-1:0];
      regs_eye_cfg[e].h_active = eye_rw_q[e][E_ACTIVE][LINE_W-1:0];
      regs_eye_cfg[e].v_active = eye_rw_q[e][E_ACTIVE][16+:LINE_W];
      regs_eye_cfg[e].job_lead = eye_rw_q[e][E_JOB_LEAD][15:0];
      regs_eye_cfg[e].flip_lead = eye_rw_q[e][E_FLIP_LEAD][23:0];
      regs_eye_cfg[e].lookahead_lines = eye_rw_q[e][E_LOOKAHEAD][3:0];
      regs_eye_cfg[e].src_width = eye_rw_q[e][E_SRC_SIZE][LINE_W-1:0];
      regs_eye_cfg[e].src_height = eye_rw_q[e][E_SRC_SIZE][16+:LINE_W];
      regs_eye_cfg[e].src_pitch = eye_rw_q[e][E_SRC_PITCH][15:0];
      regs_eye_cfg[e].buf_base = {
        eye_rw_q[e][E_BUF_BASE_HI][7:0], eye_rw_q[e][E_BUF_BASE_LO][31:6]
      };
      regs_eye_cfg[e].mesh_base = {
        eye_rw_q[e][E_MESH_BASE_HI][7:0], eye_rw_q[e][E_MESH_BASE_LO][31:5]
      };
      regs_eye_cfg[e].mesh_pitch = {eye_rw_q[e][E_MESH_PITCH][15:5], 5'b0};
      regs_eye_cfg[e].border_color = eye_rw_q[e][E_BORDER_COLOR][RGB_W-1:0];
      regs_eye_cfg[e].w_min = w_min_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  logic                        ar_hold_q;
  logic      [ADDR_W_AXIL-1:2] ar_addr_q;
  logic                        arready_q;
  logic                        rvalid_q;
  logic      [           31:0] rdata_q;
  logic      [            1:0] rresp_q;

  logic                        ar_take;
  logic                        ar_have;
  logic                        rd_fire;
  logic                        ar_hold_d;
  logic      [ADDR_W_AXIL-1:2] rd_addr;
  reg_addr_t                   rd_dec;
  logic      [           31:0] rd_value;
  logic      [            2:0] rd_count_index;

  assign ar_take   = s_axil_arvalid && arready_q;
  assign ar_have   = ar_hold_q || ar_take;
  assign rd_fire   = ar_have && (!rvalid_q || s_axil_rready);
  assign ar_hold_d = ar_have && !rd_fire;
  assign rd_addr   = ar_hold_q ? ar_addr_q : s_axil_araddr[ADDR_W_AXIL-1:2];
  assign rd_dec    = decode(rd_addr);

  assign rd_count_index = 3'(rd_dec.index - E_COUNTER_FIRST);

  // Read mux
  always_comb begin
    rd_value = '0;
    if (rd_dec.global_sel) begin
      unique case (rd_dec.index)
        G_ID:            rd_value = ID_VALUE;
        G_VERSION:       rd_value = VERSION_VALUE;
        G_STATUS:        rd_value = {30'b0, commit_done_q, 1'b0};
        G_IRQ_STATUS:    rd_value = {{(32 - IRQ_W) {1'b0}}, irq_status_q};
        G_IRQ_ENABLE:    rd_value = {{(32 - IRQ_W) {1'b0}}, irq_enable_q};
        G_EPOCH:         rd_value = epoch_q;
        G_COMMIT_ERRORS: rd_value = '0;
        G_W_MIN:         rd_value = w_min_q;
        default:         rd_value = '0;
      endcase
    end
    for (int e = 0; e < NUM_EYES; e++) begin
      if (rd_dec.eye_sel[e]) begin
        if (rd_dec.index < INDEX_W'(EYE_RW_NUM)) begin
          rd_value = eye_rw_q[e][rd_dec.index[4:0]];
        end else if (rd_dec.index == E_FLIP_STATUS) begin
          rd_value = {23'b0, eye_regs_flip_pending[e], eye_regs_flip_band[e]};
        end else if (rd_dec.index < E_FRAME_CRC) begin
          rd_value = eye_count_q[e][rd_count_index];
        end else if (rd_dec.index == E_FRAME_CRC) begin
          rd_value = frame_crc_q[e];
        end else if (rd_dec.index == E_FRAME_COUNT) begin
          rd_value = frame_count_q[e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_hold_q <= 1'b0;
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RESP_OKAY;
    end else begin
      ar_hold_q <= ar_hold_d;
      arready_q <= !ar_hold_d;
      if (rd_fire) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_dec.mapped ? rd_value : '0;
        rresp_q  <= rd_dec.mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr[ADDR_W_AXIL-1:2];
    end
  end

  assign s_axil_arready = arready_q;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;

endmodule
