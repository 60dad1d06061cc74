// =============================================================================
// vgm_axi_rd_checker.sv : AXI4 read channel protocol assertions
// =============================================================================
module vgm_axi_rd_checker
  import vgm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_arid,
    input logic [  ADDR_W-1:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic [         2:0] m_axi_arsize,
    input logic [         1:0] m_axi_arburst,
    input logic [         3:0] m_axi_arcache,
    input logic [         2:0] m_axi_arprot,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic                m_axi_rlast,
    // requester handshakes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [NUM_EYES-1:0] cache_axi_fill_valid,
    input logic       [NUM_EYES-1:0] axi_cache_fill_ready,
    input fill_req_t  [NUM_EYES-1:0] cache_axi_fill,
    input logic       [NUM_EYES-1:0] mesh_axi_req_valid,
    input logic       [NUM_EYES-1:0] axi_mesh_req_ready,
    input mesh_req_t  [NUM_EYES-1:0] mesh_axi_req
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned IDS = 2 ** AXI_ID_W;

  logic [IDS-1:0]      outstanding_q;
  logic [IDS-1:0][7:0] burst_len_q;
  logic [IDS-1:0][7:0] beat_count_q;
  logic                ar_fire;
  logic                r_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  // ---------------------------------------------------------------------------
  // Issued ID tracking
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      burst_len_q   <= '0;
      beat_count_q  <= '0;
    end else begin
      if (r_fire) begin
        beat_count_q[m_axi_rid] <= beat_count_q[m_axi_rid] + 1'b1;
        if (m_axi_rlast) begin
          outstanding_q[m_axi_rid] <= 1'b0;
          beat_count_q[m_axi_rid]  <= '0;
        end
      end
      if (ar_fire) begin
        outstanding_q[m_axi_arid] <= 1'b1;
        burst_len_q[m_axi_arid]   <= m_axi_arlen;
        beat_count_q[m_axi_arid]  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grants per ARID
  // ---------------------------------------------------------------------------
  // An ARID is granted at its requester's handshake and closed by its last beat
  logic [     IDS-1:0]               granted_q;
  logic [NUM_EYES-1:0][AXI_ID_W-1:0] fill_id;
  logic [NUM_EYES-1:0][AXI_ID_W-1:0] mesh_id;
  logic [NUM_EYES-1:0]               fill_take;
  logic [NUM_EYES-1:0]               mesh_take;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      fill_id[e]   = {1'b0, 1'(e), cache_axi_fill[e].rid};
      mesh_id[e]   = {1'b1, 1'(e), 3'b000, mesh_axi_req[e].tag};
      fill_take[e] = cache_axi_fill_valid[e] && axi_cache_fill_ready[e];
      mesh_take[e] = mesh_axi_req_valid[e] && axi_mesh_req_ready[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      if (r_fire && m_axi_rlast) granted_q[m_axi_rid] <= 1'b0;
      for (int e = 0; e < NUM_EYES; e++) begin
        if (fill_take[e]) granted_q[fill_id[e]] <= 1'b1;
        if (mesh_take[e]) granted_q[mesh_id[e]] <= 1'b1;
      end
    end
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $countones({fill_take, mesh_take}) <= 1);

  // A flip-prefetch fill is granted only when no other request of either eye
  // waits
  logic demand_waiting;

  always_comb begin
    demand_waiting = 1'b0;
    for (int e = 0; e < NUM_EYES; e++) begin
      demand_waiting = demand_waiting || mesh_axi_req_valid[e] ||
                       (cache_axi_fill_valid[e] && !cache_axi_fill[e].flip);
    end
  end

  for (genvar e = 0; e < NUM_EYES; e++) begin : g_flip
    a_flip_behind_demand :
    assert property (@(posedge clk) disable iff (!rst_n)
      (fill_take[e] && cache_axi_fill[e].flip) |-> !demand_waiting);
  end

  a_sent_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (outstanding_q & ~granted_q) == '0);

  a_ar_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> granted_q[m_axi_arid] && !outstanding_q[m_axi_arid]);

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------
  a_ar_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_arvalid && !m_axi_arready) |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ) && $stable(
      m_axi_arcache
  ) && $stable(
      m_axi_arprot
  ));

  a_ar_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !outstanding_q[m_axi_arid]);

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (m_axi_arsize == 3'd5) && (m_axi_arburst == 2'd1) &&
      (m_axi_arcache == 4'b0011) && (m_axi_arprot == 3'b000));

  a_ar_fill_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_arvalid && !m_axi_arid[8]) |-> (m_axi_arlen == 8'd1) && (m_axi_araddr[5:0] == '0));

  a_ar_mesh_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_arvalid && m_axi_arid[8]) |-> (m_axi_arlen <= 8'd15) && (m_axi_arid[6:4] == '0) &&
      (m_axi_araddr[4:0] == '0));

  // ---------------------------------------------------------------------------
  // Read data channel
  // ---------------------------------------------------------------------------
  a_rready_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_rready);

  // No beat in the first cycle after the release, which some flops may see a
  // cycle late
  a_ready_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !m_axi_rready);

  a_rready_high :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> m_axi_rready);

  a_r_issued :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> outstanding_q[m_axi_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> (m_axi_rlast == (beat_count_q[m_axi_rid] == burst_len_q[m_axi_rid])));

endmodule

bind vgm_axi_rd vgm_axi_rd_checker u_axi_rd_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .cache_axi_fill_valid(cache_axi_fill_valid),
    .axi_cache_fill_ready(axi_cache_fill_ready),
    .cache_axi_fill      (cache_axi_fill),
    .mesh_axi_req_valid  (mesh_axi_req_valid),
    .axi_mesh_req_ready  (axi_mesh_req_ready),
    .mesh_axi_req        (mesh_axi_req)
);
