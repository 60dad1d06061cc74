// =============================================================================
// vgm_regs_checker.sv : AXI4-Lite, interrupt and commit assertions
// =============================================================================
module vgm_regs_checker
  import vgm_pkg::*;
#(
  parameter int unsigned                            BANK_W     = 8,
  parameter int unsigned                            ENABLE_BIT = 0,
  parameter logic        [NUM_EYES-1:0][BANK_W-1:0] BANK_RESET = '0
) (
  input logic                            clk,
  input logic                            rst_n,
  input logic                            s_axil_awvalid,
  input logic                            s_axil_awready,
  input logic [        11:0]             s_axil_awaddr,
  input logic                            s_axil_wvalid,
  input logic [        31:0]             s_axil_wdata,
  input logic [         3:0]             s_axil_wstrb,
  input logic                            s_axil_arvalid,
  input logic [        11:0]             s_axil_araddr,
  input logic                            s_axil_wready,
  input logic                            s_axil_bvalid,
  input logic                            s_axil_bready,
  input logic [         1:0]             s_axil_bresp,
  input logic                            s_axil_arready,
  input logic                            s_axil_rvalid,
  input logic                            s_axil_rready,
  input logic [        31:0]             s_axil_rdata,
  input logic [         1:0]             s_axil_rresp,
  input logic                            irq,
  input logic [         9:0]             irq_status,
  input logic [         9:0]             irq_enable,
  input logic                            aw_hold,
  input logic                            w_hold,
  input logic                            ar_hold,
  input logic [NUM_EYES-1:0]             regs_eye_flip_arm,
  input logic [NUM_EYES-1:0]             regs_pose_enable,
  input logic                            commit_fire,
  input logic                            commit_reject,
  input logic                            commit_pending,
  input logic [NUM_EYES-1:0]             eye_regs_rollover,
  input logic [NUM_EYES-1:0][BANK_W-1:0] bank_shadow,
  input logic [NUM_EYES-1:0][BANK_W-1:0] bank_active,
  input logic [NUM_EYES-1:0][BANK_W-1:0] bank_next,
  input logic [NUM_EYES-1:0]             bank_taken,
  input logic [        31:0]             epoch,
  input logic [ EPOCH_TAG_W-1:0]         bank_epoch,
  input logic                            commit_applied
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (rst_n)
    !s_axil_awready && !s_axil_wready && !s_axil_bvalid &&
    !s_axil_arready && !s_axil_rvalid && !irq && (regs_eye_flip_arm == '0));

  // No handshake in the first cycle after the release, which some flops may
  // see a cycle late
  a_ready_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$past(rst_n) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // ---------------------------------------------------------------------------
  // Requests held by the master until taken
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // ---------------------------------------------------------------------------
  // Responses held until taken
  // ---------------------------------------------------------------------------
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> (s_axil_bresp == 2'b00) || (s_axil_bresp == 2'b10));

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> (s_axil_rresp == 2'b00) || (s_axil_rresp == 2'b10));

  a_slverr_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && (s_axil_rresp == 2'b10) |-> (s_axil_rdata == '0));

  // ---------------------------------------------------------------------------
  // Ready follows the holding registers
  // ---------------------------------------------------------------------------
  a_aw_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hold |-> !s_axil_awready);

  a_w_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) w_hold |-> !s_axil_wready);

  a_ar_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hold |-> !s_axil_arready);

  // ---------------------------------------------------------------------------
  // Write phases and responses
  // ---------------------------------------------------------------------------
  // A new response shows as bvalid rising, or staying high across a B handshake
  logic [2:0] aw_open_q;
  logic [2:0] w_open_q;
  logic       bvalid_prev_q;
  logic       b_take_prev_q;
  logic       b_issue;

  assign b_issue = s_axil_bvalid && (!bvalid_prev_q || b_take_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q     <= '0;
      w_open_q      <= '0;
      bvalid_prev_q <= 1'b0;
      b_take_prev_q <= 1'b0;
    end else begin
      aw_open_q     <= aw_open_q + 3'(s_axil_awvalid && s_axil_awready) - 3'(b_issue);
      w_open_q      <= w_open_q + 3'(s_axil_wvalid && s_axil_wready) - 3'(b_issue);
      bvalid_prev_q <= s_axil_bvalid;
      b_take_prev_q <= s_axil_bvalid && s_axil_bready;
    end
  end

  a_response_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_issue |-> (aw_open_q != '0) && (w_open_q != '0));

  a_phase_lead :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_open_q <= 3'd2) && (w_open_q <= 3'd2));

  // ---------------------------------------------------------------------------
  // COMMIT writes answered OKAY
  // ---------------------------------------------------------------------------
  // Address and data phases pair in order, as AXI4-Lite requires. Each phase
  // keeps one flag, set when that phase alone would make the write a COMMIT
  // (CTRL, or wdata[0] under wstrb[0]), and the oldest pair is the one the next
  // new response answers.
  logic [ 3:0] aw_ctrl_q;
  logic [ 3:0] w_go_q;
  logic [ 3:0] aw_ctrl_pushed;
  logic [ 3:0] w_go_pushed;
  logic        commit_okay;
  logic [31:0] commit_okay_count_q;

  always_comb begin
    aw_ctrl_pushed = aw_ctrl_q;
    w_go_pushed    = w_go_q;
    if (s_axil_awvalid && s_axil_awready) begin
      aw_ctrl_pushed[aw_open_q[1:0]] = (s_axil_awaddr[11:2] == 10'(12'h008 >> 2));
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_go_pushed[w_open_q[1:0]] = s_axil_wstrb[0] && s_axil_wdata[0];
    end
    commit_okay = b_issue && aw_ctrl_q[0] && w_go_q[0] && (s_axil_bresp == 2'b00);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ctrl_q           <= '0;
      w_go_q              <= '0;
      commit_okay_count_q <= '0;
    end else begin
      aw_ctrl_q           <= b_issue ? (aw_ctrl_pushed >> 1) : aw_ctrl_pushed;
      w_go_q              <= b_issue ? (w_go_pushed >> 1) : w_go_pushed;
      commit_okay_count_q <= commit_okay_count_q + 32'(commit_okay);
    end
  end

  // A COMMIT answered OKAY is pending until both eyes take it and is then
  // counted in EPOCH. Its effect shows in the cycle its response is raised.
  a_epoch_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch + 32'(commit_pending) == commit_okay_count_q + 32'(commit_okay));

  // ---------------------------------------------------------------------------
  // EPOCH read
  // ---------------------------------------------------------------------------
  // A read returns EPOCH as it was in the cycle its address was accepted. The
  // accepted reads wait in order, one flag and value each, until their R beat
  // is taken.
  logic [2:0]       read_open_q;
  logic [3:0]       read_epoch_q;
  logic [3:0][31:0] read_seen_q;
  logic [2:0]       read_open_next;
  logic [3:0]       read_epoch_next;
  logic [3:0][31:0] read_seen_next;
  logic             ar_take;
  logic             r_take;

  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  always_comb begin
    read_open_next  = read_open_q;
    read_epoch_next = read_epoch_q;
    read_seen_next  = read_seen_q;
    if (r_take) begin
      read_open_next  = read_open_next - 1'b1;
      read_epoch_next = read_epoch_next >> 1;
      read_seen_next  = read_seen_next >> 32;
    end
    if (ar_take) begin
      read_epoch_next[read_open_next[1:0]] = (s_axil_araddr[11:2] == 10'(12'h018 >> 2));
      read_seen_next[read_open_next[1:0]]  = epoch;
      read_open_next                       = read_open_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q  <= '0;
      read_epoch_q <= '0;
      read_seen_q  <= '0;
    end else begin
      read_open_q  <= read_open_next;
      read_epoch_q <= read_epoch_next;
      read_seen_q  <= read_seen_next;
    end
  end

  a_read_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_open_q <= 3'd2) && (!s_axil_rvalid || (read_open_q != '0)));

  a_epoch_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && read_epoch_q[0] |-> (s_axil_rdata == read_seen_q[0]));

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (irq == $past(
      |(irq_status & irq_enable)
  )));

  // ---------------------------------------------------------------------------
  // Commit atomicity
  // ---------------------------------------------------------------------------
  // A record of the commits kept apart from the sequencer: the bank of every
  // accepted COMMIT, the eyes that took it and the commits both eyes took.
  logic                            record_pending_q;
  logic [NUM_EYES-1:0]             record_taken_q;
  logic [NUM_EYES-1:0][BANK_W-1:0] record_bank_q;
  logic [NUM_EYES-1:0][BANK_W-1:0] record_active_q;
  logic [        31:0]             record_epoch_q;
  logic [NUM_EYES-1:0]             record_take;
  logic                            record_accept;

  assign record_accept = commit_fire && !record_pending_q;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      record_take[e] = record_accept ? !record_active_q[e][ENABLE_BIT] :
                       (record_pending_q && !record_taken_q[e] && eye_regs_rollover[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending_q <= 1'b0;
      record_taken_q   <= '0;
      record_bank_q    <= BANK_RESET;
      record_active_q  <= BANK_RESET;
      record_epoch_q   <= '0;
    end else begin
      if (record_accept) begin
        record_bank_q <= bank_shadow;
      end
      for (int e = 0; e < NUM_EYES; e++) begin
        if (record_take[e]) begin
          record_active_q[e] <= record_accept ? bank_shadow[e] : record_bank_q[e];
        end
      end
      if (record_accept || record_pending_q) begin
        if (&((record_accept ? '0 : record_taken_q) | record_take)) begin
          record_pending_q <= 1'b0;
          record_taken_q   <= '0;
          record_epoch_q   <= record_epoch_q + 1'b1;
        end else begin
          record_pending_q <= 1'b1;
          record_taken_q   <= (record_accept ? '0 : record_taken_q) | record_take;
        end
      end
    end
  end

  // Every eye's active bank is the whole bank of one commit, and EPOCH counts
  // the commits both eyes have taken.
  for (genvar e = 0; e < NUM_EYES; e++) begin : g_eye_bank
    a_active_bank :
    assert property (@(posedge clk) disable iff (!rst_n) bank_active[e] == record_active_q[e]);

    a_next_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_next[e] == ((record_pending_q && !record_taken_q[e]) ? record_bank_q[e] :
                                                                   record_active_q[e]));

    a_pose_enable_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_pose_enable[e] == record_active_q[e][ENABLE_BIT]);

    a_waiting_eye_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending && !bank_taken[e] |-> bank_active[e][ENABLE_BIT]);
  end

  logic [NUM_EYES-1:0] record_taken_after;

  assign record_taken_after = (record_accept ? '0 : record_taken_q) | record_take;

  a_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_applied == ((record_accept || record_pending_q) && (&record_taken_after)));

  a_epoch_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_epoch == EPOCH_TAG_W'(record_epoch_q + 32'(record_pending_q)));

  a_epoch_applied :
  assert property (@(posedge clk) disable iff (!rst_n) epoch == record_epoch_q);


  a_pending_record :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending == record_pending_q);

  a_reject_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_reject == (commit_fire && commit_pending));

  a_reject_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) commit_reject |=> s_axil_bvalid && (s_axil_bresp == 2'b10));

endmodule

bind vgm_regs vgm_regs_checker #(
  .BANK_W    (BANK_W),
  .ENABLE_BIT(BANK_ENABLE_BIT),
  .BANK_RESET({NUM_EYES{BANK_RESET_EYE}})
) u_regs_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .s_axil_awvalid   (s_axil_awvalid),
  .s_axil_awready   (s_axil_awready),
  .s_axil_awaddr    (s_axil_awaddr),
  .s_axil_wvalid    (s_axil_wvalid),
  .s_axil_wdata     (s_axil_wdata),
  .s_axil_wstrb     (s_axil_wstrb),
  .s_axil_arvalid   (s_axil_arvalid),
  .s_axil_araddr    (s_axil_araddr),
  .s_axil_wready    (s_axil_wready),
  .s_axil_bvalid    (s_axil_bvalid),
  .s_axil_bready    (s_axil_bready),
  .s_axil_bresp     (s_axil_bresp),
  .s_axil_arready   (s_axil_arready),
  .s_axil_rvalid    (s_axil_rvalid),
  .s_axil_rready    (s_axil_rready),
  .s_axil_rdata     (s_axil_rdata),
  .s_axil_rresp     (s_axil_rresp),
  .irq              (irq),
  .irq_status       (irq_status_q),
  .irq_enable       (irq_enable_q),
  .aw_hold          (aw_hold_q),
  .w_hold           (w_hold_q),
  .ar_hold          (ar_hold_q),
  .regs_eye_flip_arm(regs_eye_flip_arm),
  .regs_pose_enable (regs_pose_enable),
  .commit_fire      (commit_fire),
  .commit_reject    (commit_reject),
  .commit_pending   (commit_pending),
  .eye_regs_rollover(eye_regs_rollover),
  .bank_shadow      (bank_shadow),
  .bank_active      (u_bank.active_q),
  .bank_next        (bank_next),
  .bank_taken       (u_bank.taken_q),
  .epoch            (epoch),
  .bank_epoch       (bank_epoch),
  .commit_applied   (commit_applied)
);
