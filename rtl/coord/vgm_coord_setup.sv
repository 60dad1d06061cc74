// =============================================================================
// vgm_coord_setup.sv : per-line mesh interpolation and vertex transform
// =============================================================================
module vgm_coord_setup
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job queue head
  input  logic       job_setup_valid,
  input  coord_job_t job_setup_job,
  output logic       setup_job_pop,

  // Dropped line
  input logic              abort_setup_valid,
  input logic [LINE_W-1:0] abort_setup_line,

  // Mesh row buffer
  output logic                          coord_mesh_line_valid,
  output logic         [    LINE_W-1:0] coord_mesh_line,
  output logic                          coord_mesh_frame_parity,
  input  logic                          mesh_coord_ready,
  output logic                          coord_mesh_rd_en,
  output logic                          coord_mesh_rd_lower,
  output logic         [MESH_COL_W-1:0] coord_mesh_rd_col,
  input  mesh_vertex_t                  mesh_coord_rd_vertex,
  input  logic                          mesh_coord_rd_error,

  // Cell queue
  input  logic  [2:0] cell_setup_count,
  output logic        setup_cell_push,
  output cell_t       setup_cell
);

  localparam int unsigned COL_PERIOD = NUM_QTY;
  localparam int unsigned TIMER_W = 4;
  localparam int unsigned WPROD_W = POS_W + WEIGHT_W + 1;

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
  setup_state_e                  state_q;
  coord_job_t                    job_q;
  logic         [    LINE_W-1:0] line_q;
  logic         [           3:0] band_line_q;
  logic         [MESH_COL_W-1:0] col_q;
  logic                          second_read_q;
  logic         [   TIMER_W-1:0] col_timer_q;
  logic         [           2:0] reserved_q;
  logic         [MESH_COL_W-1:0] last_col;
  logic                          abort_hit;
  logic                          col_ready;
  logic                          col_start;
  logic                          line_done;
  logic                          pipe_busy;
  logic                          cell_push_q;

  assign last_col = MESH_COL_W'((job_q.job.h_active + LINE_W'(31)) >> 5);
  assign abort_hit = abort_setup_valid && (abort_setup_line == line_q);
  assign col_ready = (col_timer_q == TIMER_W'(COL_PERIOD - 1)) &&
                     ((col_q == '0) || (4'(cell_setup_count) + 4'(reserved_q) < 4'(CELL_DEPTH)));
  assign col_start = (state_q == SETUP_COLUMNS) && !second_read_q && !abort_hit && col_ready;
  assign line_done = ((state_q == SETUP_COLUMNS) && second_read_q && (col_q == last_col)) ||
                     ((state_q == SETUP_COLUMNS) && !second_read_q && abort_hit) ||
                     ((state_q == SETUP_REQUEST || state_q == SETUP_WAIT) && abort_hit);

  // A new band waits until the pipeline is empty, because the transform and
  // the cell build read the homography and band fields from job_q.
  assign setup_job_pop = (state_q == SETUP_IDLE) && job_setup_valid && !pipe_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SETUP_IDLE;
      line_q        <= '0;
      band_line_q   <= '0;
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
          if (setup_job_pop) begin
            line_q      <= LINE_W'({job_setup_job.job.band, 4'b0});
            band_line_q <= '0;
            state_q     <= SETUP_REQUEST;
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
        if (band_line_q == 4'd15) begin
          state_q <= SETUP_IDLE;
        end else begin
          line_q      <= line_q + 1'b1;
          band_line_q <= band_line_q + 1'b1;
          state_q     <= SETUP_REQUEST;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_job_pop) begin
      job_q <= job_setup_job;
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
      coord_mesh_line_valid   <= 1'b0;
      coord_mesh_line         <= '0;
      coord_mesh_frame_parity <= 1'b0;
    end else if (state_q == SETUP_REQUEST) begin
      coord_mesh_line_valid   <= 1'b1;
      coord_mesh_line         <= line_q;
      coord_mesh_frame_parity <= job_q.job.frame_parity;
    end
  end

  assign coord_mesh_rd_en    = col_start || (state_q == SETUP_COLUMNS && second_read_q);
  assign coord_mesh_rd_lower = second_read_q;
  assign coord_mesh_rd_col   = col_q;

  // ---------------------------------------------------------------------------
  // Channel positions of both rows
  // ---------------------------------------------------------------------------
  logic                     rd_row0_q;
  logic                     rd_row1_q;
  col_tok_t                 rd_tok_q;
  mesh_vertex_t             row0_q;
  logic                     row0_err_q;
  logic                     pos_valid_q;
  col_tok_t                 pos_tok_q;
  logic signed  [POS_W-1:0] pos_q       [2][NUM_CHAN][2];  // row, channel, x/y

  function automatic logic signed [POS_W-1:0] chan_pos(
      input logic signed [31:0] green, input logic signed [15:0] offset, input logic use_offset);
    chan_pos = POS_W'(green);
    if (use_offset) begin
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
      row0_q     <= mesh_coord_rd_vertex;
      row0_err_q <= mesh_coord_rd_error;
    end
    if (rd_row1_q) begin
      pos_tok_q       <= rd_tok_q;
      pos_tok_q.error <= row0_err_q || mesh_coord_rd_error;
      for (int c = 0; c < NUM_CHAN; c++) begin
        pos_q[0][c][0] <= chan_pos(row0_q.u, (c == 0) ? row0_q.du_red : row0_q.du_blue, c != 1);
        pos_q[0][c][1] <= chan_pos(row0_q.v, (c == 0) ? row0_q.dv_red : row0_q.dv_blue, c != 1);
        pos_q[1][c][0] <= chan_pos(
            mesh_coord_rd_vertex.u,
            (c == 0) ? mesh_coord_rd_vertex.du_red : mesh_coord_rd_vertex.du_blue,
            c != 1
        );
        pos_q[1][c][1] <= chan_pos(
            mesh_coord_rd_vertex.v,
            (c == 0) ? mesh_coord_rd_vertex.dv_red : mesh_coord_rd_vertex.dv_blue,
            c != 1
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vertical interpolation, 32 Q = (32 - a) P0 + a P1
  // ---------------------------------------------------------------------------
  logic                       wprod_valid_q;
  col_tok_t                   wprod_tok_q;
  logic signed [ WPROD_W-1:0] wprod_q       [2] [NUM_CHAN][2];
  logic signed [  WEIGHT_W:0] weight        [2];
  logic                       qpos_valid_q;
  col_tok_t                   qpos_tok_q;
  qpos_t       [NUM_CHAN-1:0] qpos_q;

  assign weight[1] = $signed({2'b0, pos_tok_q.line[4:0]});
  assign weight[0] = $signed(7'd32) - weight[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wprod_valid_q <= 1'b0;
      qpos_valid_q  <= 1'b0;
    end else begin
      wprod_valid_q <= pos_valid_q;
      qpos_valid_q  <= wprod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pos_valid_q) begin
      wprod_tok_q <= pos_tok_q;
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < NUM_CHAN; c++) begin
          for (int d = 0; d < 2; d++) begin
            wprod_q[r][c][d] <= WPROD_W'(pos_q[r][c][d]) * WPROD_W'(weight[r]);
          end
        end
      end
    end
    if (wprod_valid_q) begin
      qpos_tok_q <= wprod_tok_q;
      for (int c = 0; c < NUM_CHAN; c++) begin
        qpos_q[c].x <= QPOS_W'(wprod_q[0][c][0] + wprod_q[1][c][0]);
        qpos_q[c].y <= QPOS_W'(wprod_q[0][c][1] + wprod_q[1][c][1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transform, one of the nine (channel, row) sums per cycle
  // ---------------------------------------------------------------------------
  logic                      xform_running_q;
  logic        [  QTY_W-1:0] xform_step_q;
  logic                      xform_valid;
  logic        [  QTY_W-1:0] xform_step;
  logic        [        1:0] xform_chan;
  logic        [        1:0] xform_row;
  logic signed [ PROD_W-1:0] prod_x;
  logic signed [ PROD_W-1:0] prod_y;
  logic        [MUL_LAT-1:0] mul_valid_q;
  logic                      operand_valid_q;
  logic        [  QTY_W-1:0] operand_qty_q;
  col_tok_t                  operand_tok_q;
  logic signed [COEFF_W-1:0] coeff_x_q;
  logic signed [COEFF_W-1:0] coeff_y_q;
  logic signed [COEFF_W-1:0] coeff_const_q;
  logic signed [ QPOS_W-1:0] operand_x_q;
  logic signed [ QPOS_W-1:0] operand_y_q;
  logic        [  QTY_W-1:0] mul_qty;
  logic signed [COEFF_W-1:0] mul_const;
  col_tok_t                  mul_tok;

  assign xform_valid = qpos_valid_q || xform_running_q;
  assign xform_step  = qpos_valid_q ? '0 : xform_step_q;

  always_comb begin
    unique case (xform_step)
      4'd0, 4'd1, 4'd2: xform_chan = 2'd0;
      4'd3, 4'd4, 4'd5: xform_chan = 2'd1;
      default:          xform_chan = 2'd2;
    endcase
    unique case (xform_step)
      4'd0, 4'd3, 4'd6: xform_row = 2'd0;
      4'd1, 4'd4, 4'd7: xform_row = 2'd1;
      default:          xform_row = 2'd2;
    endcase
  end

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
      coeff_x_q     <= job_q.hom[3*xform_row];
      coeff_y_q     <= job_q.hom[3*xform_row+1];
      coeff_const_q <= job_q.hom[3*xform_row+2];
      operand_x_q   <= qpos_q[xform_chan].x;
      operand_y_q   <= qpos_q[xform_chan].y;
    end
  end

  vgm_coord_mul #(
    .A_W    (COEFF_W),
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
    .A_W    (COEFF_W),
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
    .WIDTH(QTY_W + COEFF_W + $bits(col_tok_t)),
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
  logic signed [  PIX_W-1:0] base_q;
  logic                      prev_col_err_q;
  cell_step_t  [NUM_QTY-1:0] cell_step_q;
  cell_head_t                cell_head_q;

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
      delta_qty_q           <= vtx_qty_q;
      delta_tok_q           <= vtx_tok_q;
      delta_q               <= DELTA_W'(vtx_q) - DELTA_W'(prev_vtx_q[vtx_qty_q]);
      base_q                <= PIX_W'(prev_vtx_q[vtx_qty_q]) <<< 5;
      prev_vtx_q[vtx_qty_q] <= vtx_q;
    end
    if (delta_valid_q) begin
      cell_step_q[delta_qty_q].base_even <= base_q;
      cell_step_q[delta_qty_q].base_odd  <= base_q + PIX_W'(delta_q);
      cell_step_q[delta_qty_q].inc       <= INC_W'(delta_q) <<< 1;
      if (delta_qty_q == QTY_W'(NUM_QTY - 1)) begin
        prev_col_err_q <= delta_tok_q.error;
        cell_head_q.line <= delta_tok_q.line;
        cell_head_q.x <= LINE_W'({delta_tok_q.col - 1'b1, 5'b0});
        cell_head_q.pairs         <= (delta_tok_q.last_col && job_q.job.h_active[4]) ?
                                     PAIRS_W'(CELL_PAIRS / 2) : PAIRS_W'(CELL_PAIRS);
        cell_head_q.last_in_line <= delta_tok_q.last_col;
        cell_head_q.epoch <= job_q.job.epoch;
        cell_head_q.frame_parity <= job_q.job.frame_parity;
        cell_head_q.error <= delta_tok_q.error || prev_col_err_q;
        cell_head_q.w_min <= job_q.job.w_min;
        cell_head_q.src <= job_q.job.src;
      end
    end
  end

  assign setup_cell_push = cell_push_q;
  assign setup_cell = {cell_head_q, cell_step_q};

  assign pipe_busy = rd_row0_q || rd_row1_q || pos_valid_q || wprod_valid_q ||
                     qpos_valid_q || xform_running_q || operand_valid_q || (mul_valid_q != '0) ||
                     sum1_valid_q || vtx_valid_q || delta_valid_q || cell_push_q;

endmodule
