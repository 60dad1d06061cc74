// =============================================================================
// vgm_mesh_fetch_checker.sv : mesh fetcher burst and read assertions
// =============================================================================
module vgm_mesh_fetch_checker
  import vgm_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        timing_mesh_rollover,
  input logic      [     LINE_W-1:0] timing_mesh_h_active,
  input logic      [FRAME_TAG_W-1:0] timing_mesh_tag,
  input logic                        coord_mesh_line_valid,
  input logic      [FRAME_TAG_W-1:0] coord_mesh_frame_tag,
  input logic                        alloc,
  input logic                        fetch_active,
  input logic      [FRAME_TAG_W-1:0] fetch_tag,
  input logic                        next_pending,
  input logic      [            3:0] slot_fill,
  input logic      [            3:0] slot_valid,
  input logic                        mesh_axi_req_valid,
  input logic                        axi_mesh_req_ready,
  input mesh_req_t                   mesh_axi_req,
  input logic                        axi_mesh_beat_valid,
  input logic      [            3:0] axi_mesh_beat_tag,
  input logic                        axi_mesh_beat_last,
  input logic                        coord_mesh_rd_en,
  input logic                        coord_mesh_rd_trace,
  input logic                        mesh_coord_ready,
  input logic                        mesh_coord_trace_ready,
  input logic      [            3:0] read_hit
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

  // ---------------------------------------------------------------------------
  // Slots in fill
  // ---------------------------------------------------------------------------
  // A slot leaves fill only by becoming valid on a beat of its own, so it is
  // never freed or taken again while beats are due to it.
  for (genvar s = 0; s < 4; s++) begin : g_fill
    a_fill_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_fill[s] |=> slot_fill[s] ||
        (slot_valid[s] && $past(axi_mesh_beat_valid && (axi_mesh_beat_tag[3:2] == 2'(s)))));
  end

  // ---------------------------------------------------------------------------
  // Frames the pixel path has left
  // ---------------------------------------------------------------------------
  // A frame is left once the requested line moves to another frame, and is
  // new again when a rollover announces its tag.
  logic [FRAME_TAG_W-1:0] line_tag_q;
  logic                   line_seen_q;
  logic [            3:0] left_q;
  logic [            3:0] left_now;

  always_comb begin
    left_now = left_q;
    if (coord_mesh_line_valid && line_seen_q && (coord_mesh_frame_tag != line_tag_q)) begin
      left_now[line_tag_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_tag_q  <= '0;
      line_seen_q <= 1'b0;
      left_q      <= '0;
    end else begin
      if (coord_mesh_line_valid) begin
        line_tag_q  <= coord_mesh_frame_tag;
        line_seen_q <= 1'b1;
      end
      left_q <= left_now;
      if (timing_mesh_rollover) begin
        left_q[timing_mesh_tag] <= 1'b0;
      end
    end
  end

  a_left_no_row :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !left_now[fetch_tag]);

  // The cycle in which the pixel path leaves the fetch frame is the one that
  // drops it, so the rule holds from the next cycle.
  a_left_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_active && next_pending |-> !left_q[fetch_tag]);

endmodule

bind vgm_mesh_fetch vgm_mesh_fetch_checker u_mesh_fetch_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .timing_mesh_rollover  (timing_mesh_rollover),
  .timing_mesh_h_active  (timing_mesh_frame.h_active),
  .timing_mesh_tag       (timing_mesh_frame.frame_tag),
  .coord_mesh_line_valid (coord_mesh_line_valid),
  .coord_mesh_frame_tag  (coord_mesh_frame_tag),
  .alloc                 (alloc),
  .fetch_active          (fetch_active_q),
  .fetch_tag             (fetch_tag_q),
  .next_pending          (next_pending_q),
  .slot_fill             ({slot_q[3].state == SLOT_FILL, slot_q[2].state == SLOT_FILL,
                           slot_q[1].state == SLOT_FILL, slot_q[0].state == SLOT_FILL}),
  .slot_valid            ({slot_q[3].state == SLOT_VALID, slot_q[2].state == SLOT_VALID,
                           slot_q[1].state == SLOT_VALID, slot_q[0].state == SLOT_VALID}),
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
