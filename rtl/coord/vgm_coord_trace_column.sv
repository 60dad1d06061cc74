// =============================================================================
// vgm_coord_trace_column.sv : trace mesh columns, transform and cell points
// =============================================================================
module vgm_coord_trace_column
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
#(
  parameter int unsigned SEG_PIXELS = 16
) (
  input logic clk,
  input logic rst_n,

  // Vertex reads of the column, row 0 then row 1, data one cycle later
  input logic                          read_first,
  input logic                          read_second,
  input logic         [MESH_COL_W-1:0] read_col,
  input logic                          read_run_first,        // first column of a run
  input mesh_vertex_t                  mesh_coord_rd_vertex,
  input logic                          mesh_coord_rd_error,

  // Line being traced
  input logic       [       4:0] line_weight,   // line mod 32
  input trace_hom_t              line_hom,
  input logic       [LINE_W-1:0] line_h_active,

  // Points in x order, channels 0 to 2 of each
  output logic                         column_point_valid,
  output logic       [2:0][TSUM_W-1:0] column_point_value,
  output logic                         column_point_error,
  output point_tag_t                   column_point_tag,
  output logic                         column_point_first   // first point of a run
);

  localparam int unsigned CELL_POINTS = 32 / SEG_PIXELS;
  localparam int unsigned POINT_W = $clog2(CELL_POINTS + 1);
  localparam int unsigned STEP_W = $clog2(CELL_POINTS);
  localparam int unsigned POS8_W = 25;
  localparam int unsigned SEG_SHIFT = $clog2(SEG_PIXELS);

  logic                         point_valid_q;
  logic       [2:0][TSUM_W-1:0] point_value_q;
  logic                         point_error_q;
  point_tag_t                   point_tag_q;
  logic                         point_first_q;

  // ---------------------------------------------------------------------------
  // Column positions, 2^-8 texel
  // ---------------------------------------------------------------------------
  typedef logic signed [NUM_CHAN-1:0][1:0][POS8_W-1:0] pos8_t;

  function automatic pos8_t chan_pos8(input mesh_vertex_t vertex);
    for (int c = 0; c < NUM_CHAN; c++) begin
      chan_pos8[c][0] = POS8_W'(vertex.u >>> 8);
      chan_pos8[c][1] = POS8_W'(vertex.v >>> 8);
    end
    chan_pos8[0][0] = chan_pos8[0][0] + POS8_W'(vertex.du_red);
    chan_pos8[0][1] = chan_pos8[0][1] + POS8_W'(vertex.dv_red);
    chan_pos8[2][0] = chan_pos8[2][0] + POS8_W'(vertex.du_blue);
    chan_pos8[2][1] = chan_pos8[2][1] + POS8_W'(vertex.dv_blue);
  endfunction

  logic                                         rd_first_q;
  logic                                         rd_second_q;
  logic         [MESH_COL_W-1:0]                rd_col_q;
  logic                                         rd_run_first_q;
  logic                                         pos_first_q;
  logic                                         qpos_first_q;
  mesh_vertex_t                                 row0_q;
  logic                                         row0_err_q;
  logic                                         pos_valid_q;
  logic         [MESH_COL_W-1:0]                pos_col_q;
  logic                                         pos_err_q;
  pos8_t                                        pos0_q;
  logic signed  [  NUM_CHAN-1:0][1:0][POS8_W:0] diff_q;
  logic                                         qpos_valid_q;
  logic         [MESH_COL_W-1:0]                qpos_col_q;
  logic                                         qpos_err_q;
  logic signed  [  NUM_CHAN-1:0][1:0][QT_W-1:0] qpos_q;
  logic signed  [           6:0]                weight;
  logic signed  [           6:0]                weight_q;
  logic signed  [           6:0]                interp_weight;
  pos8_t                                        row0_pos;
  pos8_t                                        row1_pos;
  logic                                         interp_busy_q;
  logic         [           1:0]                interp_chan_q;
  logic                                         interp_active;
  logic         [           1:0]                interp_chan;

  // 32 Q = (32 - a) P0 + a P1 = 32 P0 + a (P1 - P0), floored to 2^-8
  function automatic logic signed [QT_W-1:0] interp(input logic signed [POS8_W-1:0] upper,
                                                    input logic signed [POS8_W:0] diff,
                                                    input logic signed [6:0] scale);
    logic signed [POS8_W+6:0] sum;
    sum    = ((POS8_W + 7)'(upper) <<< 5) + (POS8_W + 7)'(diff) * (POS8_W + 7)'(scale);
    interp = QT_W'(sum >>> 5);
  endfunction

  assign weight = $signed({2'b0, line_weight});
  assign row0_pos = chan_pos8(row0_q);
  assign row1_pos = chan_pos8(mesh_coord_rd_vertex);

  // One channel per cycle shares the multipliers. Channel c is ready c cycles
  // after the column, before the transform reads it at step 3c.
  assign interp_active = pos_valid_q || interp_busy_q;
  assign interp_chan = pos_valid_q ? 2'd0 : chan_index(interp_chan_q);
  assign interp_weight = pos_valid_q ? weight : weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_first_q    <= 1'b0;
      rd_second_q   <= 1'b0;
      pos_valid_q   <= 1'b0;
      qpos_valid_q  <= 1'b0;
      interp_busy_q <= 1'b0;
      interp_chan_q <= '0;
    end else begin
      rd_first_q   <= read_first;
      rd_second_q  <= read_second;
      pos_valid_q  <= rd_second_q;
      qpos_valid_q <= pos_valid_q;
      if (interp_active) begin
        interp_busy_q <= (interp_chan != 2'(NUM_CHAN - 1));
        interp_chan_q <= interp_chan + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_second) begin
      rd_col_q       <= read_col;
      rd_run_first_q <= read_run_first;
    end
    if (rd_first_q) begin
      row0_q     <= mesh_coord_rd_vertex;
      row0_err_q <= mesh_coord_rd_error;
    end
    if (rd_second_q) begin
      pos_col_q   <= rd_col_q;
      pos_first_q <= rd_run_first_q;
      pos_err_q   <= row0_err_q || mesh_coord_rd_error;
      pos0_q    <= row0_pos;
      for (int c = 0; c < NUM_CHAN; c++) begin
        for (int d = 0; d < 2; d++) begin
          diff_q[c][d] <= (POS8_W + 1)'($signed(row1_pos[c][d])) -
              (POS8_W + 1)'($signed(row0_pos[c][d]));
        end
      end
    end
    if (pos_valid_q) begin
      qpos_col_q <= pos_col_q;
      qpos_first_q <= pos_first_q;
      qpos_err_q <= pos_err_q;
      weight_q <= weight;
    end
    if (interp_active) begin
      for (int d = 0; d < 2; d++) begin
        qpos_q[interp_chan][d] <=
            interp($signed(pos0_q[interp_chan][d]), $signed(diff_q[interp_chan][d]), interp_weight);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transform, one (channel, row) sum per cycle
  // ---------------------------------------------------------------------------
  logic                         xform_running_q;
  logic        [     QTY_W-1:0] xform_step_q;
  logic                         xform_valid;
  logic        [     QTY_W-1:0] xform_step;
  logic        [           1:0] xform_chan;
  logic        [           1:0] xform_row;
  logic                         operand_valid_q;
  logic        [     QTY_W-1:0] operand_qty_q;
  logic        [MESH_COL_W-1:0] operand_col_q;
  logic                         operand_first_q;
  logic                         operand_err_q;
  logic signed [      CT_W-1:0] coeff_x_q;
  logic signed [      CT_W-1:0] coeff_y_q;
  logic signed [      CT_W-1:0] coeff_const_q;
  logic signed [      QT_W-1:0] operand_x_q;
  logic signed [      QT_W-1:0] operand_y_q;
  logic signed [   TPROD_W-1:0] prod_x;
  logic signed [   TPROD_W-1:0] prod_y;
  logic        [   MUL_LAT-1:0] mul_valid_q;
  logic        [     QTY_W-1:0] mul_qty;
  logic        [MESH_COL_W-1:0] mul_col;
  logic                         mul_first;
  logic                         mul_err;
  logic signed [      CT_W-1:0] mul_const;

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

  always_ff @(posedge clk) begin
    if (xform_valid) begin
      operand_qty_q   <= xform_step;
      operand_col_q   <= qpos_col_q;
      operand_first_q <= qpos_first_q;
      operand_err_q   <= qpos_err_q;
      coeff_x_q       <= line_hom[3*xform_row];
      coeff_y_q       <= line_hom[3*xform_row+1];
      coeff_const_q   <= line_hom[3*xform_row+2];
      operand_x_q     <= qpos_q[xform_chan][0];
      operand_y_q     <= qpos_q[xform_chan][1];
    end
  end

  vgm_coord_mul #(
    .A_W    (CT_W),
    .B_W    (QT_W),
    .P_W    (TPROD_W),
    .CHUNK_W(13)
  ) u_mul_x (
    .clk   (clk),
    .mul_en(1'b1),
    .mul_a (coeff_x_q),
    .mul_b (operand_x_q),
    .mul_p (prod_x)
  );

  vgm_coord_mul #(
    .A_W    (CT_W),
    .B_W    (QT_W),
    .P_W    (TPROD_W),
    .CHUNK_W(13)
  ) u_mul_y (
    .clk   (clk),
    .mul_en(1'b1),
    .mul_a (coeff_y_q),
    .mul_b (operand_y_q),
    .mul_p (prod_y)
  );

  vgm_coord_delay #(
    .WIDTH(QTY_W + MESH_COL_W + 2 + CT_W),
    .DEPTH(MUL_LAT)
  ) u_delay_mul (
    .clk      (clk),
    .delay_en (1'b1),
    .delay_in ({operand_qty_q, operand_col_q, operand_first_q, operand_err_q, coeff_const_q}),
    .delay_out({mul_qty, mul_col, mul_first, mul_err, mul_const})
  );

  // ---------------------------------------------------------------------------
  // Column values and the points of the cell to their left
  // ---------------------------------------------------------------------------
  logic signed [    TSUM_W-1:0] col_value_q      [NUM_QTY];
  logic signed [    TSUM_W-1:0] cur_q            [NUM_QTY];
  logic signed [    TSUM_W-1:0] prev_q           [NUM_QTY];
  logic                         col_done_q;
  logic        [MESH_COL_W-1:0] col_done_col_q;
  logic                         col_done_first_q;
  logic                         col_done_err_q;
  logic                         walk_q;
  logic        [MESH_COL_W-1:0] walk_col_q;
  logic                         walk_first_q;
  logic                         walk_err_q;
  logic                         walk_prev_err_q;
  logic        [   POINT_W-1:0] walk_point_q;
  logic        [           1:0] walk_chan_q;
  logic                         walk_emit;
  logic                         walk_last_point;
  logic        [    LINE_W-1:0] walk_x;
  logic signed [    TSUM_W+3:0] walk_delta       [      3];
  logic signed [    TSUM_W-1:0] walk_value       [      3];
  logic        [  TINDEX_W-1:0] walk_index;
  logic                         walk_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_done_q <= 1'b0;
    end else begin
      col_done_q <= mul_valid_q[MUL_LAT-1] && (mul_qty == QTY_W'(NUM_QTY - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid_q[MUL_LAT-1]) begin
      col_value_q[qty_index(mul_qty)] <= TSUM_W'(prod_x) + TSUM_W'(prod_y) +
          (TSUM_W'(mul_const) <<< 20);
    end
    if (mul_valid_q[MUL_LAT-1] && (mul_qty == QTY_W'(NUM_QTY - 1))) begin
      col_done_col_q   <= mul_col;
      col_done_first_q <= mul_first;
      col_done_err_q   <= mul_err;
    end
  end

  // Points x = 32 (c - 1) + j SEG_PIXELS for j = 1 .. CELL_POINTS of column c,
  // the last of them the column itself, each for channels 0 to 2. The first
  // column of a run gives only its own point, which starts the first segment.
  assign walk_x = LINE_W'({walk_col_q, 5'b0}) - LINE_W'(32) +
                  LINE_W'(walk_point_q) * LINE_W'(SEG_PIXELS);
  assign walk_last_point = (walk_x == line_h_active);
  assign walk_emit = walk_q && (walk_x <= line_h_active);
  assign walk_index = TINDEX_W'(walk_x >> SEG_SHIFT);
  assign walk_error = (walk_point_q == POINT_W'(CELL_POINTS)) ? walk_err_q :
                                                               (walk_err_q || walk_prev_err_q);

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      walk_delta[k] = ((TSUM_W + 4)'(cur_q[3*chan_index(walk_chan_q)+k]) - (TSUM_W + 4)'(
                       prev_q[3*chan_index(walk_chan_q)+k])) * $signed((TSUM_W + 4)'(walk_point_q));
      walk_value[k] = prev_q[3*chan_index(walk_chan_q)+k] + TSUM_W'(walk_delta[k] >>> STEP_W);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
    end else if (col_done_q) begin
      walk_q <= 1'b1;
    end else if (walk_q && (walk_chan_q == 2'd2) && (walk_point_q == POINT_W'(CELL_POINTS))) begin
      walk_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (col_done_q) begin
      for (int q = 0; q < NUM_QTY; q++) begin
        cur_q[q]  <= col_value_q[q];
        prev_q[q] <= cur_q[q];
      end
      walk_col_q      <= col_done_col_q;
      walk_first_q    <= col_done_first_q;
      walk_err_q      <= col_done_err_q;
      walk_prev_err_q <= walk_err_q;
      walk_chan_q     <= '0;
      walk_point_q    <= col_done_first_q ? POINT_W'(CELL_POINTS) : POINT_W'(1);
    end else if (walk_q) begin
      if (walk_chan_q == 2'd2) begin
        walk_chan_q  <= '0;
        walk_point_q <= walk_point_q + 1'b1;
      end else begin
        walk_chan_q <= walk_chan_q + 1'b1;
      end
    end
  end

  // The interpolated point is registered before the divide's normalization

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_valid_q <= 1'b0;
    end else begin
      point_valid_q <= walk_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_emit) begin
      for (int k = 0; k < 3; k++) begin
        point_value_q[k] <= walk_value[k];
      end
      point_error_q <= walk_error;
      point_tag_q   <= {walk_index, walk_chan_q, walk_last_point};
      point_first_q <= walk_first_q;
    end
  end

  assign column_point_valid = point_valid_q;
  assign column_point_value = point_value_q;
  assign column_point_error = point_error_q;
  assign column_point_tag   = point_tag_q;
  assign column_point_first = point_first_q;

endmodule
