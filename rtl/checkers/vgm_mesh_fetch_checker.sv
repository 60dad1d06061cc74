// =============================================================================
// vgm_mesh_fetch_checker.sv : mesh fetcher burst and read assertions
// =============================================================================
module vgm_mesh_fetch_checker
  import vgm_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   timing_mesh_rollover,
  input logic      [LINE_W-1:0] timing_mesh_h_active,
  input logic                   mesh_axi_req_valid,
  input logic                   axi_mesh_req_ready,
  input mesh_req_t              mesh_axi_req,
  input logic                   axi_mesh_beat_valid,
  input logic      [       3:0] axi_mesh_beat_tag,
  input logic                   axi_mesh_beat_last,
  input logic                   coord_mesh_rd_en,
  input logic                   coord_mesh_rd_trace,
  input logic                   mesh_coord_ready,
  input logic                   mesh_coord_trace_ready,
  input logic      [       3:0] read_hit
);

  logic [15:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      if (axi_mesh_beat_valid && axi_mesh_beat_last) begin
        outstanding_q[axi_mesh_beat_tag] <= 1'b0;
      end
      if (mesh_axi_req_valid && axi_mesh_req_ready) begin
        outstanding_q[mesh_axi_req.tag] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame size, at most 69 vertices of 16 bytes per row slot
  // ---------------------------------------------------------------------------
  a_row_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_mesh_rollover |-> timing_mesh_h_active <= LINE_W'(32 * (MESH_COLS_MAX - 1)));

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid && !axi_mesh_req_ready |=> mesh_axi_req_valid);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid && !axi_mesh_req_ready |=> mesh_axi_req == $past(
      mesh_axi_req
  ));

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid |-> mesh_axi_req.addr[4:0] == '0);

  a_req_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid |->
      (13'(mesh_axi_req.addr[11:0]) + ((13'(mesh_axi_req.len) + 13'd1) << 5)) <= 13'h1000);

  a_tag_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid && axi_mesh_req_ready |-> !outstanding_q[mesh_axi_req.tag]);

  // ---------------------------------------------------------------------------
  // Responses and reads
  // ---------------------------------------------------------------------------
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_mesh_beat_valid |-> outstanding_q[axi_mesh_beat_tag]);

  a_read_resident :
  assert property (@(posedge clk) disable iff (!rst_n) coord_mesh_rd_en |-> $onehot(read_hit));

  // A read names a line whose rows were reported resident
  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_mesh_rd_en |-> (coord_mesh_rd_trace ? mesh_coord_trace_ready : mesh_coord_ready));

endmodule

bind vgm_mesh_fetch vgm_mesh_fetch_checker u_mesh_fetch_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .timing_mesh_rollover  (timing_mesh_rollover),
  .timing_mesh_h_active  (timing_mesh_frame.h_active),
  .mesh_axi_req_valid    (mesh_axi_req_valid),
  .axi_mesh_req_ready    (axi_mesh_req_ready),
  .mesh_axi_req          (mesh_axi_req),
  .axi_mesh_beat_valid   (axi_mesh_beat_valid),
  .axi_mesh_beat_tag     (axi_mesh_beat.tag),
  .axi_mesh_beat_last    (axi_mesh_beat.last),
  .coord_mesh_rd_en      (coord_mesh_rd_en),
  .coord_mesh_rd_trace   (coord_mesh_rd_trace),
  .mesh_coord_ready      (mesh_coord_ready),
  .mesh_coord_trace_ready(mesh_coord_trace_ready),
  .read_hit              (read_hit)
);
