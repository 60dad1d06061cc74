// =============================================================================
// vgm_axi_rd_formal.sv : one burst per ARID and flip-read order proof
// =============================================================================
module vgm_axi_rd_formal
  import vgm_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     m_axi_arready,
    input logic                                     m_axi_rvalid,
    input logic       [  AXI_ID_W-1:0]              m_axi_rid,
    input logic       [AXI_DATA_W-1:0]              m_axi_rdata,
    input logic       [           1:0]              m_axi_rresp,
    input logic                                     m_axi_rlast,
    input logic       [  NUM_EYES-1:0]              cache_axi_fill_valid,
    input fill_req_t  [  NUM_EYES-1:0]              cache_axi_fill,
    input logic       [  NUM_EYES-1:0]              mesh_axi_req_valid,
    input mesh_req_t  [  NUM_EYES-1:0]              mesh_axi_req,
    input logic       [  NUM_EYES-1:0][SLACK_W-1:0] timing_axi_slack
);

  localparam int unsigned ID_NUM = 2 ** AXI_ID_W;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                arvalid;
  logic [AXI_ID_W-1:0] arid;
  logic                rready;
  logic [NUM_EYES-1:0] fill_ready;
  logic [NUM_EYES-1:0] mesh_ready;

  vgm_axi_rd dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_axi_arvalid       (arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (arid),
      .m_axi_araddr        (),
      .m_axi_arlen         (),
      .m_axi_arsize        (),
      .m_axi_arburst       (),
      .m_axi_arcache       (),
      .m_axi_arprot        (),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .cache_axi_fill_valid(cache_axi_fill_valid),
      .axi_cache_fill_ready(fill_ready),
      .cache_axi_fill      (cache_axi_fill),
      .axi_cache_beat_valid(),
      .axi_cache_beat      (),
      .mesh_axi_req_valid  (mesh_axi_req_valid),
      .axi_mesh_req_ready  (mesh_ready),
      .mesh_axi_req        (mesh_axi_req),
      .axi_mesh_beat_valid (),
      .axi_mesh_beat       (),
      .timing_axi_slack    (timing_axi_slack)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Burst record per ARID
  // ---------------------------------------------------------------------------
  // A burst is granted when its requester's handshake is taken, sent when its
  // AR handshake is taken and closed by its last beat.
  logic [  ID_NUM-1:0]                granted_q;
  logic [  ID_NUM-1:0]                sent_q;
  logic [NUM_EYES-1:0][AXI_ID_W-1:0] fill_id;
  logic [NUM_EYES-1:0][AXI_ID_W-1:0] mesh_id;
  logic [NUM_EYES-1:0]               fill_take;
  logic [NUM_EYES-1:0]               mesh_take;
  logic                              ar_take;
  logic                              r_close;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      fill_id[e]   = {1'b0, 1'(e), cache_axi_fill[e].rid};
      mesh_id[e]   = {1'b1, 1'(e), 3'b000, mesh_axi_req[e].tag};
      fill_take[e] = cache_axi_fill_valid[e] && fill_ready[e];
      mesh_take[e] = mesh_axi_req_valid[e] && mesh_ready[e];
    end
  end

  assign ar_take = arvalid && m_axi_arready;
  assign r_close = m_axi_rvalid && rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
      sent_q    <= '0;
    end else begin
      if (r_close) begin
        granted_q[m_axi_rid] <= 1'b0;
        sent_q[m_axi_rid]    <= 1'b0;
      end
      if (ar_take) sent_q[arid] <= 1'b1;
      for (int e = 0; e < NUM_EYES; e++) begin
        if (fill_take[e]) granted_q[fill_id[e]] <= 1'b1;
        if (mesh_take[e]) granted_q[mesh_id[e]] <= 1'b1;
      end
    end
  end

  // Requesters reuse a read ID or mesh tag only after its last beat, and the
  // interconnect returns data only for a burst it took.
  always_comb begin
    if (!rst_n) assume (!m_axi_rvalid);
    for (int e = 0; e < NUM_EYES; e++) begin
      if (cache_axi_fill_valid[e]) assume (!granted_q[fill_id[e]]);
      if (mesh_axi_req_valid[e]) assume (!granted_q[mesh_id[e]]);
    end
    if (m_axi_rvalid) assume (sent_q[m_axi_rid]);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic demand_waiting;

  always_comb begin
    demand_waiting = 1'b0;
    for (int e = 0; e < NUM_EYES; e++) begin
      demand_waiting = demand_waiting || mesh_axi_req_valid[e] ||
                       (cache_axi_fill_valid[e] && !cache_axi_fill[e].flip);
    end
  end

  always_comb begin
    if (rst_n) begin
      // a flip-prefetch fill only when no other request of either eye waits
      for (int e = 0; e < NUM_EYES; e++) begin
        if (fill_take[e] && cache_axi_fill[e].flip) assert (!demand_waiting);
      end

      // one grant per cycle
      assert ($countones({fill_take, mesh_take}) <= 1);

      // one AR per grant, never for an ARID already outstanding
      if (arvalid) assert (granted_q[arid] && !sent_q[arid]);

`ifndef HEADLINE
      // sent implies granted
      for (int i = 0; i < ID_NUM; i++) begin
        if (sent_q[i]) assert (granted_q[i]);
      end
`endif
    end
  end

endmodule
