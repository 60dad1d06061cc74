// =============================================================================
// vgm_coord_gen.sv : per-eye source coordinate generator
// =============================================================================
module vgm_coord_gen
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
#(
  parameter int unsigned SEG_PIXELS = 16
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic         [            3:0] regs_coord_lookahead,
  input  logic                           pose_coord_line_valid,
  output logic                           coord_pose_line_ready,
  input  coord_line_t                    pose_coord_line,
  input  logic                           pose_coord_peek_valid,
  input  homography_t                    pose_coord_peek_hom,
  input  logic                           pose_coord_flip_valid,
  input  homography_t                    pose_coord_flip_hom,
  input  logic                           pose_coord_flip_new,
  input  logic                           timing_flip_valid,
  input  logic         [     BAND_W-1:0] timing_flip_band,
  input  src_desc_t                      timing_flip_src,
  input  logic                           timing_frame_start,
  input  logic                           timing_rollover,
  input  frame_cfg_t                     timing_frame_cfg,
  input  src_desc_t                      timing_frame_src,
  output logic                           coord_mesh_line_valid,
  output logic         [     LINE_W-1:0] coord_mesh_line,
  output logic         [FRAME_TAG_W-1:0] coord_mesh_frame_tag,
  input  logic                           mesh_coord_ready,
  output logic                           coord_mesh_trace_line_valid,
  output logic         [     LINE_W-1:0] coord_mesh_trace_line,
  output logic         [FRAME_TAG_W-1:0] coord_mesh_trace_frame_tag,
  input  logic                           mesh_coord_trace_ready,
  output logic                           coord_mesh_rd_en,
  output logic                           coord_mesh_rd_trace,
  output logic                           coord_mesh_rd_lower,
  output logic         [ MESH_COL_W-1:0] coord_mesh_rd_col,
  input  mesh_vertex_t                   mesh_coord_rd_vertex,
  input  logic                           mesh_coord_rd_error,
  output logic                           coord_cache_valid,
  input  logic                           cache_coord_ready,
  output coord_pair_t                    coord_cache_pair,
  output logic                           coord_cache_trace_valid,
  input  logic                           cache_coord_trace_ready,
  output trace_seg_t                     coord_cache_trace,
  input  logic                           lb_coord_abort,
  input  logic         [     LINE_W-1:0] lb_coord_abort_line,
  output logic                           coord_timing_line_valid,
  output logic         [     LINE_W-1:0] coord_timing_line
);

  localparam int unsigned PIPE_LEN = STEP_LAT + DIV_LAT;
  localparam int unsigned HALF_LINE = 1 << (LINE_W - 1);

  // ---------------------------------------------------------------------------
  // Line homographies
  // ---------------------------------------------------------------------------
  logic                             lines_setup_valid;
  band_job_t                        lines_setup_job;
  logic        [LINE_IN_BAND_W-1:0] lines_setup_index;
  line_hom_t                        lines_setup_first;
  hom_diff_t                        lines_setup_diff;
  logic                             setup_lines_take;
  band_entry_t [  BAND_ENTRIES-1:0] lines_trace_entry;
  logic                             lines_trace_accept;

  vgm_coord_lines u_lines (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pose_coord_line_valid(pose_coord_line_valid),
    .coord_pose_line_ready(coord_pose_line_ready),
    .pose_coord_line      (pose_coord_line),
    .lines_setup_valid    (lines_setup_valid),
    .lines_setup_job      (lines_setup_job),
    .lines_setup_index    (lines_setup_index),
    .lines_setup_first    (lines_setup_first),
    .lines_setup_diff     (lines_setup_diff),
    .setup_lines_take     (setup_lines_take),
    .lines_trace_entry    (lines_trace_entry),
    .lines_trace_accept   (lines_trace_accept)
  );

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  logic                    setup_rd_en;
  logic                    setup_rd_lower;
  logic  [ MESH_COL_W-1:0] setup_rd_col;
  logic                    setup_trace_valid;
  logic  [     LINE_W-1:0] setup_trace_line;
  logic  [FRAME_TAG_W-1:0] setup_trace_tag;
  logic                    abort_valid_q;
  logic  [     LINE_W-1:0] abort_line_q;
  logic  [ CELL_CNT_W-1:0] cell_count;
  logic                    setup_cell_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    cell_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_t                   setup_cell;

  vgm_coord_setup u_setup (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lines_setup_valid    (lines_setup_valid),
    .lines_setup_job      (lines_setup_job),
    .lines_setup_index    (lines_setup_index),
    .lines_setup_first    (lines_setup_first),
    .lines_setup_diff     (lines_setup_diff),
    .setup_lines_take     (setup_lines_take),
    .abort_setup_valid    (abort_valid_q),
    .abort_setup_line     (abort_line_q),
    .coord_mesh_line_valid(coord_mesh_line_valid),
    .coord_mesh_line      (coord_mesh_line),
    .coord_mesh_frame_tag (coord_mesh_frame_tag),
    .mesh_coord_ready     (mesh_coord_ready),
    .coord_mesh_rd_en     (setup_rd_en),
    .coord_mesh_rd_lower  (setup_rd_lower),
    .coord_mesh_rd_col    (setup_rd_col),
    .setup_trace_valid    (setup_trace_valid),
    .setup_trace_line     (setup_trace_line),
    .setup_trace_tag      (setup_trace_tag),
    .mesh_coord_rd_vertex (mesh_coord_rd_vertex),
    .mesh_coord_rd_error  (mesh_coord_rd_error),
    .cell_setup_count     (cell_count),
    .setup_cell_push      (setup_cell_push),
    .setup_cell           (setup_cell)
  );

  // ---------------------------------------------------------------------------
  // Prefetch trace
  // ---------------------------------------------------------------------------
  // The trace reads the row buffer in cycles the setup leaves free.
  logic                  trace_read_req;
  logic                  trace_read_lower;
  logic [MESH_COL_W-1:0] trace_read_col;

  vgm_coord_trace #(
    .SEG_PIXELS(SEG_PIXELS)
  ) u_trace (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .regs_coord_lookahead       (regs_coord_lookahead),
    .lines_trace_entry          (lines_trace_entry),
    .lines_trace_accept         (lines_trace_accept),
    .pose_coord_line            (pose_coord_line),
    .setup_trace_valid          (setup_trace_valid),
    .setup_trace_line           (setup_trace_line),
    .setup_trace_tag            (setup_trace_tag),
    .pose_coord_peek_valid      (pose_coord_peek_valid),
    .pose_coord_peek_hom        (pose_coord_peek_hom),
    .pose_coord_flip_valid      (pose_coord_flip_valid),
    .pose_coord_flip_hom        (pose_coord_flip_hom),
    .pose_coord_flip_new        (pose_coord_flip_new),
    .timing_flip_valid          (timing_flip_valid),
    .timing_flip_band           (timing_flip_band),
    .timing_flip_src            (timing_flip_src),
    .timing_frame_start         (timing_frame_start),
    .timing_rollover            (timing_rollover),
    .timing_frame_cfg           (timing_frame_cfg),
    .timing_frame_src           (timing_frame_src),
    .coord_mesh_trace_line_valid(coord_mesh_trace_line_valid),
    .coord_mesh_trace_line      (coord_mesh_trace_line),
    .coord_mesh_trace_frame_tag (coord_mesh_trace_frame_tag),
    .mesh_coord_trace_ready     (mesh_coord_trace_ready),
    .trace_read_req             (trace_read_req),
    .trace_read_lower           (trace_read_lower),
    .trace_read_col             (trace_read_col),
    .trace_read_grant           (!setup_rd_en),
    .mesh_coord_rd_vertex       (mesh_coord_rd_vertex),
    .mesh_coord_rd_error        (mesh_coord_rd_error),
    .coord_cache_trace_valid    (coord_cache_trace_valid),
    .cache_coord_trace_ready    (cache_coord_trace_ready),
    .coord_cache_trace          (coord_cache_trace)
  );

  assign coord_mesh_rd_en    = setup_rd_en || trace_read_req;
  assign coord_mesh_rd_trace = !setup_rd_en;
  assign coord_mesh_rd_lower = setup_rd_en ? setup_rd_lower : trace_read_lower;
  assign coord_mesh_rd_col   = setup_rd_en ? setup_rd_col : trace_read_col;

  // ---------------------------------------------------------------------------
  // Cell queue
  // ---------------------------------------------------------------------------
  logic cell_avail;
  logic cell_pop;
  cell_t head_cell;
  logic cell_unused;
  logic uv_cell_load;
  cell_step_t [NUM_QTY-1:0] uv_step;

  vgm_coord_cells u_cells (
    .clk             (clk),
    .rst_n           (rst_n),
    .setup_cell_push (setup_cell_push),
    .setup_cell      (setup_cell),
    .cell_push_ready (cell_push_ready),
    .cell_setup_count(cell_count),
    .cell_w_valid    (cell_avail),
    .cell_w_head     (head_cell),
    .w_cell_pop      (cell_pop),
    .w_cell_unused   (cell_unused),
    .uv_cell_load    (uv_cell_load),
    .cell_uv_step    (uv_step)
  );

  // ---------------------------------------------------------------------------
  // Pair issue
  // ---------------------------------------------------------------------------
  logic                    advance;
  logic                    drop;
  logic                    issue;
  logic                    last_pair;
  logic      [PAIRS_W-1:0] pair_index_q;
  pair_ctx_t               issue_ctx;
  div_ctx_t                issue_div;
  src_desc_t               src_q        [2];
  logic                    src_slot_q;
  logic                    src_change;

  // A band's pairs outnumber the pairs in flight, so at most two source
  // descriptors are in use and a new one takes the entry not selected.
  assign src_change = (head_cell.head.src != src_q[src_slot_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_slot_q <= 1'b0;
    end else if (issue && src_change) begin
      src_slot_q <= !src_slot_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && src_change) begin
      src_q[!src_slot_q] <= head_cell.head.src;
    end
  end

  assign advance     = !coord_cache_valid || cache_coord_ready;
  assign drop        = cell_avail && abort_valid_q && (head_cell.head.line == abort_line_q);
  assign issue       = cell_avail && !drop && advance;
  assign last_pair   = (pair_index_q == head_cell.head.pairs - 1'b1);
  assign cell_pop    = drop || (issue && last_pair);

  // A cell dropped before its first pair is never loaded by the U and V side
  assign cell_unused = drop && (pair_index_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_index_q <= '0;
    end else if (drop || (issue && last_pair)) begin
      pair_index_q <= '0;
    end else if (issue) begin
      pair_index_q <= pair_index_q + 1'b1;
    end
  end

  always_comb begin
    issue_ctx.tag.line         = head_cell.head.line;
    issue_ctx.tag.x            = head_cell.head.x + LINE_W'({pair_index_q, 1'b0});
    issue_ctx.tag.epoch        = head_cell.head.epoch;
    issue_ctx.tag.frame_tag    = head_cell.head.frame_tag;
    issue_ctx.tag.last_in_line = head_cell.head.last_in_line && last_pair;
    issue_ctx.src_slot         = src_change ? !src_slot_q : src_slot_q;
    issue_div.w_min            = head_cell.head.w_min;
    issue_div.error            = head_cell.head.error;
  end

  // ---------------------------------------------------------------------------
  // Dropped line
  // ---------------------------------------------------------------------------
  // An abort is kept only for a line that is open or still ahead, and it is
  // released once a later line leaves the cell queue. Distances are taken
  // modulo 2^12 so that the last line of a frame is behind line 0 of the next.
  logic [LINE_W-1:0] last_line_q;
  logic              last_done_q;
  logic [LINE_W-1:0] current_line;
  logic              current_open;
  logic [LINE_W-1:0] abort_ahead;
  logic [LINE_W-1:0] pop_behind;
  logic              abort_take;
  logic              abort_release;

  assign current_line = cell_avail ? head_cell.head.line : last_line_q;
  assign current_open = cell_avail || !last_done_q;
  assign abort_ahead = lb_coord_abort_line - current_line;
  assign abort_take    = lb_coord_abort &&
                         (((abort_ahead != '0) && (abort_ahead < LINE_W'(HALF_LINE))) ||
                          ((abort_ahead == '0) && current_open));
  assign pop_behind = head_cell.head.line - abort_line_q;
  assign abort_release = cell_pop && (pop_behind != '0) && (pop_behind < LINE_W'(HALF_LINE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q <= 1'b0;
      abort_line_q  <= '0;
      last_line_q   <= '0;
      last_done_q   <= 1'b1;
    end else begin
      if (abort_take) begin
        abort_valid_q <= 1'b1;
        abort_line_q  <= lb_coord_abort_line;
      end else if (abort_release) begin
        abort_valid_q <= 1'b0;
      end
      if (cell_pop) begin
        last_line_q <= head_cell.head.line;
        last_done_q <= head_cell.head.last_in_line;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stepping across the cell
  // ---------------------------------------------------------------------------
  logic signed [ PIX_W-1:0] pix_value  [2][ NUM_QTY];
  // The sign of W is taken from the first stepper.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ PIX_W-1:0] late_w     [2][NUM_CHAN];
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [UV_LAG-1:0] uv_issue_q;
  logic        [UV_LAG-1:0] uv_load_q;
  logic                     uv_issue;
  logic                     uv_load;

  // The U and V steppers repeat the W steppers' issue UV_LAG advances later,
  // so U and V meet their reciprocal without riding beside it. A second W
  // stepper per channel runs with them, because stepping W again is smaller
  // than delaying it for the reciprocal's latency.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uv_issue_q <= '0;
      uv_load_q  <= '0;
    end else if (advance) begin
      uv_issue_q <= {uv_issue_q[UV_LAG-2:0], issue};
      uv_load_q  <= {uv_load_q[UV_LAG-2:0], issue && (pair_index_q == '0)};
    end
  end

  assign uv_issue     = uv_issue_q[UV_LAG-1];
  assign uv_load      = uv_load_q[UV_LAG-1];
  assign uv_cell_load = advance && uv_issue && uv_load;

  function automatic logic signed [PIX_W-1:0] pixel_base(input cell_step_t step, input logic odd);
    pixel_base = PIX_W'(step.vertex) <<< 5;
    if (odd) begin
      pixel_base = pixel_base + PIX_W'(step.delta);
    end
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_step_pixel
    for (genvar q = 0; q < NUM_QTY; q++) begin : g_step_qty
      if (q % 3 == 2) begin : g_w
        vgm_coord_step #(
          .VALUE_W(PIX_W),
          .INC_W  (INC_W),
          .LOW_W  (PIX_W / 2)
        ) u_step (
          .clk(clk),
          .rst_n(rst_n),
          .step_advance(advance),
          .step_valid(cell_avail && !drop),
          .step_load(pair_index_q == '0),
          .step_base(pixel_base(head_cell.step[q], p == 1)),
          .step_inc(INC_W'(head_cell.step[q].delta) <<< 1),
          .step_value(pix_value[p][q])
        );

        vgm_coord_step #(
          .VALUE_W(PIX_W),
          .INC_W  (INC_W),
          .LOW_W  (PIX_W / 2)
        ) u_step_late (
          .clk(clk),
          .rst_n(rst_n),
          .step_advance(advance),
          .step_valid(uv_issue),
          .step_load(uv_load),
          .step_base(pixel_base(uv_step[q], p == 1)),
          .step_inc(INC_W'(uv_step[q].delta) <<< 1),
          .step_value(late_w[p][q/3])
        );
      end else begin : g_uv
        vgm_coord_step #(
          .VALUE_W(PIX_W),
          .INC_W  (INC_W),
          .LOW_W  (PIX_W / 2)
        ) u_step (
          .clk(clk),
          .rst_n(rst_n),
          .step_advance(advance),
          .step_valid(uv_issue),
          .step_load(uv_load),
          .step_base(pixel_base(uv_step[q], p == 1)),
          .step_inc(INC_W'(uv_step[q].delta) <<< 1),
          .step_value(pix_value[p][q])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pair context beside the arithmetic
  // ---------------------------------------------------------------------------
  logic      [PIPE_LEN-1:0] pipe_valid_q;
  pair_ctx_t                pipe_ctx_q   [PIPE_LEN];
  div_ctx_t                 div_ctx_q    [STEP_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else if (advance) begin
      pipe_valid_q <= {pipe_valid_q[PIPE_LEN-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      pipe_ctx_q[0] <= issue_ctx;
      for (int stage = 1; stage < PIPE_LEN; stage++) begin
        pipe_ctx_q[stage] <= pipe_ctx_q[stage-1];
      end
      div_ctx_q[0] <= issue_div;
      for (int stage = 1; stage < STEP_LAT; stage++) begin
        div_ctx_q[stage] <= div_ctx_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Perspective divide, six channel-pixels
  // ---------------------------------------------------------------------------
  logic         [FOOTPRINTS-1:0] out_valid;
  texel_coord_t [FOOTPRINTS-1:0] out_coord;

  for (genvar p = 0; p < 2; p++) begin : g_div_pixel
    for (genvar c = 0; c < NUM_CHAN; c++) begin : g_div_chan
      vgm_coord_divide u_divide (
        .clk       (clk),
        .div_en    (advance),
        .div_u     (pix_value[p][3*c]),
        .div_v     (pix_value[p][3*c+1]),
        .div_w     (pix_value[p][3*c+2]),
        .div_w_late(late_w[p][c][PIX_W-2:0]),
        .div_w_min (div_ctx_q[STEP_LAT-1].w_min),
        .div_error (div_ctx_q[STEP_LAT-1].error),
        .div_valid (out_valid[3*p+c]),
        .div_coord (out_coord[3*p+c])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign coord_cache_valid           = pipe_valid_q[PIPE_LEN-1];
  assign coord_cache_pair.tag        = pipe_ctx_q[PIPE_LEN-1].tag;
  assign coord_cache_pair.src        = src_q[pipe_ctx_q[PIPE_LEN-1].src_slot];
  assign coord_cache_pair.chan_valid = out_valid;
  assign coord_cache_pair.coord      = out_coord;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coord_timing_line_valid <= 1'b0;
      coord_timing_line       <= '0;
    end else begin
      coord_timing_line_valid <= current_open || (pipe_valid_q != '0);
      coord_timing_line       <= current_line;
    end
  end

endmodule
