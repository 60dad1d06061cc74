// =============================================================================
// vgm_coord_setup.sv : per-line mesh interpolation and vertex transform
// =============================================================================
module vgm_coord_setup
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Next line from the band store
  input  logic                           lines_setup_valid,
  // The last-band, flip and v_active fields are for other units.
  /* verilator lint_off UNUSEDSIGNAL */
  input  band_job_t                      lines_setup_job,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [LINE_IN_BAND_W-1:0] lines_setup_index,
  input  line_hom_t                      lines_setup_first,
  input  hom_diff_t                      lines_setup_diff,
  output logic                           setup_lines_take,

  // Dropped line
  input logic              abort_setup_valid,
  input logic [LINE_W-1:0] abort_setup_line,

  // Mesh row buffer
  output logic                           coord_mesh_line_valid,
  output logic         [     LINE_W-1:0] coord_mesh_line,
  output logic         [FRAME_TAG_W-1:0] coord_mesh_frame_tag,
  input  logic                           mesh_coord_ready,
  output logic                           coord_mesh_rd_en,
  output logic                           coord_mesh_rd_lower,
  output logic         [ MESH_COL_W-1:0] coord_mesh_rd_col,
  input  mesh_vertex_t                   mesh_coord_rd_vertex,
  input  logic                           mesh_coord_rd_error,

  // Line of the pixel path, for the trace
  output logic                   setup_trace_valid,
  output logic [     LINE_W-1:0] setup_trace_line,
  output logic [FRAME_TAG_W-1:0] setup_trace_tag,

  // Cell queue
  input  logic  [CELL_CNT_W-1:0] cell_setup_count,
  output logic                   setup_cell_push,
  output cell_t                  setup_cell
);

  localparam int unsigned COL_PERIOD = NUM_QTY;
  localparam int unsigned TIMER_W = 4;
  localparam int unsigned WPROD_W = POS_W + WEIGHT_W + 1;
  localparam int unsigned FLIGHT_W = 3;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_REQUEST,
    SETUP_SETTLE,
    SETUP_WAIT,
    SETUP_COLUMNS
  } setup_state_e;

  // Column token through the interpolation and transform stages
  typedef struct packed {
    logic [MESH_COL_W-1:0] col;
    logic [LINE_W-1:0]     line;
    logic                  last_col;
    logic                  error;
  } col_tok_t;

  typedef struct packed {
    logic signed [QPOS_W-1:0] x;
    logic signed [QPOS_W-1:0] y;
  } qpos_t;

  // ---------------------------------------------------------------------------
  // Line and column sequencing
  // ---------------------------------------------------------------------------
  setup_state_e                   state_q;
  line_info_t                     info_q        [2];
  line_hom_t                      hom_q         [2];
  logic         [     LINE_W-1:0] line_q;
  logic         [ MESH_COL_W-1:0] col_q;
  logic                           second_read_q;
  logic         [    TIMER_W-1:0] col_timer_q;
  logic         [            2:0] reserved_q;
  logic         [   FLIGHT_W-1:0] flight_q      [2];
  logic         [ MESH_COL_W-1:0] last_col;
  logic                           new_slot;
  logic                           abort_hit;
  logic                           col_ready;
  logic                           col_start;
  logic                           line_done;
  logic                           col_retire;
  logic                           cell_push_q;
  logic         [     LINE_W-1:0] cur_h_active;
  logic         [FRAME_TAG_W-1:0] cur_frame_tag;

  assign cur_h_active = info_q[line_q[0]].h_active;
  assign cur_frame_tag = info_q[line_q[0]].frame_tag;
  assign last_col = MESH_COL_W'((cur_h_active + LINE_W'(31)) >> 5);
  assign abort_hit = abort_setup_valid && (abort_setup_line == line_q);
  assign col_ready = (col_timer_q == TIMER_W'(COL_PERIOD - 1)) &&
                     ((col_q == '0) || (4'(cell_setup_count) + 4'(reserved_q) < 4'(CELL_DEPTH)));
  assign col_start = (state_q == SETUP_COLUMNS) && !second_read_q && !abort_hit && col_ready;
  assign line_done = ((state_q == SETUP_COLUMNS) && second_read_q && (col_q == last_col)) ||
                     ((state_q == SETUP_COLUMNS) && !second_read_q && abort_hit) ||
                     ((state_q == SETUP_REQUEST || state_q == SETUP_WAIT) && abort_hit);

  // Lines alternate between two context slots. A slot is rewritten only when
  // no column of the line it held is still between its start and the cell
  // build, the last stage that reads the context.
  assign new_slot = lines_setup_index[0];
  assign setup_lines_take = (state_q == SETUP_IDLE) && lines_setup_valid &&
                            (flight_q[new_slot] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SETUP_IDLE;
      line_q        <= '0;
      col_q         <= '0;
      second_read_q <= 1'b0;
      col_timer_q   <= TIMER_W'(COL_PERIOD - 1);
    end else begin
      if (col_start) begin
        col_timer_q <= '0;
      end else if (col_timer_q != TIMER_W'(COL_PERIOD - 1)) begin
        col_timer_q <= col_timer_q + 1'b1;
      end

      unique case (state_q)
        SETUP_IDLE: begin
          if (setup_lines_take) begin
            line_q  <= LINE_W'({lines_setup_job.band, lines_setup_index});
            state_q <= SETUP_REQUEST;
          end
        end
        SETUP_REQUEST: begin
          if (!abort_hit) begin
            state_q <= SETUP_SETTLE;
          end
        end
        // The row buffer's ready is registered and answers the line presented
        // in the previous cycle, so the cycle after a change is skipped.
        SETUP_SETTLE: begin
          state_q <= SETUP_WAIT;
        end
        SETUP_WAIT: begin
          if (!abort_hit && mesh_coord_ready) begin
            col_q   <= '0;
            state_q <= SETUP_COLUMNS;
          end
        end
        SETUP_COLUMNS: begin
          if (col_start) begin
            second_read_q <= 1'b1;
          end else if (second_read_q) begin
            second_read_q <= 1'b0;
            col_q         <= col_q + 1'b1;
          end
        end
        default: state_q <= SETUP_IDLE;
      endcase

      if (line_done) begin
        second_read_q <= 1'b0;
        state_q       <= SETUP_IDLE;
      end
    end
  end

  // Line context: line 0 takes the band's first homography and every later
  // line adds the band's step to the line before it, held in the other slot.
  always_ff @(posedge clk) begin
    if (setup_lines_take) begin
      info_q[new_slot].frame_tag <= lines_setup_job.frame_tag;
      info_q[new_slot].epoch     <= lines_setup_job.epoch;
      info_q[new_slot].h_active  <= lines_setup_job.h_active;
      info_q[new_slot].w_min     <= lines_setup_job.w_min;
      info_q[new_slot].src       <= lines_setup_job.src;
      for (int i = 0; i < NUM_COEFFS; i++) begin
        if (lines_setup_index == '0) begin
          hom_q[new_slot][i] <= lines_setup_first[i];
        end else begin
          hom_q[new_slot][i] <= hom_q[!new_slot][i] + LCOEFF_W'($signed(lines_setup_diff[i]));
        end
      end
    end
  end


  // Cells promised to the queue by started columns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if ((col_start && (col_q != '0)) != cell_push_q) begin
      reserved_q <= cell_push_q ? reserved_q - 1'b1 : reserved_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Mesh request and vertex reads
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coord_mesh_line_valid <= 1'b0;
      coord_mesh_line       <= '0;
      coord_mesh_frame_tag  <= '0;
    end else if (state_q == SETUP_REQUEST) begin
      coord_mesh_line_valid <= 1'b1;
      coord_mesh_line       <= line_q;
      coord_mesh_frame_tag  <= cur_frame_tag;
    end
  end

  assign coord_mesh_rd_en    = col_start || (state_q == SETUP_COLUMNS && second_read_q);
  assign coord_mesh_rd_lower = second_read_q;
  assign coord_mesh_rd_col   = col_q;

  // ---------------------------------------------------------------------------
  // Channel positions, upper row and row difference
  // ---------------------------------------------------------------------------
  logic                    rd_row0_q;
  logic                    rd_row1_q;
  col_tok_t                rd_tok_q;
  logic                    row0_err_q;
  logic signed [POS_W-1:0] row0_pos_q  [NUM_CHAN][2];  // channel, x/y
  logic                    pos_valid_q;
  col_tok_t                pos_tok_q;
  logic signed [POS_W-1:0] pos_q       [NUM_CHAN][2];
  logic signed [  POS_W:0] pos_diff_q  [NUM_CHAN][2];

  function automatic logic signed [POS_W-1:0] chan_pos(input mesh_vertex_t vertex, input int chan,
                                                       input int dim);
    logic signed [15:0] offset;
    offset   = (chan == 0) ? ((dim == 0) ? vertex.du_red : vertex.dv_red) :
                             ((dim == 0) ? vertex.du_blue : vertex.dv_blue);
    chan_pos = POS_W'((dim == 0) ? vertex.u : vertex.v);
    if (chan != 1) begin
      chan_pos = chan_pos + (POS_W'(offset) <<< 8);
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_row0_q   <= 1'b0;
      rd_row1_q   <= 1'b0;
      pos_valid_q <= 1'b0;
    end else begin
      rd_row0_q   <= col_start;
      rd_row1_q   <= coord_mesh_rd_en && second_read_q;
      pos_valid_q <= rd_row1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (col_start) begin
      rd_tok_q.col      <= col_q;
      rd_tok_q.line     <= line_q;
      rd_tok_q.last_col <= (col_q == last_col);
      rd_tok_q.error    <= 1'b0;
    end
    if (rd_row0_q) begin
      row0_err_q <= mesh_coord_rd_error;
      for (int c = 0; c < NUM_CHAN; c++) begin
        for (int d = 0; d < 2; d++) begin
          row0_pos_q[c][d] <= chan_pos(mesh_coord_rd_vertex, c, d);
        end
      end
    end
    if (rd_row1_q) begin
      pos_tok_q       <= rd_tok_q;
      pos_tok_q.error <= row0_err_q || mesh_coord_rd_error;
      for (int c = 0; c < NUM_CHAN; c++) begin
        for (int d = 0; d < 2; d++) begin
          pos_q[c][d] <= row0_pos_q[c][d];
          pos_diff_q[c][d] <= (POS_W + 1)'(chan_pos(
              mesh_coord_rd_vertex, c, d
          )) - (POS_W + 1)'(row0_pos_q[c][d]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vertical interpolation, 32 Q = (32 - a) P0 + a P1 = 32 P0 + a (P1 - P0)
  // ---------------------------------------------------------------------------
  // One channel per cycle shares the multipliers. Channel c is ready c cycles
  // after the column, before the transform reads it at step 3c.
  logic                       interp_busy_q;
  logic        [         1:0] interp_chan_q;
  logic                       interp_active;
  logic        [         1:0] interp_chan;
  logic                       wprod_valid_q;
  logic        [         1:0] wprod_chan_q;
  col_tok_t                   wprod_tok_q;
  logic signed [ WPROD_W-1:0] wprod_q       [2];
  logic signed [   POS_W-1:0] upper_q       [2];
  logic signed [  WEIGHT_W:0] weight;
  logic                       qpos_valid_q;
  col_tok_t                   qpos_tok_q;
  qpos_t       [NUM_CHAN-1:0] qpos_q;

  assign weight        = $signed({2'b0, pos_tok_q.line[4:0]});
  assign interp_active = pos_valid_q || interp_busy_q;
  assign interp_chan   = pos_valid_q ? 2'd0 : chan_index(interp_chan_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_busy_q <= 1'b0;
      interp_chan_q <= '0;
      wprod_valid_q <= 1'b0;
      qpos_valid_q  <= 1'b0;
    end else begin
      if (interp_active) begin
        interp_busy_q <= (interp_chan != 2'(NUM_CHAN - 1));
        interp_chan_q <= interp_chan + 1'b1;
      end
      wprod_valid_q <= interp_active;
      qpos_valid_q  <= wprod_valid_q && (wprod_chan_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (pos_valid_q) begin
      wprod_tok_q <= pos_tok_q;
    end
    if (interp_active) begin
      wprod_chan_q <= interp_chan;
      for (int d = 0; d < 2; d++) begin
        wprod_q[d] <= WPROD_W'(pos_diff_q[interp_chan][d]) * WPROD_W'(weight);
        upper_q[d] <= pos_q[interp_chan][d];
      end
    end
    if (wprod_valid_q) begin
      if (wprod_chan_q == '0) begin
        qpos_tok_q <= wprod_tok_q;
      end
      qpos_q[chan_index(wprod_chan_q)].x <= QPOS_W'((WPROD_W'(upper_q[0]) <<< 5) + wprod_q[0]);
      qpos_q[chan_index(wprod_chan_q)].y <= QPOS_W'((WPROD_W'(upper_q[1]) <<< 5) + wprod_q[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Transform, one of the nine (channel, row) sums per cycle
  // ---------------------------------------------------------------------------
  logic                       xform_running_q;
  logic        [   QTY_W-1:0] xform_step_q;
  logic                       xform_valid;
  logic        [   QTY_W-1:0] xform_step;
  logic        [         1:0] xform_chan;
  logic        [         1:0] xform_row;
  logic signed [  PROD_W-1:0] prod_x;
  logic signed [  PROD_W-1:0] prod_y;
  logic        [ MUL_LAT-1:0] mul_valid_q;
  logic                       operand_valid_q;
  logic        [   QTY_W-1:0] operand_qty_q;
  col_tok_t                   operand_tok_q;
  logic signed [LCOEFF_W-1:0] coeff_x_q;
  logic signed [LCOEFF_W-1:0] coeff_y_q;
  logic signed [LCOEFF_W-1:0] coeff_const_q;
  logic signed [  QPOS_W-1:0] operand_x_q;
  logic signed [  QPOS_W-1:0] operand_y_q;
  logic        [   QTY_W-1:0] mul_qty;
  logic signed [LCOEFF_W-1:0] mul_const;
  col_tok_t                   mul_tok;

  assign xform_valid = qpos_valid_q || xform_running_q;
  assign xform_step  = qpos_valid_q ? '0 : xform_step_q;

  assign xform_chan  = qty_chan(xform_step);
  assign xform_row   = qty_row(xform_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xform_running_q <= 1'b0;
      xform_step_q    <= '0;
      operand_valid_q <= 1'b0;
      mul_valid_q     <= '0;
    end else begin
      if (xform_valid) begin
        xform_running_q <= (xform_step != QTY_W'(NUM_QTY - 1));
        xform_step_q    <= xform_step + 1'b1;
      end
      operand_valid_q <= xform_valid;
      mul_valid_q     <= {mul_valid_q[MUL_LAT-2:0], operand_valid_q};
    end
  end

  // Operands are registered so that the selection muxes and the partial
  // products sit in different stages.
  always_ff @(posedge clk) begin
    if (xform_valid) begin
      operand_qty_q <= xform_step;
      operand_tok_q <= qpos_tok_q;
      coeff_x_q     <= hom_q[qpos_tok_q.line[0]][3*xform_row];
      coeff_y_q     <= hom_q[qpos_tok_q.line[0]][3*xform_row+1];
      coeff_const_q <= hom_q[qpos_tok_q.line[0]][3*xform_row+2];
      operand_x_q   <= qpos_q[xform_chan].x;
      operand_y_q   <= qpos_q[xform_chan].y;
    end
  end

  vgm_coord_mul #(
    .A_W    (LCOEFF_W),
    .B_W    (QPOS_W),
    .P_W    (PROD_W),
    .CHUNK_W(13)
  ) u_mul_x (
    .clk   (clk),
    .mul_en(1'b1),
    .mul_a (coeff_x_q),
    .mul_b (operand_x_q),
    .mul_p (prod_x)
  );

  vgm_coord_mul #(
    .A_W    (LCOEFF_W),
    .B_W    (QPOS_W),
    .P_W    (PROD_W),
    .CHUNK_W(13)
  ) u_mul_y (
    .clk   (clk),
    .mul_en(1'b1),
    .mul_a (coeff_y_q),
    .mul_b (operand_y_q),
    .mul_p (prod_y)
  );

  vgm_coord_delay #(
    .WIDTH(QTY_W + LCOEFF_W + $bits(col_tok_t)),
    .DEPTH(MUL_LAT)
  ) u_delay_mul (
    .clk      (clk),
    .delay_en (1'b1),
    .delay_in ({operand_qty_q, coeff_const_q, operand_tok_q}),
    .delay_out({mul_qty, mul_const, mul_tok})
  );

  logic                    sum1_valid_q;
  logic        [QTY_W-1:0] sum1_qty_q;
  col_tok_t                sum1_tok_q;
  logic signed [VTX_W-1:0] sum1_xy_q;
  logic signed [VTX_W-1:0] sum1_const_q;
  logic                    vtx_valid_q;
  logic        [QTY_W-1:0] vtx_qty_q;
  col_tok_t                vtx_tok_q;
  logic signed [VTX_W-1:0] vtx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum1_valid_q <= 1'b0;
      vtx_valid_q  <= 1'b0;
    end else begin
      sum1_valid_q <= mul_valid_q[MUL_LAT-1];
      vtx_valid_q  <= sum1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid_q[MUL_LAT-1]) begin
      sum1_qty_q   <= mul_qty;
      sum1_tok_q   <= mul_tok;
      sum1_xy_q    <= VTX_W'(prod_x) + VTX_W'(prod_y);
      sum1_const_q <= VTX_W'(mul_const) <<< CONST_SHIFT;
    end
    if (sum1_valid_q) begin
      vtx_qty_q <= sum1_qty_q;
      vtx_tok_q <= sum1_tok_q;
      vtx_q     <= sum1_xy_q + sum1_const_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Cell build from consecutive columns
  // ---------------------------------------------------------------------------
  logic signed [  VTX_W-1:0] prev_vtx_q     [NUM_QTY];
  logic                      delta_valid_q;
  logic        [  QTY_W-1:0] delta_qty_q;
  col_tok_t                  delta_tok_q;
  logic signed [DELTA_W-1:0] delta_q;
  logic signed [  VTX_W-1:0] left_q;
  logic                      prev_col_err_q;
  cell_step_t  [NUM_QTY-1:0] cell_step_q;
  cell_head_t                cell_head_q;
  line_info_t                delta_ctx;
  logic signed [  VTX_W-1:0] prev_vtx;

  assign delta_ctx  = info_q[delta_tok_q.line[0]];
  assign prev_vtx   = prev_vtx_q[qty_index(vtx_qty_q)];
  assign col_retire = delta_valid_q && (delta_qty_q == QTY_W'(NUM_QTY - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_valid_q <= 1'b0;
      cell_push_q   <= 1'b0;
    end else begin
      delta_valid_q <= vtx_valid_q;
      cell_push_q   <= delta_valid_q && (delta_qty_q == QTY_W'(NUM_QTY - 1)) &&
                       (delta_tok_q.col != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (vtx_valid_q) begin
      delta_qty_q                      <= vtx_qty_q;
      delta_tok_q                      <= vtx_tok_q;
      delta_q                          <= DELTA_W'(vtx_q) - DELTA_W'(prev_vtx);
      left_q                           <= prev_vtx;
      prev_vtx_q[qty_index(vtx_qty_q)] <= vtx_q;
    end
    if (delta_valid_q) begin
      cell_step_q[qty_index(delta_qty_q)].vertex <= left_q;
      cell_step_q[qty_index(delta_qty_q)].delta  <= delta_q;
      if (delta_qty_q == QTY_W'(NUM_QTY - 1)) begin
        prev_col_err_q <= delta_tok_q.error;
        cell_head_q.line <= delta_tok_q.line;
        cell_head_q.x <= LINE_W'({delta_tok_q.col - 1'b1, 5'b0});
        cell_head_q.pairs <= (delta_tok_q.last_col && delta_ctx.h_active[4]) ?
                             PAIRS_W'(CELL_PAIRS / 2) : PAIRS_W'(CELL_PAIRS);
        cell_head_q.last_in_line <= delta_tok_q.last_col;
        cell_head_q.epoch <= delta_ctx.epoch;
        cell_head_q.frame_tag <= delta_ctx.frame_tag;
        cell_head_q.error <= delta_tok_q.error || prev_col_err_q;
        cell_head_q.w_min <= delta_ctx.w_min;
        cell_head_q.src <= delta_ctx.src;
      end
    end
  end

  assign setup_cell_push = cell_push_q;
  assign setup_cell = {cell_head_q, cell_step_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_trace_valid <= 1'b0;
    end else if (setup_lines_take) begin
      setup_trace_valid <= 1'b1;
    end
  end

  assign setup_trace_line = line_q;
  assign setup_trace_tag  = cur_frame_tag;

  // Columns in flight per context slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q[0] <= '0;
      flight_q[1] <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if ((col_start && (line_q[0] == 1'(slot))) !=
            (col_retire && (delta_tok_q.line[0] == 1'(slot)))) begin
          flight_q[slot] <= (col_start && (line_q[0] == 1'(slot))) ? flight_q[slot] + 1'b1 :
                                                                     flight_q[slot] - 1'b1;
        end
      end
    end
  end

endmodule
