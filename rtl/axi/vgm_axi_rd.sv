// =============================================================================
// vgm_axi_rd.sv : shared AXI4 read master for fills and mesh rows
// =============================================================================
module vgm_axi_rd
  import vgm_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    output logic                                     m_axi_arvalid,
    input  logic                                     m_axi_arready,
    output logic       [  AXI_ID_W-1:0]              m_axi_arid,
    output logic       [    ADDR_W-1:0]              m_axi_araddr,
    output logic       [           7:0]              m_axi_arlen,
    output logic       [           2:0]              m_axi_arsize,
    output logic       [           1:0]              m_axi_arburst,
    output logic       [           3:0]              m_axi_arcache,
    output logic       [           2:0]              m_axi_arprot,
    input  logic                                     m_axi_rvalid,
    output logic                                     m_axi_rready,
    input  logic       [  AXI_ID_W-1:0]              m_axi_rid,
    input  logic       [AXI_DATA_W-1:0]              m_axi_rdata,
    input  logic       [           1:0]              m_axi_rresp,
    input  logic                                     m_axi_rlast,
    input  logic       [  NUM_EYES-1:0]              cache_axi_fill_valid,
    output logic       [  NUM_EYES-1:0]              axi_cache_fill_ready,
    input  fill_req_t  [  NUM_EYES-1:0]              cache_axi_fill,
    output logic       [  NUM_EYES-1:0]              axi_cache_beat_valid,
    output fill_beat_t [  NUM_EYES-1:0]              axi_cache_beat,
    input  logic       [  NUM_EYES-1:0]              mesh_axi_req_valid,
    output logic       [  NUM_EYES-1:0]              axi_mesh_req_ready,
    input  mesh_req_t  [  NUM_EYES-1:0]              mesh_axi_req,
    output logic       [  NUM_EYES-1:0]              axi_mesh_beat_valid,
    output mesh_beat_t [  NUM_EYES-1:0]              axi_mesh_beat,
    input  logic       [  NUM_EYES-1:0][SLACK_W-1:0] timing_axi_slack
);

  localparam logic [2:0] AR_SIZE_32B = 3'd5;
  localparam logic [1:0] AR_BURST_INCR = 2'd1;
  localparam logic [3:0] AR_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [7:0] FILL_LEN = 8'd1;

  // ID fields: fills {0, eye, read ID}, mesh reads {1, eye, 0, tag}
  localparam int unsigned ID_MESH_BIT = AXI_ID_W - 1;
  localparam int unsigned ID_EYE_BIT = AXI_ID_W - 2;
  localparam int unsigned MESH_TAG_W = $bits(mesh_axi_req[0].tag);
  localparam int unsigned MESH_PAD_W = AXI_ID_W - 2 - MESH_TAG_W;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic [  NUM_EYES-1:0] eye_demand;
  logic [  NUM_EYES-1:0] eye_flip;
  logic [  NUM_EYES-1:0] eye_request;
  logic                  slack_tie;
  logic                  winner;
  logic                  winner_mesh;
  logic                  ar_load;
  logic                  ar_grant;
  logic                  tie_favor_q;
  logic                  ar_valid_q;
  logic [  AXI_ID_W-1:0] ar_id_q;
  logic [    ADDR_W-1:0] ar_addr_q;
  logic [           7:0] ar_len_q;
  logic [  AXI_ID_W-1:0] grant_id;
  logic [    ADDR_W-1:0] grant_addr;
  logic [           7:0] grant_len;

  logic                  reset_done_q;
  logic                  r_valid_q;
  logic [  AXI_ID_W-1:0] r_id_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic                  r_error_q;
  logic                  r_last_q;
  logic                  r_mesh;
  logic                  r_eye;

  // ---------------------------------------------------------------------------
  // Slack arbitration
  // ---------------------------------------------------------------------------
  // The eye with less slack wins, ties alternate, and an eye's mesh request
  // goes ahead of its own fills. A flip-prefetch fill competes only when no
  // mesh or demand fill request of either eye waits.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      eye_demand[e] = mesh_axi_req_valid[e] || (cache_axi_fill_valid[e] && !cache_axi_fill[e].flip);
      eye_flip[e]   = cache_axi_fill_valid[e] && cache_axi_fill[e].flip;
    end
  end

  assign eye_request = (eye_demand != '0) ? eye_demand : eye_flip;
  assign slack_tie   = (&eye_request) && (timing_axi_slack[0] == timing_axi_slack[1]);

  always_comb begin
    if (eye_request == 2'b01) begin
      winner = 1'b0;
    end else if (eye_request == 2'b10) begin
      winner = 1'b1;
    end else if (slack_tie) begin
      winner = tie_favor_q;
    end else begin
      winner = (timing_axi_slack[1] < timing_axi_slack[0]);
    end
  end

  assign winner_mesh = mesh_axi_req_valid[winner];
  assign ar_load     = !ar_valid_q || m_axi_arready;
  assign ar_grant    = ar_load && (|eye_request);

  always_comb begin
    axi_mesh_req_ready = '0;
    axi_cache_fill_ready = '0;
    axi_mesh_req_ready[winner] = ar_grant && winner_mesh;
    axi_cache_fill_ready[winner] = ar_grant && !winner_mesh;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tie_favor_q <= 1'b0;
    end else if (ar_grant && slack_tie) begin
      tie_favor_q <= !winner;
    end
  end

  // ---------------------------------------------------------------------------
  // Address channel register
  // ---------------------------------------------------------------------------
  always_comb begin
    if (winner_mesh) begin
      grant_id   = {1'b1, winner, MESH_PAD_W'(0), mesh_axi_req[winner].tag};
      grant_addr = mesh_axi_req[winner].addr;
      grant_len  = 8'(mesh_axi_req[winner].len);
    end else begin
      grant_id   = {1'b0, winner, cache_axi_fill[winner].rid};
      grant_addr = {cache_axi_fill[winner].line_addr, 6'b000000};
      grant_len  = FILL_LEN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= ar_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_grant) begin
      ar_id_q   <= grant_id;
      ar_addr_q <= grant_addr;
      ar_len_q  <= grant_len;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid    = ar_id_q;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = ar_len_q;
  assign m_axi_arsize  = AR_SIZE_32B;
  assign m_axi_arburst = AR_BURST_INCR;
  assign m_axi_arcache = AR_CACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'b000;

  // ---------------------------------------------------------------------------
  // Read data register and routing
  // ---------------------------------------------------------------------------
  // RREADY rises one cycle after the reset release, so a release that reaches
  // some flops a cycle late cannot split a first-cycle beat. Every requester
  // has room for its beats before its address is issued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign m_axi_rready = reset_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_q    <= m_axi_rid;
      r_data_q  <= m_axi_rdata;
      r_error_q <= m_axi_rresp[1];
      r_last_q  <= m_axi_rlast;
    end
  end

  assign r_mesh = r_id_q[ID_MESH_BIT];
  assign r_eye  = r_id_q[ID_EYE_BIT];

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_route
    assign axi_cache_beat_valid[eye] = r_valid_q && !r_mesh && (r_eye == 1'(eye));
    assign axi_mesh_beat_valid[eye] = r_valid_q && r_mesh && (r_eye == 1'(eye));

    assign axi_cache_beat[eye] = '{
            rid: r_id_q[READ_ID_W-1:0],
            beat: r_last_q,
            error: r_error_q,
            data: r_data_q
        };

    assign axi_mesh_beat[eye] = '{
            tag: r_id_q[MESH_TAG_W-1:0],
            last: r_last_q,
            error: r_error_q,
            data: r_data_q
        };
  end

  // EXOKAY and OKAY are both success, so only the upper response bit is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rresp;
  assign unused_rresp = m_axi_rresp[0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
