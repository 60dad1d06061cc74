// =============================================================================
// vgm_axi_rd.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_axi_rd
  import vgm_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  output logic                               m_axi_arvalid,
  input  logic                               m_axi_arready,
  output logic [AXI_ID_W-1:0]                m_axi_arid,
  output logic [ADDR_W-1:0]                  m_axi_araddr,
  output logic [7:0]                         m_axi_arlen,
  output logic [2:0]                         m_axi_arsize,
  output logic [1:0]                         m_axi_arburst,
  output logic [3:0]                         m_axi_arcache,
  output logic [2:0]                         m_axi_arprot,
  input  logic                               m_axi_rvalid,
  output logic                               m_axi_rready,
  input  logic [AXI_ID_W-1:0]                m_axi_rid,
  input  logic [AXI_DATA_W-1:0]              m_axi_rdata,
  input  logic [1:0]                         m_axi_rresp,
  input  logic                               m_axi_rlast,
  input  logic [NUM_EYES-1:0]                cache_axi_fill_valid,
  output logic [NUM_EYES-1:0]                axi_cache_fill_ready,
  input  fill_req_t [NUM_EYES-1:0]           cache_axi_fill,
  output logic [NUM_EYES-1:0]                axi_cache_beat_valid,
  output fill_beat_t [NUM_EYES-1:0]          axi_cache_beat,
  input  logic [NUM_EYES-1:0]                mesh_axi_req_valid,
  output logic [NUM_EYES-1:0]                axi_mesh_req_ready,
  input  mesh_req_t [NUM_EYES-1:0]           mesh_axi_req,
  output logic [NUM_EYES-1:0]                axi_mesh_beat_valid,
  output mesh_beat_t [NUM_EYES-1:0]          axi_mesh_beat,
  input  logic [NUM_EYES-1:0][SLACK_W-1:0]   timing_axi_slack
);
endmodule
