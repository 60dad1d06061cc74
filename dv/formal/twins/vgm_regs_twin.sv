// =============================================================================
// vgm_regs_twin.sv : random AXI4-Lite master and eyes for vgm_regs
// =============================================================================
module vgm_regs_twin
  import vgm_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                awvalid_q;
  logic                awready;
  logic [        11:0] awaddr_q;
  logic                wvalid_q;
  logic                wready;
  logic [        31:0] wdata_q;
  logic [         3:0] wstrb_q;
  logic                bvalid;
  logic                bready;
  logic                arvalid_q;
  logic                arready;
  logic [        11:0] araddr_q;
  logic                rvalid;
  logic                rready;
  logic [NUM_EYES-1:0] rollover;
  logic [        63:0] dice_q;

  vgm_regs dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (awvalid_q),
    .s_axil_awready       (awready),
    .s_axil_awaddr        (awaddr_q),
    .s_axil_awprot        (3'b000),
    .s_axil_wvalid        (wvalid_q),
    .s_axil_wready        (wready),
    .s_axil_wdata         (wdata_q),
    .s_axil_wstrb         (wstrb_q),
    .s_axil_bvalid        (bvalid),
    .s_axil_bready        (bready),
    .s_axil_bresp         (),
    .s_axil_arvalid       (arvalid_q),
    .s_axil_arready       (arready),
    .s_axil_araddr        (araddr_q),
    .s_axil_arprot        (3'b000),
    .s_axil_rvalid        (rvalid),
    .s_axil_rready        (rready),
    .s_axil_rdata         (),
    .s_axil_rresp         (),
    .irq                  (),
    .regs_eye_cfg         (),
    .regs_eye_flip_arm    (),
    .regs_pose_enable     (),
    .eye_regs_rollover    (rollover),
    .eye_regs_flip_band   ('0),
    .eye_regs_flip_pending('0),
    .eye_regs_event       ('0),
    .eye_regs_frame_crc   ({dice_q[31:0], dice_q[63:32]})
  );

  always_ff @(posedge clk) dice_q <= {$urandom, $urandom};

  assign bready   = dice_q[0] || dice_q[1];
  assign rready   = dice_q[2] || dice_q[3];
  assign rollover = dice_q[5:4] & {NUM_EYES{dice_q[6] && dice_q[7]}};

  // ---------------------------------------------------------------------------
  // Master
  // ---------------------------------------------------------------------------
  // Address and data phases run apart. Writes go mostly to CTRL, with and
  // without the COMMIT bit and its strobe, and to the eyes' enable bits, so
  // that COMMITs are taken at once, at rollovers and while one is pending.
  // Reads go mostly to EPOCH.
  localparam logic [7:0][11:0] WRITE_ADDR = '{
      12'h008,
      12'h008,
      12'h008,
      12'h100,
      12'h200,
      12'h104,
      12'h010,
      12'h300
  };
  localparam logic [3:0][11:0] READ_ADDR = '{12'h018, 12'h018, 12'h00C, 12'h008};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      arvalid_q <= 1'b0;
      awaddr_q  <= '0;
      wdata_q   <= '0;
      wstrb_q   <= '0;
      araddr_q  <= '0;
    end else begin
      if (!awvalid_q || awready) begin
        awvalid_q <= $urandom_range(2, 0) == 0;
        awaddr_q  <= WRITE_ADDR[$urandom_range(7, 0)];
      end
      if (!wvalid_q || wready) begin
        wvalid_q <= $urandom_range(2, 0) == 0;
        wdata_q  <= {$urandom_range(65535, 0), 15'($urandom), 1'($urandom_range(3, 0) != 0)};
        wstrb_q  <= ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;
      end
      if (!arvalid_q || arready) begin
        arvalid_q <= $urandom_range(3, 0) == 0;
        araddr_q  <= READ_ADDR[$urandom_range(3, 0)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------
  int unsigned commit_count;
  int unsigned reject_count;
  int unsigned applied_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_count  <= 0;
      reject_count  <= 0;
      applied_count <= 0;
    end else begin
      commit_count  <= commit_count + 32'(dut.commit_fire);
      reject_count  <= reject_count + 32'(dut.commit_reject);
      applied_count <= applied_count + 32'(dut.commit_applied);
    end
  end

  final
    $display(
        "twin: %0d COMMIT writes, %0d refused, %0d applied",
        commit_count,
        reject_count,
        applied_count
    );

endmodule
