// =============================================================================
// vgm_regs_formal.sv : EPOCH count against accepted COMMIT writes
// =============================================================================
module vgm_regs_formal
  import vgm_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  s_axil_awvalid,
  input logic       [        11:0]             s_axil_awaddr,
  input logic                                  s_axil_wvalid,
  input logic       [        31:0]             s_axil_wdata,
  input logic       [         3:0]             s_axil_wstrb,
  input logic                                  s_axil_bready,
  input logic                                  s_axil_arvalid,
  input logic       [        11:0]             s_axil_araddr,
  input logic                                  s_axil_rready,
  input logic       [NUM_EYES-1:0]             eye_regs_rollover,
  input logic       [NUM_EYES-1:0][BAND_W-1:0] eye_regs_flip_band,
  input logic       [NUM_EYES-1:0]             eye_regs_flip_pending,
  input eye_event_t [NUM_EYES-1:0]             eye_regs_event,
  input logic       [NUM_EYES-1:0][      31:0] eye_regs_frame_crc
);

  localparam logic [11:0] CTRL_ADDR  = 12'h008;
  localparam logic [11:0] EPOCH_ADDR = 12'h018;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic        awready;
  logic        wready;
  logic        bvalid;
  logic [ 1:0] bresp;
  logic        arready;
  logic        rvalid;
  logic [31:0] rdata;

  vgm_regs dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awprot        (3'b000),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_arprot        (3'b000),
    .s_axil_rvalid        (rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (rdata),
    .s_axil_rresp         (),
    .irq                  (),
    .regs_eye_cfg         (),
    .regs_eye_flip_arm    (),
    .regs_pose_enable     (),
    .eye_regs_rollover    (eye_regs_rollover),
    .eye_regs_flip_band   (eye_regs_flip_band),
    .eye_regs_flip_pending(eye_regs_flip_pending),
    .eye_regs_event       (eye_regs_event),
    .eye_regs_frame_crc   (eye_regs_frame_crc)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Write transactions in order
  // ---------------------------------------------------------------------------
  // Address and data phases are paired by order, as AXI4-Lite requires. Each
  // queue holds one flag per phase, set when that phase alone would make the
  // write a commit.
  logic       aw_take;
  logic       w_take;
  logic       b_issue;
  logic       aw_is_ctrl;
  logic       w_is_go;
  logic [3:0] aw_flags_q;
  logic [3:0] w_flags_q;
  logic [2:0] aw_num_q;
  logic [2:0] w_num_q;
  logic       bvalid_prev_q;
  logic       b_take_prev_q;
  logic [3:0] aw_flags_pushed;
  logic [3:0] w_flags_pushed;
  logic [2:0] aw_num_pushed;
  logic [2:0] w_num_pushed;
  logic       pair_commit;
  logic       commit_okay;
  logic [31:0] epoch_expect_q;

  assign aw_take    = s_axil_awvalid && awready;
  assign w_take     = s_axil_wvalid && wready;
  assign aw_is_ctrl = (s_axil_awaddr[11:2] == CTRL_ADDR[11:2]);
  assign w_is_go    = s_axil_wstrb[0] && s_axil_wdata[0];

  // A new response shows as bvalid rising, or staying high across a B handshake
  assign b_issue = bvalid && (!bvalid_prev_q || b_take_prev_q);

  always_comb begin
    aw_flags_pushed = aw_flags_q;
    w_flags_pushed  = w_flags_q;
    aw_num_pushed   = aw_num_q;
    w_num_pushed    = w_num_q;
    if (aw_take) begin
      aw_flags_pushed[aw_num_q[1:0]] = aw_is_ctrl;
      aw_num_pushed                  = aw_num_q + 1'b1;
    end
    if (w_take) begin
      w_flags_pushed[w_num_q[1:0]] = w_is_go;
      w_num_pushed                 = w_num_q + 1'b1;
    end
    pair_commit = aw_flags_q[0] && w_flags_q[0];
    commit_okay = b_issue && pair_commit && (bresp == 2'b00);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_flags_q     <= '0;
      w_flags_q      <= '0;
      aw_num_q       <= '0;
      w_num_q        <= '0;
      bvalid_prev_q  <= 1'b0;
      b_take_prev_q  <= 1'b0;
      epoch_expect_q <= '0;
    end else begin
      bvalid_prev_q <= bvalid;
      b_take_prev_q <= bvalid && s_axil_bready;
      if (b_issue) begin
        aw_flags_q     <= aw_flags_pushed >> 1;
        w_flags_q      <= w_flags_pushed >> 1;
        aw_num_q       <= aw_num_pushed - 1'b1;
        w_num_q        <= w_num_pushed - 1'b1;
        epoch_expect_q <= epoch_expect_q + 32'(commit_okay);
      end else begin
        aw_flags_q <= aw_flags_pushed;
        w_flags_q  <= w_flags_pushed;
        aw_num_q   <= aw_num_pushed;
        w_num_q    <= w_num_pushed;
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!s_axil_awvalid && !s_axil_wvalid && !s_axil_arvalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // A COMMIT answered OKAY is pending until both eyes take it and then
      // counted in EPOCH; one answered SLVERR changes neither.
      assert (dut.epoch + 32'(dut.commit_pending) == epoch_expect_q + 32'(commit_okay));

      // a response only for a write whose two phases were taken
      if (b_issue) assert ((aw_num_q != '0) && (w_num_q != '0));

      // the unit never holds more than one phase ahead
      assert (aw_num_q <= 3'd2);
      assert (w_num_q <= 3'd2);
    end
  end

  // EPOCH reads back the count of the cycle in which the read was accepted,
  // also when it waits behind an R beat
  logic        ar_epoch;
  logic        held_read_q;
  logic [31:0] held_seen_q;
  logic        epoch_read_q;
  logic [31:0] epoch_seen_q;

  assign ar_epoch = (s_axil_araddr[11:2] == EPOCH_ADDR[11:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_read_q  <= 1'b0;
      held_seen_q  <= '0;
      epoch_read_q <= 1'b0;
      epoch_seen_q <= '0;
    end else begin
      if (dut.ar_take && !dut.rd_fire) begin
        held_read_q <= ar_epoch;
        held_seen_q <= dut.epoch;
      end
      if (dut.rd_fire) begin
        epoch_read_q <= dut.ar_hold_q ? held_read_q : ar_epoch;
        epoch_seen_q <= dut.ar_hold_q ? held_seen_q : dut.epoch;
      end
    end
  end

  always_comb begin
    if (rst_n && rvalid && epoch_read_q) assert (rdata == epoch_seen_q);
  end

`ifndef HEADLINE
  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // A write fires in the cycle before its response is issued, so the oldest
  // record entry is the fired write while b_issue is high and otherwise the
  // phase the unit holds.
  logic fire_commit_q;
  logic fire_reject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_commit_q <= 1'b0;
      fire_reject_q <= 1'b0;
    end else begin
      fire_commit_q <= dut.commit_fire;
      fire_reject_q <= dut.commit_reject;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (aw_num_q == 3'(dut.aw_hold_q) + 3'(b_issue));
      assert (w_num_q == 3'(dut.w_hold_q) + 3'(b_issue));
      assert (bvalid_prev_q || !b_take_prev_q);
      if (dut.aw_hold_q) begin
        assert (aw_flags_q[b_issue] == (dut.aw_addr_q == CTRL_ADDR[11:2]));
      end
      if (dut.w_hold_q) begin
        assert (w_flags_q[b_issue] == (dut.w_strb_q[0] && dut.w_data_q[0]));
      end
      if (b_issue) begin
        assert (pair_commit == fire_commit_q);
        assert (commit_okay == (fire_commit_q && !fire_reject_q));
      end
      if (epoch_read_q) assert (dut.rdata_q == epoch_seen_q);
      if (dut.ar_hold_q && held_read_q) assert (dut.ar_data_q == held_seen_q);
    end
  end
`endif

endmodule
