// =============================================================================
// vgm_regs_checker.sv : AXI4-Lite handshake and interrupt assertions
// =============================================================================
module vgm_regs_checker
  import vgm_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                s_axil_awvalid,
  input logic                s_axil_awready,
  input logic [        11:0] s_axil_awaddr,
  input logic                s_axil_wvalid,
  input logic [        31:0] s_axil_wdata,
  input logic [         3:0] s_axil_wstrb,
  input logic                s_axil_arvalid,
  input logic [        11:0] s_axil_araddr,
  input logic                s_axil_wready,
  input logic                s_axil_bvalid,
  input logic                s_axil_bready,
  input logic [         1:0] s_axil_bresp,
  input logic                s_axil_arready,
  input logic                s_axil_rvalid,
  input logic                s_axil_rready,
  input logic [        31:0] s_axil_rdata,
  input logic [         1:0] s_axil_rresp,
  input logic                irq,
  input logic [         9:0] irq_status,
  input logic [         9:0] irq_enable,
  input logic                aw_hold,
  input logic                w_hold,
  input logic                ar_hold,
  input logic [NUM_EYES-1:0] regs_eye_flip_arm
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (rst_n)
    !s_axil_awready && !s_axil_wready && !s_axil_bvalid &&
    !s_axil_arready && !s_axil_rvalid && !irq && (regs_eye_flip_arm == '0));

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
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (irq == $past(
      |(irq_status & irq_enable)
  )));

endmodule

bind vgm_regs vgm_regs_checker u_regs_checker (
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
  .regs_eye_flip_arm(regs_eye_flip_arm)
);
