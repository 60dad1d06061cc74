// =============================================================================
// vgm_mesh_fetch.sv : three-row mesh buffer with AXI row fetch
// =============================================================================
module vgm_mesh_fetch
  import vgm_pkg::*;
#(
  // Both eyes are identical; the index only names the instance.
  /* verilator lint_off UNUSEDPARAM */
  parameter logic EYE = 1'b0
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           timing_mesh_rollover,
  input  frame_cfg_t                     timing_mesh_frame,
  output logic                           mesh_axi_req_valid,
  input  logic                           axi_mesh_req_ready,
  output mesh_req_t                      mesh_axi_req,
  input  logic                           axi_mesh_beat_valid,
  input  mesh_beat_t                     axi_mesh_beat,
  input  logic                           coord_mesh_line_valid,
  input  logic         [     LINE_W-1:0] coord_mesh_line,
  input  logic         [FRAME_TAG_W-1:0] coord_mesh_frame_tag,
  output logic                           mesh_coord_ready,
  input  logic                           coord_mesh_trace_line_valid,
  input  logic         [     LINE_W-1:0] coord_mesh_trace_line,
  input  logic         [FRAME_TAG_W-1:0] coord_mesh_trace_frame_tag,
  output logic                           mesh_coord_trace_ready,
  input  logic                           coord_mesh_rd_en,
  input  logic                           coord_mesh_rd_trace,
  input  logic                           coord_mesh_rd_lower,
  input  logic         [ MESH_COL_W-1:0] coord_mesh_rd_col,
  output mesh_vertex_t                   mesh_coord_rd_vertex,
  output logic                           mesh_coord_rd_error,
  output logic                           mesh_regs_error
);

  // Two rows for the pixel path, and two more so that the prefetch trace can
  // read the next frame's first rows while the last band is generated.
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned BURST_W = 2;  // a row takes at most four bursts
  localparam int unsigned NUM_TAGS = 1 << (SLOT_W + BURST_W);
  localparam int unsigned WORD_W = 6;  // 32-byte words of a row
  localparam int unsigned RAM_DEPTH = NUM_SLOTS << WORD_W;
  localparam int unsigned RAM_AW = SLOT_W + WORD_W;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned VERTEX_W = $bits(mesh_vertex_t);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_VALID
  } slot_state_e;

  typedef struct packed {
    slot_state_e            state;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [MESH_ROW_W-1:0]  row;
    logic                   error;
    logic [WORD_W-1:0]      beats_left;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Frame configuration
  // ---------------------------------------------------------------------------
  // The fetch frame is the one whose rows are being requested from memory. A
  // rollover's configuration waits in next_cfg_q until every row of the fetch
  // frame has been started, or until the pixel path requests a line of the
  // waiting frame. The rest of the fetch frame is then dropped, because no
  // line will read it, and rows already in fill keep their slots until their
  // last beat.
  logic       [FRAME_TAG_W-1:0] fetch_tag_q;
  logic       [     LINE_W-1:0] fetch_h_active_q;
  logic       [     LINE_W-1:0] fetch_v_active_q;
  logic       [           15:0] fetch_pitch_q;
  // The epoch tag is not needed for mesh rows.
  /* verilator lint_off UNUSEDSIGNAL */
  frame_cfg_t                   next_cfg_q;
  frame_cfg_t                   load_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         next_pending_q;
  logic                         fetch_active_q;
  logic                         fetch_left;
  logic                         fetch_done;
  logic       [ MESH_ROW_W-1:0] fetch_row_q;
  logic       [     ADDR_W-1:0] row_addr_q;
  logic       [ MESH_ROW_W-1:0] fetch_last_row;
  logic       [     WORD_W-1:0] fetch_row_beats;
  logic       [ MESH_COL_W-1:0] fetch_cols;

  assign fetch_last_row  = MESH_ROW_W'((fetch_v_active_q + LINE_W'(31)) >> 5);
  assign fetch_cols      = MESH_COL_W'((fetch_h_active_q + LINE_W'(31)) >> 5) + 1'b1;
  assign fetch_row_beats = WORD_W'((fetch_cols + 1'b1) >> 1);

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  slot_t [ NUM_SLOTS-1:0] slot_q;
  logic  [ NUM_SLOTS-1:0] slot_free;
  logic  [ NUM_SLOTS-1:0] slot_release;
  logic  [    SLOT_W-1:0] alloc_slot;
  logic                   alloc;
  logic  [MESH_ROW_W-1:0] want_row;

  assign want_row = MESH_ROW_W'(coord_mesh_line >> 5);

  always_comb begin
    alloc_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      slot_free[s] = (slot_q[s].state == SLOT_FREE);
      if (slot_free[s]) begin
        alloc_slot = SLOT_W'(s);
      end
    end
  end

  // A filled row is released once the requested line has moved past it, or
  // when it belongs to the other frame and no next frame is being fetched. A
  // row that the trace line still names is kept.
  logic [MESH_ROW_W-1:0] trace_want_row;
  logic [ NUM_SLOTS-1:0] trace_holds;

  assign trace_want_row = MESH_ROW_W'(coord_mesh_trace_line >> 5);

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      trace_holds[s] = coord_mesh_trace_line_valid &&
                       (slot_q[s].frame_tag == coord_mesh_trace_frame_tag) &&
                       ((slot_q[s].row == trace_want_row) ||
                        (slot_q[s].row == trace_want_row + 1'b1));
      slot_release[s] = coord_mesh_line_valid && (slot_q[s].state == SLOT_VALID) &&
          !trace_holds[s] &&
          (((slot_q[s].frame_tag == coord_mesh_frame_tag) && (slot_q[s].row < want_row)) ||
           ((slot_q[s].frame_tag != coord_mesh_frame_tag) &&
            (fetch_tag_q == coord_mesh_frame_tag)));
    end
  end

  // ---------------------------------------------------------------------------
  // Burst issue
  // ---------------------------------------------------------------------------
  logic                issue_busy_q;
  logic [  ADDR_W-1:0] issue_addr_q;
  logic [  WORD_W-1:0] issue_left_q;
  logic [  WORD_W-1:0] issue_word_q;
  logic [ BURST_W-1:0] issue_burst_q;
  logic [  SLOT_W-1:0] issue_slot_q;
  logic                form;
  logic [         7:0] to_boundary;
  logic [         4:0] burst_beats;
  logic [  WORD_W-1:0] tag_word_q    [NUM_TAGS];
  logic [NUM_TAGS-1:0] tag_error_q;

  assign fetch_left = next_pending_q && coord_mesh_line_valid &&
                      (coord_mesh_frame_tag == next_cfg_q.frame_tag);
  assign load_cfg = next_pending_q ? next_cfg_q : timing_mesh_frame;
  assign alloc = fetch_active_q && !fetch_left && !issue_busy_q && (slot_free != '0);
  assign fetch_done = !fetch_active_q || fetch_left || (alloc && (fetch_row_q == fetch_last_row));
  assign form = issue_busy_q && (!mesh_axi_req_valid || axi_mesh_req_ready);

  // Beats left before the next 4 KiB boundary
  assign to_boundary = 8'((13'h1000 - {1'b0, issue_addr_q[11:0]}) >> 5);

  always_comb begin
    burst_beats = 5'(MAX_BURST);
    if (issue_left_q < WORD_W'(burst_beats)) begin
      burst_beats = 5'(issue_left_q);
    end
    if (to_boundary < 8'(burst_beats)) begin
      burst_beats = 5'(to_boundary);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_tag_q      <= '0;
      fetch_h_active_q <= '0;
      fetch_v_active_q <= '0;
      fetch_pitch_q    <= '0;
      next_cfg_q       <= '0;
      next_pending_q   <= 1'b0;
      fetch_active_q   <= 1'b0;
      fetch_row_q      <= '0;
      row_addr_q       <= '0;
      issue_busy_q     <= 1'b0;
      issue_addr_q     <= '0;
      issue_left_q     <= '0;
      issue_word_q     <= '0;
      issue_burst_q    <= '0;
      issue_slot_q     <= '0;
    end else begin
      // Frame sequencing
      if (alloc) begin
        fetch_row_q <= fetch_row_q + 1'b1;
        row_addr_q  <= row_addr_q + ADDR_W'(fetch_pitch_q);
      end
      if (fetch_done && (next_pending_q || timing_mesh_rollover)) begin
        fetch_tag_q      <= load_cfg.frame_tag;
        fetch_h_active_q <= load_cfg.h_active;
        fetch_v_active_q <= load_cfg.v_active;
        fetch_pitch_q    <= load_cfg.mesh_pitch;
        row_addr_q       <= {load_cfg.mesh_base, 5'b0};
        fetch_row_q      <= '0;
        fetch_active_q   <= 1'b1;
      end else if (fetch_done) begin
        fetch_active_q <= 1'b0;
      end

      // A rollover waits unless the fetch frame is done and no frame waits,
      // and it replaces a waiting frame that is not loaded in its cycle.
      if (timing_mesh_rollover && !(fetch_done && !next_pending_q)) begin
        next_cfg_q     <= timing_mesh_frame;
        next_pending_q <= 1'b1;
      end else if (fetch_done) begin
        next_pending_q <= 1'b0;
      end

      // Row to bursts
      if (alloc) begin
        issue_busy_q  <= 1'b1;
        issue_addr_q  <= row_addr_q;
        issue_left_q  <= fetch_row_beats;
        issue_word_q  <= '0;
        issue_burst_q <= '0;
        issue_slot_q  <= alloc_slot;
      end else if (form) begin
        issue_addr_q  <= issue_addr_q + ADDR_W'(burst_beats) * ADDR_W'(BEAT_BYTES);
        issue_left_q  <= issue_left_q - WORD_W'(burst_beats);
        issue_word_q  <= issue_word_q + WORD_W'(burst_beats);
        issue_burst_q <= issue_burst_q + 1'b1;
        issue_busy_q  <= (issue_left_q != WORD_W'(burst_beats));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_axi_req_valid <= 1'b0;
      mesh_axi_req       <= '0;
    end else if (form) begin
      mesh_axi_req_valid <= 1'b1;
      mesh_axi_req.addr  <= issue_addr_q;
      mesh_axi_req.len   <= 4'(burst_beats - 1'b1);
      mesh_axi_req.tag   <= {issue_slot_q, issue_burst_q};
    end else if (axi_mesh_req_ready) begin
      mesh_axi_req_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Response beats
  // ---------------------------------------------------------------------------
  logic [SLOT_W-1:0] beat_slot;
  logic [RAM_AW-1:0] beat_addr;

  assign beat_slot = axi_mesh_beat.tag[SLOT_W+BURST_W-1:BURST_W];
  assign beat_addr = {beat_slot, tag_word_q[axi_mesh_beat.tag]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_error_q     <= '0;
      mesh_regs_error <= 1'b0;
    end else begin
      mesh_regs_error <= 1'b0;
      if (form) begin
        tag_error_q[{issue_slot_q, issue_burst_q}] <= 1'b0;
      end
      if (axi_mesh_beat_valid) begin
        tag_error_q[axi_mesh_beat.tag] <= tag_error_q[axi_mesh_beat.tag] || axi_mesh_beat.error;
        if (axi_mesh_beat.last) begin
          mesh_regs_error <= tag_error_q[axi_mesh_beat.tag] || axi_mesh_beat.error;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (form) begin
      tag_word_q[{issue_slot_q, issue_burst_q}] <= issue_word_q;
    end
    if (axi_mesh_beat_valid) begin
      tag_word_q[axi_mesh_beat.tag] <= tag_word_q[axi_mesh_beat.tag] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (alloc && (alloc_slot == SLOT_W'(s))) begin
          slot_q[s].state      <= SLOT_FILL;
          slot_q[s].frame_tag  <= fetch_tag_q;
          slot_q[s].row        <= fetch_row_q;
          slot_q[s].error      <= 1'b0;
          slot_q[s].beats_left <= fetch_row_beats;
        end else if (axi_mesh_beat_valid && (beat_slot == SLOT_W'(s))) begin
          slot_q[s].beats_left <= slot_q[s].beats_left - 1'b1;
          slot_q[s].error      <= slot_q[s].error || axi_mesh_beat.error;
          if (slot_q[s].beats_left == WORD_W'(1)) begin
            slot_q[s].state <= SLOT_VALID;
          end
        end else if (slot_release[s]) begin
          slot_q[s].state <= SLOT_FREE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row storage
  // ---------------------------------------------------------------------------
  logic [ MESH_ROW_W-1:0] read_row;
  logic [     SLOT_W-1:0] read_slot;
  logic [  NUM_SLOTS-1:0] read_hit;
  logic                   read_half_q;
  logic                   read_error_q;
  logic [ AXI_DATA_W-1:0] read_data;

  logic [FRAME_TAG_W-1:0] read_tag;

  assign read_row  = (coord_mesh_rd_trace ? trace_want_row : want_row) + MESH_ROW_W'(coord_mesh_rd_lower);
  assign read_tag = coord_mesh_rd_trace ? coord_mesh_trace_frame_tag : coord_mesh_frame_tag;

  always_comb begin
    read_slot = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      read_hit[s] = (slot_q[s].state == SLOT_VALID) && (slot_q[s].frame_tag == read_tag) &&
                    (slot_q[s].row == read_row);
      if (read_hit[s]) begin
        read_slot = SLOT_W'(s);
      end
    end
  end

  vgm_ram_1r1w #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(AXI_DATA_W)
  ) u_rows (
    .clk      (clk),
    .rst_n    (rst_n),
    .ram_we   (axi_mesh_beat_valid),
    .ram_waddr(beat_addr),
    .ram_wdata(axi_mesh_beat.data),
    .ram_re   (coord_mesh_rd_en),
    .ram_raddr({read_slot, coord_mesh_rd_col[MESH_COL_W-1:1]}),
    .ram_rdata(read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_half_q  <= 1'b0;
      read_error_q <= 1'b0;
    end else if (coord_mesh_rd_en) begin
      read_half_q  <= coord_mesh_rd_col[0];
      read_error_q <= slot_q[read_slot].error;
    end
  end

  assign mesh_coord_rd_vertex = read_half_q ? read_data[VERTEX_W+:VERTEX_W] : read_data[VERTEX_W-1:0];
  assign mesh_coord_rd_error = read_error_q;

  // ---------------------------------------------------------------------------
  // Ready for the requested lines
  // ---------------------------------------------------------------------------
  function automatic logic rows_resident(input slot_t [NUM_SLOTS-1:0] slots,
                                         input logic [FRAME_TAG_W-1:0] tag,
                                         input logic [MESH_ROW_W-1:0] row);
    logic first;
    logic second;
    first  = 1'b0;
    second = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if ((slots[s].state == SLOT_VALID) && (slots[s].frame_tag == tag)) begin
        first  = first || (slots[s].row == row);
        second = second || (slots[s].row == row + 1'b1);
      end
    end
    return first && second;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_coord_ready       <= 1'b0;
      mesh_coord_trace_ready <= 1'b0;
    end else begin
      mesh_coord_ready <= coord_mesh_line_valid && rows_resident(
          slot_q, coord_mesh_frame_tag, want_row
      );
      mesh_coord_trace_ready <= coord_mesh_trace_line_valid && rows_resident(
          slot_q, coord_mesh_trace_frame_tag, trace_want_row
      );
    end
  end

endmodule
