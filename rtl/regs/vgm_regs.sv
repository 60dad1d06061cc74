// =============================================================================
// vgm_regs.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_regs
  import vgm_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              s_axil_awvalid,
  output logic                              s_axil_awready,
  input  logic [11:0]                       s_axil_awaddr,
  input  logic [2:0]                        s_axil_awprot,
  input  logic                              s_axil_wvalid,
  output logic                              s_axil_wready,
  input  logic [31:0]                       s_axil_wdata,
  input  logic [3:0]                        s_axil_wstrb,
  output logic                              s_axil_bvalid,
  input  logic                              s_axil_bready,
  output logic [1:0]                        s_axil_bresp,
  input  logic                              s_axil_arvalid,
  output logic                              s_axil_arready,
  input  logic [11:0]                       s_axil_araddr,
  input  logic [2:0]                        s_axil_arprot,
  output logic                              s_axil_rvalid,
  input  logic                              s_axil_rready,
  output logic [31:0]                       s_axil_rdata,
  output logic [1:0]                        s_axil_rresp,
  output logic                              irq,
  output eye_cfg_t [NUM_EYES-1:0]           regs_eye_cfg,
  output logic [NUM_EYES-1:0]               regs_eye_flip_arm,
  input  logic [NUM_EYES-1:0][BAND_W-1:0]   eye_regs_flip_band,
  input  logic [NUM_EYES-1:0]               eye_regs_flip_pending,
  input  eye_event_t [NUM_EYES-1:0]         eye_regs_event
);
endmodule
