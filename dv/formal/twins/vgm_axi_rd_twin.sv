// =============================================================================
// vgm_axi_rd_twin.sv : random requesters and interconnect for vgm_axi_rd
// =============================================================================
module vgm_axi_rd_twin
  import vgm_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  localparam int unsigned ID_NUM = 2 ** AXI_ID_W;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                                  arvalid;
  logic                                  arready;
  logic      [AXI_ID_W-1:0]              arid;
  logic      [         7:0]              arlen;
  logic                                  rvalid;
  logic                                  rready;
  logic      [AXI_ID_W-1:0]              rid;
  logic                                  rlast;
  logic      [NUM_EYES-1:0]              fill_valid_q;
  logic      [NUM_EYES-1:0]              fill_ready;
  fill_req_t [NUM_EYES-1:0]              fill_q;
  logic      [NUM_EYES-1:0]              mesh_valid_q;
  logic      [NUM_EYES-1:0]              mesh_ready;
  mesh_req_t [NUM_EYES-1:0]              mesh_q;
  logic      [NUM_EYES-1:0][SLACK_W-1:0] slack;
  logic      [        63:0]              dice_q;

  vgm_axi_rd dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_arvalid       (arvalid),
    .m_axi_arready       (arready),
    .m_axi_arid          (arid),
    .m_axi_araddr        (),
    .m_axi_arlen         (arlen),
    .m_axi_arsize        (),
    .m_axi_arburst       (),
    .m_axi_arcache       (),
    .m_axi_arprot        (),
    .m_axi_rvalid        (rvalid),
    .m_axi_rready        (rready),
    .m_axi_rid           (rid),
    .m_axi_rdata         ({dice_q, dice_q, dice_q, dice_q}),
    .m_axi_rresp         (2'b00),
    .m_axi_rlast         (rlast),
    .cache_axi_fill_valid(fill_valid_q),
    .axi_cache_fill_ready(fill_ready),
    .cache_axi_fill      (fill_q),
    .axi_cache_beat_valid(),
    .axi_cache_beat      (),
    .mesh_axi_req_valid  (mesh_valid_q),
    .axi_mesh_req_ready  (mesh_ready),
    .mesh_axi_req        (mesh_q),
    .axi_mesh_beat_valid (),
    .axi_mesh_beat       (),
    .timing_axi_slack    (slack)
  );

  always_ff @(posedge clk) dice_q <= {$urandom, $urandom};

  // Slack of 0 or 1 per eye, so that ties are common
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      slack[e] = SLACK_W'(dice_q[e]);
    end
  end

  // ---------------------------------------------------------------------------
  // Record per ARID
  // ---------------------------------------------------------------------------
  // An ARID is granted at its requester handshake, sent at its AR handshake and
  // closed by its last beat. Requesters use two read IDs and two mesh tags
  // per eye, so that every ARID is reused often.
  logic [ID_NUM-1:0]      granted_q;
  logic [ID_NUM-1:0]      sent_q;
  logic [ID_NUM-1:0][4:0] beats_left_q;
  logic                   ar_take;
  logic                   r_take;

  assign ar_take = arvalid && arready;
  assign r_take  = rvalid && rready;

  function automatic logic [AXI_ID_W-1:0] fill_arid(input int eye, input logic [READ_ID_W-1:0] id);
    return {1'b0, 1'(eye), id};
  endfunction

  function automatic logic [AXI_ID_W-1:0] mesh_arid(input int eye, input logic [3:0] tag);
    return {1'b1, 1'(eye), 3'b000, tag};
  endfunction

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= '0;
      mesh_valid_q <= '0;
      fill_q       <= '0;
      mesh_q       <= '0;
    end else begin
      for (int e = 0; e < NUM_EYES; e++) begin
        logic [READ_ID_W-1:0] id;
        logic [          3:0] tag;
        logic                 fill_taken;
        logic                 mesh_taken;
        id         = READ_ID_W'($urandom_range(1, 0));
        tag        = 4'($urandom_range(1, 0));
        fill_taken = fill_valid_q[e] && fill_ready[e];
        mesh_taken = mesh_valid_q[e] && mesh_ready[e];
        if (!fill_valid_q[e] || fill_taken) begin
          fill_valid_q[e] <= ($urandom_range(
              3, 0
          ) != 0) && !granted_q[fill_arid(
              e, id
          )] && !(fill_taken && (fill_q[e].rid == id));
          fill_q[e].rid <= id;
          fill_q[e].flip <= ($urandom_range(3, 0) == 0);
          fill_q[e].line_addr <= LINE_ADDR_W'({$urandom, $urandom});
        end
        if (!mesh_valid_q[e] || mesh_taken) begin
          mesh_valid_q[e] <= ($urandom_range(
              3, 0
          ) == 0) && !granted_q[mesh_arid(
              e, tag
          )] && !(mesh_taken && (mesh_q[e].tag == tag));
          mesh_q[e].tag <= tag;
          mesh_q[e].len <= 4'($urandom_range(3, 0));
          mesh_q[e].addr <= ADDR_W'({$urandom, $urandom}) & ~ADDR_W'(31);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // AR is taken three cycles in four, and a beat of any sent burst may come
  // back in any cycle, bursts interleaved.
  logic [AXI_ID_W-1:0] pick;
  logic                found;

  assign arready = dice_q[8] || dice_q[9];

  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int i = 0; i < ID_NUM; i++) begin
      logic [AXI_ID_W-1:0] id;
      id = dice_q[23:16] + AXI_ID_W'(i);
      if (!found && sent_q[id]) begin
        found = 1'b1;
        pick  = id;
      end
    end
  end

  assign rvalid = found && (dice_q[24] || dice_q[25]);
  assign rid    = pick;
  assign rlast  = beats_left_q[pick] == 5'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q    <= '0;
      sent_q       <= '0;
      beats_left_q <= '0;
    end else begin
      if (r_take) begin
        beats_left_q[rid] <= beats_left_q[rid] - 1'b1;
        if (rlast) begin
          granted_q[rid] <= 1'b0;
          sent_q[rid]    <= 1'b0;
        end
      end
      if (ar_take) begin
        sent_q[arid]       <= 1'b1;
        beats_left_q[arid] <= 5'(arlen) + 1'b1;
      end
      for (int e = 0; e < NUM_EYES; e++) begin
        if (fill_valid_q[e] && fill_ready[e]) granted_q[fill_arid(e, fill_q[e].rid)] <= 1'b1;
        if (mesh_valid_q[e] && mesh_ready[e]) granted_q[mesh_arid(e, mesh_q[e].tag)] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------
  int unsigned fill_count;
  int unsigned flip_count;
  int unsigned mesh_count;
  int unsigned burst_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count  <= 0;
      flip_count  <= 0;
      mesh_count  <= 0;
      burst_count <= 0;
    end else begin
      fill_count  <= fill_count + $countones(fill_valid_q & fill_ready);
      for (int e = 0; e < NUM_EYES; e++) begin
        if (fill_valid_q[e] && fill_ready[e] && fill_q[e].flip) flip_count <= flip_count + 1;
      end
      mesh_count  <= mesh_count + $countones(mesh_valid_q & mesh_ready);
      burst_count <= burst_count + 32'(r_take && rlast);
    end
  end

  final
    $display(
        "twin: %0d fills (%0d flip), %0d mesh requests, %0d bursts closed", fill_count, flip_count,
        mesh_count, burst_count
    );

endmodule
