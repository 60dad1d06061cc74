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
  output logic       [NUM_EYES-1:0]             regs_pose_enable,
  input  logic       [NUM_EYES-1:0]             eye_regs_rollover,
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
  localparam logic [INDEX_W-1:0] E_FRAME_CRC = 6'h17;
  localparam logic [INDEX_W-1:0] E_FRAME_COUNT = 6'h18;
  localparam logic [INDEX_W-1:0] E_DROPPED_FRAMES = 6'h1A;

  // Eye counters in address order
  localparam int unsigned COUNTER_NUM = 7;
  localparam int unsigned CNT_MISSED = 0;
  localparam int unsigned CNT_POSE = 1;
  localparam int unsigned CNT_FILL = 2;
  localparam int unsigned CNT_MESH = 3;
  localparam int unsigned CNT_FLIP_REPL = 4;
  localparam int unsigned CNT_POISONED = 5;
  localparam int unsigned CNT_DROPPED = 6;
  localparam logic [INDEX_W-1:0] COUNTER_INDEX[COUNTER_NUM] = '{
      6'h12,
      6'h13,
      6'h14,
      6'h15,
      6'h16,
      6'h19,
      6'h1A
  };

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
      32'h0000_0000,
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
                    ((|result.eye_sel) && (result.index <= E_DROPPED_FRAMES));
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  // The ready outputs rise one cycle after the release, so a release that
  // reaches some flops a cycle late cannot split a first-cycle handshake.
  logic reset_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  logic                        aw_hold_q;
  logic      [ADDR_W_AXIL-1:2] aw_addr_q;
  logic                        w_hold_q;
  logic      [           31:0] w_data_q;
  logic      [            3:0] w_strb_q;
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
  logic                        commit_reject;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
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
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      aw_hold_q <= aw_hold_d;
      w_hold_q  <= w_hold_d;
      if (wr_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= (wr_dec.mapped && !commit_reject) ? RESP_OKAY : RESP_SLVERR;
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

  assign s_axil_awready = reset_done_q && !aw_hold_q;
  assign s_axil_wready  = reset_done_q && !w_hold_q;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  // Write strobes per register
  logic                wr_global;
  logic                wr_ctrl;
  logic                wr_irq_status;
  logic                wr_irq_enable;
  logic                wr_commit_errors;
  logic                wr_w_min;
  logic [NUM_EYES-1:0] wr_eye;

  assign wr_global        = wr_fire && wr_dec.global_sel;
  assign wr_ctrl          = wr_global && (wr_dec.index == G_CTRL);
  assign wr_irq_status    = wr_global && (wr_dec.index == G_IRQ_STATUS);
  assign wr_irq_enable    = wr_global && (wr_dec.index == G_IRQ_ENABLE);
  assign wr_commit_errors = wr_global && (wr_dec.index == G_COMMIT_ERRORS);
  assign wr_w_min         = wr_global && (wr_dec.index == G_W_MIN);
  assign wr_eye           = {NUM_EYES{wr_fire}} & wr_dec.eye_sel;

  // ---------------------------------------------------------------------------
  // Shadowed bank of one eye
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              enable;
    logic              border_mode;
    logic [LINE_W-1:0] h_total;
    logic [LINE_W-1:0] v_total_90;
    logic [LINE_W-1:0] v_total_72;
    logic [LINE_W-1:0] h_active;
    logic [LINE_W-1:0] v_active;
    logic [15:0]       job_lead;
    logic [23:0]       flip_lead;
    logic [3:0]        lookahead_lines;
    logic [LINE_W-1:0] src_width;
    logic [LINE_W-1:0] src_height;
    logic [15:0]       src_pitch;
    logic [15:5]       mesh_pitch;
    logic [31:0]       w_min;
  } bank_t;

  localparam int unsigned BANK_W = $bits(bank_t);
  localparam int unsigned BANK_ENABLE_BIT = BANK_W - 1;

  typedef logic [EYE_RW_NUM-1:0][31:0] eye_words_t;

  function automatic bank_t bank_of(input eye_words_t words, input logic [31:0] w_min);
    bank_t bank;
    bank.enable          = words[E_EYE_CTRL][0];
    bank.border_mode     = words[E_EYE_CTRL][1];
    bank.h_total         = words[E_H_TOTAL][LINE_W-1:0];
    bank.v_total_90      = words[E_V_TOTAL_90][LINE_W-1:0];
    bank.v_total_72      = words[E_V_TOTAL_72][LINE_W-1:0];
    bank.h_active        = words[E_ACTIVE][LINE_W-1:0];
    bank.v_active        = words[E_ACTIVE][16+:LINE_W];
    bank.job_lead        = words[E_JOB_LEAD][15:0];
    bank.flip_lead       = words[E_FLIP_LEAD][23:0];
    bank.lookahead_lines = words[E_LOOKAHEAD][3:0];
    bank.src_width       = words[E_SRC_SIZE][LINE_W-1:0];
    bank.src_height      = words[E_SRC_SIZE][16+:LINE_W];
    bank.src_pitch       = words[E_SRC_PITCH][15:0];
    bank.mesh_pitch      = words[E_MESH_PITCH][15:5];
    bank.w_min           = w_min;
    return bank;
  endfunction

  function automatic eye_words_t eye_words_reset();
    eye_words_t words;
    for (int i = 0; i < EYE_RW_NUM; i++) begin
      words[i] = EYE_RW_RESET[i];
    end
    return words;
  endfunction

  localparam bank_t BANK_RESET_EYE = bank_of(eye_words_reset(), W_MIN_RESET);

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic [     31:0] w_min_q;
  logic [     31:0] commit_errors_q;
  logic             commit_done_q;
  logic             commit_fire;
  logic             commit_pending;
  logic             commit_applied;
  logic [     31:0] epoch;
  logic             irq_q;

  assign commit_fire = wr_ctrl && wr_strb[0] && wr_data[0];

  always_comb begin
    irq_event = '0;
    for (int e = 0; e < NUM_EYES; e++) begin
      irq_event[0+e] = eye_regs_event[e].line_missed;
      irq_event[2+e] = eye_regs_event[e].pose_rejected;
      irq_event[4+e] = eye_regs_event[e].fill_error;
      irq_event[6+e] = eye_regs_event[e].mesh_error;
    end
    irq_event[8] = commit_applied;
    irq_event[9] = commit_reject;
  end

  assign irq_clear = wr_irq_status ? (wr_data[IRQ_W-1:0] & wr_byte_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q    <= '0;
      irq_status_q    <= '0;
      w_min_q         <= W_MIN_RESET;
      commit_errors_q <= '0;
      commit_done_q   <= 1'b0;
      irq_q           <= 1'b0;
    end else begin
      if (wr_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~wr_byte_mask[IRQ_W-1:0]) |
                        (wr_data[IRQ_W-1:0] & wr_byte_mask[IRQ_W-1:0]);
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      if (wr_w_min) begin
        w_min_q <= (w_min_q & ~wr_byte_mask) | (wr_data & wr_byte_mask);
      end
      if (wr_commit_errors) begin
        commit_errors_q <= '0;
      end else if (commit_reject && !(&commit_errors_q)) begin
        commit_errors_q <= commit_errors_q + 1'b1;
      end
      if (commit_applied) begin
        commit_done_q <= 1'b1;
      end else if (commit_fire && !commit_pending) begin
        commit_done_q <= 1'b0;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Eye registers
  // ---------------------------------------------------------------------------
  logic [NUM_EYES-1:0][ EYE_RW_NUM-1:0][      31:0] eye_rw_q;
  logic [NUM_EYES-1:0][           31:0]             wr_rw_merged;
  logic [NUM_EYES-1:0][COUNTER_NUM-1:0][      31:0] eye_count_q;
  logic [NUM_EYES-1:0][COUNTER_NUM-1:0][LINE_W-1:0] eye_count_step;
  logic [NUM_EYES-1:0][COUNTER_NUM-1:0]             eye_count_clear;
  logic [NUM_EYES-1:0][           31:0]             frame_count_q;
  logic [NUM_EYES-1:0][           31:0]             frame_crc_q;
  logic [NUM_EYES-1:0]                              flip_arm_q;
  logic [NUM_EYES-1:0][LINE_ADDR_W-1:0]             buf_base_q;
  logic [NUM_EYES-1:0][     ADDR_W-6:0]             mesh_base_q;

  // Addressed RW word after the write, byte strobes and field masks applied
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      wr_rw_merged[e] = '0;
      for (int i = 0; i < EYE_RW_NUM; i++) begin
        if (wr_dec.index == INDEX_W'(i)) begin
          wr_rw_merged[e] = (eye_rw_q[e][i] & ~(wr_byte_mask & EYE_RW_MASK[i])) |
                            (wr_data & wr_byte_mask & EYE_RW_MASK[i]);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      eye_count_step[e][CNT_MISSED]    = LINE_W'(eye_regs_event[e].line_missed);
      eye_count_step[e][CNT_POSE]      = LINE_W'(eye_regs_event[e].pose_rejected);
      eye_count_step[e][CNT_FILL]      = LINE_W'(eye_regs_event[e].fill_error);
      eye_count_step[e][CNT_MESH]      = LINE_W'(eye_regs_event[e].mesh_error);
      eye_count_step[e][CNT_FLIP_REPL] = LINE_W'(eye_regs_event[e].flip_replaced);
      eye_count_step[e][CNT_POISONED]  = eye_regs_event[e].poisoned_pixels;
      eye_count_step[e][CNT_DROPPED]   = LINE_W'(eye_regs_event[e].frame_dropped);
      for (int c = 0; c < COUNTER_NUM; c++) begin
        eye_count_clear[e][c] = wr_eye[e] && (wr_dec.index == COUNTER_INDEX[c]);
      end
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
            eye_rw_q[e][i] <= wr_rw_merged[e];
          end
        end
      end
    end
  end

  // Held 40-bit addresses
  // A low word waits in its register until the upper word is written, so a
  // rollover between the two writes still sees the previous whole address.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_base_q  <= '0;
      mesh_base_q <= '0;
      flip_arm_q  <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        if (wr_eye[e] && (wr_dec.index == E_BUF_BASE_HI)) begin
          buf_base_q[e] <= {wr_rw_merged[e][7:0], eye_rw_q[e][E_BUF_BASE_LO][31:6]};
        end
        if (wr_eye[e] && (wr_dec.index == E_MESH_BASE_HI)) begin
          mesh_base_q[e] <= {wr_rw_merged[e][7:0], eye_rw_q[e][E_MESH_BASE_LO][31:5]};
        end
        flip_arm_q[e] <= wr_eye[e] && (wr_dec.index == E_BUF_BASE_HI);
      end
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_count_q   <= '0;
      frame_count_q <= '0;
      frame_crc_q   <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        for (int c = 0; c < COUNTER_NUM; c++) begin
          if (eye_count_clear[e][c]) begin
            eye_count_q[e][c] <= '0;
          end else if (eye_count_step[e][c] != '0) begin
            eye_count_q[e][c] <= saturating_add(eye_count_q[e][c], eye_count_step[e][c]);
          end
        end
        if (eye_regs_event[e].frame_done && !(&frame_count_q[e])) begin
          frame_count_q[e] <= frame_count_q[e] + 1'b1;
        end
        if (eye_regs_event[e].frame_done) begin
          frame_crc_q[e] <= eye_regs_frame_crc[e];
        end
      end
    end
  end

  function automatic logic [31:0] saturating_add(input logic [31:0] count,
                                                 input logic [LINE_W-1:0] step);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(step);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  assign regs_eye_flip_arm = flip_arm_q;

  // ---------------------------------------------------------------------------
  // Commit and epoch sequencer
  // ---------------------------------------------------------------------------
  logic [   NUM_EYES-1:0][BANK_W-1:0] bank_shadow;
  logic [   NUM_EYES-1:0][BANK_W-1:0] bank_next;
  logic [EPOCH_TAG_W-1:0]             bank_epoch;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      bank_shadow[e] = bank_of(eye_rw_q[e], w_min_q);
    end
  end

  vgm_regs_bank #(
    .BANK_W    (BANK_W),
    .ENABLE_BIT(BANK_ENABLE_BIT),
    .BANK_RESET({NUM_EYES{BANK_RESET_EYE}})
  ) u_bank (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_bank_shadow       (bank_shadow),
    .regs_bank_commit       (commit_fire),
    .eye_bank_rollover      (eye_regs_rollover),
    .bank_regs_reject       (commit_reject),
    .bank_regs_pending      (commit_pending),
    .bank_regs_done         (commit_applied),
    .bank_regs_epoch        (epoch),
    .bank_regs_active_enable(regs_pose_enable),
    .bank_eye_next          (bank_next),
    .bank_eye_epoch         (bank_epoch)
  );

  // Configuration to the eyes: the bank for the next frame and the live values
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      bank_t next;
      next                            = bank_t'(bank_next[e]);
      regs_eye_cfg[e].enable          = next.enable;
      regs_eye_cfg[e].border_mode     = next.border_mode;
      regs_eye_cfg[e].bpp10           = eye_rw_q[e][E_LIVE_CTRL][0];
      regs_eye_cfg[e].refresh72       = eye_rw_q[e][E_LIVE_CTRL][1];
      regs_eye_cfg[e].h_total         = next.h_total;
      regs_eye_cfg[e].v_total_90      = next.v_total_90;
      regs_eye_cfg[e].v_total_72      = next.v_total_72;
      regs_eye_cfg[e].h_active        = next.h_active;
      regs_eye_cfg[e].v_active        = next.v_active;
      regs_eye_cfg[e].job_lead        = next.job_lead;
      regs_eye_cfg[e].flip_lead       = next.flip_lead;
      regs_eye_cfg[e].lookahead_lines = next.lookahead_lines;
      regs_eye_cfg[e].src_width       = next.src_width;
      regs_eye_cfg[e].src_height      = next.src_height;
      regs_eye_cfg[e].src_pitch       = next.src_pitch;
      regs_eye_cfg[e].buf_base        = buf_base_q[e];
      regs_eye_cfg[e].mesh_base       = mesh_base_q[e];
      regs_eye_cfg[e].mesh_pitch      = {next.mesh_pitch, 5'b0};
      regs_eye_cfg[e].border_color    = eye_rw_q[e][E_BORDER_COLOR][RGB_W-1:0];
      regs_eye_cfg[e].w_min           = next.w_min;
      regs_eye_cfg[e].epoch           = bank_epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  // A read takes its data and response in the cycle its address is accepted.
  // One accepted behind a waiting R beat keeps them until the beat is taken,
  // so it never returns a write of its own cycle or later.
  logic                        ar_hold_q;
  logic      [           31:0] ar_data_q;
  logic      [            1:0] ar_resp_q;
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
  logic      [           31:0] rd_data;
  logic      [            1:0] rd_resp;

  assign ar_take   = s_axil_arvalid && s_axil_arready;
  assign ar_have   = ar_hold_q || ar_take;
  assign rd_fire   = ar_have && (!rvalid_q || s_axil_rready);
  assign ar_hold_d = ar_have && !rd_fire;
  assign rd_addr   = s_axil_araddr[ADDR_W_AXIL-1:2];
  assign rd_dec    = decode(rd_addr);

  // Read mux
  always_comb begin
    rd_value = '0;
    if (rd_dec.global_sel) begin
      unique case (rd_dec.index)
        G_ID:            rd_value = ID_VALUE;
        G_VERSION:       rd_value = VERSION_VALUE;
        G_STATUS:        rd_value = {30'b0, commit_done_q, commit_pending};
        G_IRQ_STATUS:    rd_value = {{(32 - IRQ_W) {1'b0}}, irq_status_q};
        G_IRQ_ENABLE:    rd_value = {{(32 - IRQ_W) {1'b0}}, irq_enable_q};
        G_EPOCH:         rd_value = epoch;
        G_COMMIT_ERRORS: rd_value = commit_errors_q;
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
        end else if (rd_dec.index == E_FRAME_CRC) begin
          rd_value = frame_crc_q[e];
        end else if (rd_dec.index == E_FRAME_COUNT) begin
          rd_value = frame_count_q[e];
        end
        for (int c = 0; c < COUNTER_NUM; c++) begin
          if (rd_dec.index == COUNTER_INDEX[c]) begin
            rd_value = eye_count_q[e][c];
          end
        end
      end
    end
  end

  assign rd_data = rd_dec.mapped ? rd_value : '0;
  assign rd_resp = rd_dec.mapped ? RESP_OKAY : RESP_SLVERR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_hold_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RESP_OKAY;
    end else begin
      ar_hold_q <= ar_hold_d;
      if (rd_fire) begin
        rvalid_q <= 1'b1;
        rdata_q  <= ar_hold_q ? ar_data_q : rd_data;
        rresp_q  <= ar_hold_q ? ar_resp_q : rd_resp;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_data_q <= rd_data;
      ar_resp_q <= rd_resp;
    end
  end

  assign s_axil_arready = reset_done_q && !ar_hold_q;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;

endmodule
