// =============================================================================
// vgm_coord_trace.sv : prefetch trace of lookahead and flip lines
// =============================================================================
module vgm_coord_trace
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
#(
  parameter int unsigned SEG_PIXELS = 16
) (
  input logic clk,
  input logic rst_n,
  input logic [3:0] regs_coord_lookahead,

  // Band store and line stream
  input band_entry_t [BAND_ENTRIES-1:0] lines_trace_entry,
  input logic                           lines_trace_accept,
  // Only the job and the homography of an accepted line are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  input coord_line_t                    pose_coord_line,
  /* verilator lint_on UNUSEDSIGNAL */

  // Line of the pixel path
  input logic                   setup_trace_valid,
  input logic [     LINE_W-1:0] setup_trace_line,
  input logic [FRAME_TAG_W-1:0] setup_trace_tag,

  // Homographies ahead of issue
  input logic        pose_coord_peek_valid,
  input homography_t pose_coord_peek_hom,
  input logic        pose_coord_flip_valid,
  input homography_t pose_coord_flip_hom,
  input logic        pose_coord_flip_new,

  // Armed flip
  input logic                   timing_flip_valid,
  input logic      [BAND_W-1:0] timing_flip_band,
  // The cache reads the base, pitch and border color of the armed buffer.
  /* verilator lint_off UNUSEDSIGNAL */
  input src_desc_t              timing_flip_src,
  /* verilator lint_on UNUSEDSIGNAL */

  // Mesh rows
  output logic                           coord_mesh_trace_line_valid,
  output logic         [     LINE_W-1:0] coord_mesh_trace_line,
  output logic         [FRAME_TAG_W-1:0] coord_mesh_trace_frame_tag,
  input  logic                           mesh_coord_trace_ready,
  output logic                           trace_read_req,
  output logic                           trace_read_lower,
  output logic         [ MESH_COL_W-1:0] trace_read_col,
  input  logic                           trace_read_grant,
  input  mesh_vertex_t                   mesh_coord_rd_vertex,
  input  logic                           mesh_coord_rd_error,

  // Trace segments
  output logic       coord_cache_trace_valid,
  input  logic       cache_coord_trace_ready,
  output trace_seg_t coord_cache_trace
);

  localparam int unsigned CELL_POINTS = 32 / SEG_PIXELS;
  localparam int unsigned POINT_W = $clog2(CELL_POINTS + 1);
  localparam int unsigned STEP_W = $clog2(CELL_POINTS);
  localparam int unsigned COL_PERIOD = (3 * CELL_POINTS > NUM_QTY) ? 3 * CELL_POINTS : NUM_QTY;
  localparam int unsigned TIMER_W = 4;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WAIT_LIMIT = 8;
  localparam int unsigned POS8_W = 25;
  localparam int unsigned INDEX_W = SEG_W + 1;  // point index along the line
  localparam int unsigned SEG_SHIFT = $clog2(SEG_PIXELS);

  typedef enum logic [2:0] {
    TRACE_IDLE,
    TRACE_REQUEST,
    TRACE_SETTLE,
    TRACE_WAIT,
    TRACE_COLUMNS,
    TRACE_DRAIN
  } trace_state_e;

  // Job fields kept for lines whose band has not been issued
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic [BAND_W-1:0]      band;
    logic [LINE_W-1:0]      h_active;
    logic [LINE_W-1:0]      v_active;
    logic [31:0]            w_min;
    logic [LINE_W-1:0]      src_width;
    logic [LINE_W-1:0]      src_height;
    logic                   src_border;
  } trace_job_t;

  typedef logic signed [NUM_COEFFS-1:0][CT_W-1:0] trace_hom_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [1:0]         chan;
    logic               last;
  } point_tag_t;

  function automatic trace_hom_t truncate_line(input line_hom_t hom);
    for (int i = 0; i < NUM_COEFFS; i++) begin
      truncate_line[i] = CT_W'($signed(hom[i]) >>> 11);
    end
  endfunction

  function automatic trace_hom_t truncate_pose(input homography_t hom);
    for (int i = 0; i < NUM_COEFFS; i++) begin
      truncate_pose[i] = CT_W'($signed(hom[i]) >>> 7);
    end
  endfunction

  function automatic trace_hom_t band_line(input line_hom_t first, input hom_diff_t diff,
                                           input logic [LINE_IN_BAND_W-1:0] index);
    logic signed [LCOEFF_W-1:0] value;
    for (int i = 0; i < NUM_COEFFS; i++) begin
      value = $signed(first[i]) + $signed({1'b0, index}) * $signed(LCOEFF_W'($signed(diff[i])));
      band_line[i] = CT_W'(value >>> 11);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Newest band received
  // ---------------------------------------------------------------------------
  logic       newest_valid_q;
  trace_job_t newest_job_q;
  trace_hom_t newest_hom_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_valid_q <= 1'b0;
    end else if (lines_trace_accept) begin
      newest_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (lines_trace_accept) begin
      newest_job_q.frame_tag  <= pose_coord_line.job.frame_tag;
      newest_job_q.band       <= pose_coord_line.job.band;
      newest_job_q.h_active   <= pose_coord_line.job.h_active;
      newest_job_q.v_active   <= pose_coord_line.job.v_active;
      newest_job_q.w_min      <= pose_coord_line.job.w_min;
      newest_job_q.src_width  <= pose_coord_line.job.src.width;
      newest_job_q.src_height <= pose_coord_line.job.src.height;
      newest_job_q.src_border <= pose_coord_line.job.src.border_mode;
      newest_hom_q            <= truncate_line(pose_coord_line.hom);
    end
  end

  // ---------------------------------------------------------------------------
  // Lookahead line
  // ---------------------------------------------------------------------------
  trace_state_e                      state_q;
  logic                              start_look;
  logic                              start_flip;
  logic                              kind_flip_q;
  logic                              commit;
  logic                              commit_look;
  logic                              commit_flip;
  logic                              look_started_q;
  logic         [        LINE_W-1:0] look_line_q;
  logic         [   FRAME_TAG_W-1:0] look_tag_q;
  logic         [        BAND_W-1:0] look_last_band_q;
  logic         [   FRAME_TAG_W-1:0] look_last_tag_q;
  logic                              look_first_q;
  logic         [        BAND_W-1:0] look_band;
  logic         [LINE_IN_BAND_W-1:0] look_index;
  logic         [  BAND_ENTRIES-1:0] look_match;
  // The match already includes the entry's valid bit.
  /* verilator lint_off UNUSEDSIGNAL */
  band_entry_t                       look_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              look_issued;
  logic                              look_have;
  logic         [        LINE_W-1:0] look_v_active;
  logic         [        LINE_W-1:0] look_ahead;
  logic                              look_same;
  logic                              look_next;
  logic                              look_behind;
  logic                              look_blocked;
  logic                              look_ready;
  logic         [   FRAME_TAG_W-1:0] flip_tag;
  logic                              look_restart;
  logic         [        LINE_W-1:0] jump_line;
  logic                              jump_wrap;

  assign look_band  = look_line_q[LINE_W-1:LINE_IN_BAND_W];
  assign look_index = look_line_q[LINE_IN_BAND_W-1:0];

  always_comb begin
    look_match = '0;
    look_entry = lines_trace_entry[0];
    for (int e = 0; e < BAND_ENTRIES; e++) begin
      look_match[e] = lines_trace_entry[e].valid &&
                      (lines_trace_entry[e].job.frame_tag == look_tag_q) &&
                      (lines_trace_entry[e].job.band == look_band);
      if (look_match[e]) begin
        look_entry = lines_trace_entry[e];
      end
    end
  end

  assign look_issued = (look_match != '0);
  assign look_have = look_issued && (look_entry.received > 5'(look_index));
  assign look_v_active = look_issued ? look_entry.job.v_active : newest_job_q.v_active;

  // Distance ahead of the pixel path, across one frame boundary at most
  assign look_same = (look_tag_q == setup_trace_tag);
  assign look_next = (look_tag_q == setup_trace_tag + 1'b1);
  assign look_ahead  = look_same ? look_line_q - setup_trace_line :
                                   look_line_q + newest_job_q.v_active - setup_trace_line;
  assign look_behind = !look_started_q || (look_same && (look_line_q <= setup_trace_line)) ||
                       (!look_same && !look_next);
  assign jump_wrap = (setup_trace_line + 1'b1 >= newest_job_q.v_active);
  assign jump_line = jump_wrap ? '0 : setup_trace_line + 1'b1;

  // The flip band belongs to the newest band's frame when it lies after that
  // band, and to the next frame otherwise.
  assign flip_tag = (timing_flip_band > newest_job_q.band) ? newest_job_q.frame_tag :
                                                             newest_job_q.frame_tag + 1'b1;

  // A line of the armed flip band is left to the flip trace until the band
  // issues, because its buffer and homography are not known before.
  assign look_blocked = !look_issued && timing_flip_valid && (timing_flip_band == look_band) &&
                        (flip_tag == look_tag_q);
  assign look_ready = setup_trace_valid && newest_valid_q && !look_behind &&
                      (look_ahead <= LINE_W'(regs_coord_lookahead)) && (look_ahead != '0) &&
                      (look_issued ? look_have : !look_blocked);

  // Band 0 and a flip band restart the cache's line store
  assign look_restart = look_first_q ||
                        (((look_band != look_last_band_q) || (look_tag_q != look_last_tag_q)) &&
                         ((look_band == '0) || (look_issued && look_entry.job.flip)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_started_q   <= 1'b0;
      look_line_q      <= '0;
      look_tag_q       <= '0;
      look_last_band_q <= '0;
      look_last_tag_q  <= '0;
      look_first_q     <= 1'b1;
    end else if (state_q == TRACE_IDLE) begin
      if (setup_trace_valid && newest_valid_q && look_behind) begin
        look_started_q <= 1'b1;
        look_line_q    <= jump_line;
        look_tag_q     <= jump_wrap ? setup_trace_tag + 1'b1 : setup_trace_tag;
      end
    end else if (commit_look) begin
      look_last_band_q <= look_band;
      look_last_tag_q  <= look_tag_q;
      look_first_q     <= 1'b0;
      if (look_line_q + 1'b1 >= look_v_active) begin
        look_line_q <= '0;
        look_tag_q  <= look_tag_q + 1'b1;
      end else begin
        look_line_q <= look_line_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flip lines
  // ---------------------------------------------------------------------------
  logic                      flip_run_q;
  logic                      flip_seen_q;
  logic                      flip_first_q;
  logic [LINE_IN_BAND_W-1:0] flip_index_q;
  logic                      flip_begin;

  assign flip_begin = timing_flip_valid && pose_coord_flip_valid &&
                      (pose_coord_flip_new || !flip_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_run_q   <= 1'b0;
      flip_seen_q  <= 1'b0;
      flip_first_q <= 1'b0;
      flip_index_q <= '0;
    end else if (!timing_flip_valid || !pose_coord_flip_valid) begin
      flip_run_q  <= 1'b0;
      flip_seen_q <= 1'b0;
    end else if (flip_begin) begin
      flip_run_q   <= 1'b1;
      flip_seen_q  <= 1'b1;
      flip_first_q <= 1'b1;
      flip_index_q <= '0;
    end else if (commit_flip) begin
      flip_first_q <= 1'b0;
      flip_index_q <= flip_index_q + 1'b1;
      if (flip_index_q == regs_coord_lookahead) begin
        flip_run_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line start
  // ---------------------------------------------------------------------------
  logic                         wait_expired;
  logic       [    TIMER_W-1:0] wait_q;
  logic       [     LINE_W-1:0] line_q;
  logic       [FRAME_TAG_W-1:0] tag_q;
  logic                         flip_q;
  logic                         restart_q;
  logic       [     LINE_W-1:0] h_active_q;
  logic       [           31:0] w_min_q;
  logic                         border_q;
  logic       [    TSPAN_W-1:0] tiles_x_max_q;
  logic       [    TSPAN_W-1:0] tiles_y_max_q;
  trace_hom_t                   hom_q;
  logic       [     LINE_W-1:0] src_width;
  logic       [     LINE_W-1:0] src_height;
  logic       [     LINE_W-1:0] src_tiles_x;
  logic       [     LINE_W-1:0] src_tiles_y;
  logic                         src_border;

  assign start_look = (state_q == TRACE_IDLE) && !look_behind && look_ready;
  assign start_flip = (state_q == TRACE_IDLE) && !start_look && flip_run_q && !flip_begin &&
                      newest_valid_q;

  always_comb begin
    if (!start_look) begin
      src_width  = timing_flip_src.width;
      src_height = timing_flip_src.height;
      src_border = timing_flip_src.border_mode;
    end else if (look_issued) begin
      src_width  = look_entry.job.src.width;
      src_height = look_entry.job.src.height;
      src_border = look_entry.job.src.border_mode;
    end else begin
      src_width  = newest_job_q.src_width;
      src_height = newest_job_q.src_height;
      src_border = newest_job_q.src_border;
    end
  end

  assign src_tiles_x = (src_width + LINE_W'(3)) >> 2;
  assign src_tiles_y = (src_height + LINE_W'(3)) >> 2;

  // A line is committed, and the lookahead or flip position moves on, only
  // once its mesh rows are resident. A flip line waiting for its rows is
  // dropped when a newer flip pose restarts the run.
  assign commit = (state_q == TRACE_WAIT) && mesh_coord_trace_ready &&
                  !(kind_flip_q && (flip_begin || !flip_run_q));
  assign commit_look = commit && !kind_flip_q;
  assign commit_flip = commit && kind_flip_q;

  always_ff @(posedge clk) begin
    if (start_look || start_flip) begin
      kind_flip_q   <= start_flip;
      border_q      <= src_border;
      tiles_x_max_q <= TSPAN_W'(src_tiles_x) - TSPAN_W'(1);
      tiles_y_max_q <= TSPAN_W'(src_tiles_y) - TSPAN_W'(1);
    end
    if (start_look) begin
      line_q    <= look_line_q;
      tag_q     <= look_tag_q;
      flip_q    <= 1'b0;
      restart_q <= look_restart;
      if (look_issued) begin
        h_active_q <= look_entry.job.h_active;
        w_min_q    <= look_entry.job.w_min;
        hom_q      <= band_line(look_entry.first, look_entry.diff, look_index);
      end else begin
        h_active_q <= newest_job_q.h_active;
        w_min_q    <= newest_job_q.w_min;
        hom_q      <= pose_coord_peek_valid ? truncate_pose(pose_coord_peek_hom) : newest_hom_q;
      end
    end else if (start_flip) begin
      line_q     <= LINE_W'({timing_flip_band, flip_index_q});
      tag_q      <= flip_tag;
      flip_q     <= 1'b1;
      restart_q  <= flip_first_q;
      h_active_q <= newest_job_q.h_active;
      w_min_q    <= newest_job_q.w_min;
      hom_q      <= truncate_pose(pose_coord_flip_hom);
    end
  end

  // ---------------------------------------------------------------------------
  // Line sequencing
  // ---------------------------------------------------------------------------
  logic [MESH_COL_W-1:0] col_q;
  logic [MESH_COL_W-1:0] last_col;
  logic                  second_q;
  logic [   TIMER_W-1:0] col_timer_q;
  logic [   COUNT_W-1:0] out_count;
  logic [   COUNT_W-1:0] owed_q;
  logic [   COUNT_W-1:0] col_segments;
  logic                  col_room;
  logic                  col_go;
  logic                  read_first;
  logic                  read_second;
  logic                  push;
  logic [    LINE_W-1:0] col_left;

  assign last_col = MESH_COL_W'((h_active_q + LINE_W'(31)) >> 5);
  assign wait_expired = (wait_q == TIMER_W'(WAIT_LIMIT - 1));
  assign col_left = h_active_q - LINE_W'({col_q - 1'b1, 5'b0});
  assign col_segments = (col_q == '0) ? '0 :
                        (col_left >= LINE_W'(32)) ? COUNT_W'(CELL_POINTS) :
                                                    COUNT_W'(col_left >> SEG_SHIFT);
  assign col_room = (out_count + owed_q + col_segments) <= COUNT_W'(OUT_DEPTH);
  assign col_go       = (state_q == TRACE_COLUMNS) && !second_q &&
                        (col_timer_q == TIMER_W'(COL_PERIOD - 1)) && col_room;

  assign trace_read_req = col_go || ((state_q == TRACE_COLUMNS) && second_q);
  assign trace_read_lower = second_q;
  assign trace_read_col = col_q;
  assign read_first = col_go && trace_read_grant;
  assign read_second = (state_q == TRACE_COLUMNS) && second_q && trace_read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= TRACE_IDLE;
      wait_q      <= '0;
      col_q       <= '0;
      second_q    <= 1'b0;
      col_timer_q <= TIMER_W'(COL_PERIOD - 1);
    end else begin
      if (read_second) begin
        col_timer_q <= '0;
      end else if (col_timer_q != TIMER_W'(COL_PERIOD - 1)) begin
        col_timer_q <= col_timer_q + 1'b1;
      end

      unique case (state_q)
        TRACE_IDLE: begin
          if (start_look || start_flip) begin
            state_q <= TRACE_REQUEST;
          end
        end
        TRACE_REQUEST: begin
          wait_q  <= '0;
          state_q <= TRACE_SETTLE;
        end
        // The ready answers the line of the previous cycle
        TRACE_SETTLE: begin
          state_q <= TRACE_WAIT;
        end
        TRACE_WAIT: begin
          wait_q <= wait_q + 1'b1;
          if (commit) begin
            col_q   <= '0;
            state_q <= TRACE_COLUMNS;
          end else if (wait_expired || (kind_flip_q && (flip_begin || !flip_run_q))) begin
            state_q <= TRACE_IDLE;
          end
        end
        TRACE_COLUMNS: begin
          if (read_first) begin
            second_q <= 1'b1;
          end else if (read_second) begin
            second_q <= 1'b0;
            col_q    <= col_q + 1'b1;
            if (col_q == last_col) begin
              state_q <= TRACE_DRAIN;
            end
          end
        end
        TRACE_DRAIN: begin
          if ((owed_q == '0) && !push) begin
            state_q <= TRACE_IDLE;
          end
        end
        default: state_q <= TRACE_IDLE;
      endcase
    end
  end

  // Segments promised by started columns and not yet queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (read_second ? col_segments : '0) - COUNT_W'(push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coord_mesh_trace_line_valid <= 1'b0;
      coord_mesh_trace_line       <= '0;
      coord_mesh_trace_frame_tag  <= '0;
    end else if (state_q == TRACE_REQUEST) begin
      coord_mesh_trace_line_valid <= 1'b1;
      coord_mesh_trace_line       <= line_q;
      coord_mesh_trace_frame_tag  <= tag_q;
    end else if (state_q == TRACE_IDLE) begin
      coord_mesh_trace_line_valid <= 1'b0;
    end
  end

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
  mesh_vertex_t                                 row0_q;
  logic                                         row0_err_q;
  logic                                         pos_valid_q;
  logic         [MESH_COL_W-1:0]                pos_col_q;
  logic                                         pos_err_q;
  pos8_t                                        pos0_q;
  pos8_t                                        pos1_q;
  logic                                         qpos_valid_q;
  logic         [MESH_COL_W-1:0]                qpos_col_q;
  logic                                         qpos_err_q;
  logic signed  [  NUM_CHAN-1:0][1:0][QT_W-1:0] qpos_q;
  logic signed  [           6:0]                weight_low;
  logic signed  [           6:0]                weight_high;

  assign weight_high = $signed({2'b0, line_q[4:0]});
  assign weight_low  = $signed(7'd32) - weight_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_first_q   <= 1'b0;
      rd_second_q  <= 1'b0;
      pos_valid_q  <= 1'b0;
      qpos_valid_q <= 1'b0;
    end else begin
      rd_first_q   <= read_first;
      rd_second_q  <= read_second;
      pos_valid_q  <= rd_second_q;
      qpos_valid_q <= pos_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_second) begin
      rd_col_q <= col_q;
    end
    if (rd_first_q) begin
      row0_q     <= mesh_coord_rd_vertex;
      row0_err_q <= mesh_coord_rd_error;
    end
    if (rd_second_q) begin
      pos_col_q <= rd_col_q;
      pos_err_q <= row0_err_q || mesh_coord_rd_error;
      pos0_q    <= chan_pos8(row0_q);
      pos1_q    <= chan_pos8(mesh_coord_rd_vertex);
    end
    if (pos_valid_q) begin
      qpos_col_q <= pos_col_q;
      qpos_err_q <= pos_err_q;
      for (int c = 0; c < NUM_CHAN; c++) begin
        for (int d = 0; d < 2; d++) begin
          qpos_q[c][d] <=
              QT_W'(((POS8_W + 7)'($signed(pos0_q[c][d])) * (POS8_W + 7)'(weight_low) +
                     (POS8_W + 7)'($signed(pos1_q[c][d])) * (POS8_W + 7)'(weight_high)) >>> 5);
        end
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
  logic                         mul_err;
  logic signed [      CT_W-1:0] mul_const;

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

  always_ff @(posedge clk) begin
    if (xform_valid) begin
      operand_qty_q <= xform_step;
      operand_col_q <= qpos_col_q;
      operand_err_q <= qpos_err_q;
      coeff_x_q     <= hom_q[3*xform_row];
      coeff_y_q     <= hom_q[3*xform_row+1];
      coeff_const_q <= hom_q[3*xform_row+2];
      operand_x_q   <= qpos_q[xform_chan][0];
      operand_y_q   <= qpos_q[xform_chan][1];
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
    .WIDTH(QTY_W + MESH_COL_W + 1 + CT_W),
    .DEPTH(MUL_LAT)
  ) u_delay_mul (
    .clk      (clk),
    .delay_en (1'b1),
    .delay_in ({operand_qty_q, operand_col_q, operand_err_q, coeff_const_q}),
    .delay_out({mul_qty, mul_col, mul_err, mul_const})
  );

  // ---------------------------------------------------------------------------
  // Column values and the points of the cell to their left
  // ---------------------------------------------------------------------------
  logic signed [    TSUM_W-1:0] col_value_q     [NUM_QTY];
  logic signed [    TSUM_W-1:0] cur_q           [NUM_QTY];
  logic signed [    TSUM_W-1:0] prev_q          [NUM_QTY];
  logic                         col_done_q;
  logic        [MESH_COL_W-1:0] col_done_col_q;
  logic                         col_done_err_q;
  logic                         walk_q;
  logic        [MESH_COL_W-1:0] walk_col_q;
  logic                         walk_err_q;
  logic                         walk_prev_err_q;
  logic        [   POINT_W-1:0] walk_point_q;
  logic        [           1:0] walk_chan_q;
  logic                         walk_emit;
  logic                         walk_last_point;
  logic        [    LINE_W-1:0] walk_x;
  logic signed [    TSUM_W+3:0] walk_delta      [      3];
  logic signed [    TSUM_W-1:0] walk_value      [      3];
  logic        [   INDEX_W-1:0] walk_index;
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
      col_value_q[mul_qty] <= TSUM_W'(prod_x) + TSUM_W'(prod_y) + (TSUM_W'(mul_const) <<< 20);
    end
    if (mul_valid_q[MUL_LAT-1] && (mul_qty == QTY_W'(NUM_QTY - 1))) begin
      col_done_col_q <= mul_col;
      col_done_err_q <= mul_err;
    end
  end

  // Points x = 32 (c - 1) + j SEG_PIXELS for j = 1 .. CELL_POINTS of column c,
  // the last of them the column itself, each for channels 0 to 2
  assign walk_x = LINE_W'({walk_col_q, 5'b0}) - LINE_W'(32) +
                  LINE_W'(walk_point_q) * LINE_W'(SEG_PIXELS);
  assign walk_last_point = (walk_x == h_active_q);
  assign walk_emit = walk_q && (walk_x <= h_active_q);
  assign walk_index = INDEX_W'(walk_x >> SEG_SHIFT);
  assign walk_error = (walk_point_q == POINT_W'(CELL_POINTS)) ? walk_err_q :
                                                               (walk_err_q || walk_prev_err_q);

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      walk_delta[k] = ((TSUM_W + 4)'(cur_q[3*walk_chan_q+k]) -
                       (TSUM_W + 4)'(prev_q[3*walk_chan_q+k])) *
                      $signed((TSUM_W + 4)'(walk_point_q));
      walk_value[k] = prev_q[3*walk_chan_q+k] + TSUM_W'(walk_delta[k] >>> STEP_W);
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
      walk_err_q      <= col_done_err_q;
      walk_prev_err_q <= walk_err_q;
      walk_chan_q     <= '0;
      walk_point_q    <= (col_done_col_q == '0) ? POINT_W'(CELL_POINTS) : POINT_W'(1);
    end else if (walk_q) begin
      if (walk_chan_q == 2'd2) begin
        walk_chan_q  <= '0;
        walk_point_q <= walk_point_q + 1'b1;
      end else begin
        walk_chan_q <= walk_chan_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Short divide and tiles
  // ---------------------------------------------------------------------------
  logic                     tile_valid;
  logic                     tile_inside;
  tile_span_t               tile_span;
  point_tag_t               tile_tag;

  // The interpolated point is registered before the divide's normalization
  logic                     point_valid_q;
  logic signed [TSUM_W-1:0] point_value_q [3];
  logic                     point_error_q;
  point_tag_t               point_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_valid_q <= 1'b0;
    end else begin
      point_valid_q <= walk_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_emit) begin
      point_value_q <= walk_value;
      point_error_q <= walk_error;
      point_tag_q   <= {walk_index, walk_chan_q, walk_last_point};
    end
  end

  vgm_coord_trace_point u_point (
    .clk        (clk),
    .rst_n      (rst_n),
    .point_valid(point_valid_q),
    .point_u    (point_value_q[0]),
    .point_v    (point_value_q[1]),
    .point_w    (point_value_q[2]),
    .point_w_min(w_min_q),
    .point_error(point_error_q),
    .tile_valid (tile_valid),
    .tile_inside(tile_inside),
    .tile_span  (tile_span)
  );

  vgm_coord_delay #(
    .WIDTH($bits(point_tag_t)),
    .DEPTH(TPOINT_LAT)
  ) u_delay_point (
    .clk      (clk),
    .delay_en (1'b1),
    .delay_in (point_tag_q),
    .delay_out(tile_tag)
  );

  // ---------------------------------------------------------------------------
  // Segments from consecutive points
  // ---------------------------------------------------------------------------
  function automatic logic signed [TSPAN_W-1:0] clip(input logic signed [TSPAN_W-1:0] value,
                                                     input logic [TSPAN_W-1:0] limit);
    if (value < 0) begin
      return '0;
    end else if (value > $signed(limit)) begin
      return limit;
    end
    return value;
  endfunction

  tile_span_t                     last_span_q    [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] last_inside_q;
  tile_span_t                     merged;
  logic                           merged_valid;
  logic                           merged_outside;
  tile_range_t [NUM_CHANNELS-1:0] seg_range_q;
  logic        [NUM_CHANNELS-1:0] seg_valid_q;
  logic                           push_q;
  logic        [       SEG_W-1:0] push_segment_q;
  logic                           push_last_q;
  trace_seg_t                     push_seg;

  always_comb begin
    merged.x_lo = (last_span_q[tile_tag.chan].x_lo < tile_span.x_lo) ?
                  last_span_q[tile_tag.chan].x_lo : tile_span.x_lo;
    merged.y_lo = (last_span_q[tile_tag.chan].y_lo < tile_span.y_lo) ?
                  last_span_q[tile_tag.chan].y_lo : tile_span.y_lo;
    merged.x_hi = (last_span_q[tile_tag.chan].x_hi > tile_span.x_hi) ?
                  last_span_q[tile_tag.chan].x_hi : tile_span.x_hi;
    merged.y_hi = (last_span_q[tile_tag.chan].y_hi > tile_span.y_hi) ?
                  last_span_q[tile_tag.chan].y_hi : tile_span.y_hi;
    merged_outside = (merged.x_hi < 0) || (merged.y_hi < 0) ||
        (merged.x_lo > $signed(tiles_x_max_q)) || (merged.y_lo > $signed(tiles_y_max_q));
    merged_valid = last_inside_q[tile_tag.chan] && tile_inside && !(border_q && merged_outside);
  end

  always_ff @(posedge clk) begin
    if (tile_valid) begin
      last_span_q[tile_tag.chan]       <= tile_span;
      last_inside_q[tile_tag.chan]     <= tile_inside;
      seg_valid_q[tile_tag.chan]       <= merged_valid;
      seg_range_q[tile_tag.chan].lo.tx <= TILE_W'(clip(merged.x_lo, tiles_x_max_q));
      seg_range_q[tile_tag.chan].lo.ty <= TILE_W'(clip(merged.y_lo, tiles_y_max_q));
      seg_range_q[tile_tag.chan].hi.tx <= TILE_W'(clip(merged.x_hi, tiles_x_max_q));
      seg_range_q[tile_tag.chan].hi.ty <= TILE_W'(clip(merged.y_hi, tiles_y_max_q));
      push_segment_q                   <= SEG_W'(tile_tag.index - 1'b1);
      push_last_q                      <= tile_tag.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= tile_valid && (tile_tag.chan == 2'd2) && (tile_tag.index != '0);
    end
  end

  assign push = push_q;

  always_comb begin
    push_seg.frame_tag    = tag_q;
    push_seg.flip         = flip_q;
    push_seg.restart      = restart_q;
    push_seg.line         = line_q;
    push_seg.segment      = push_segment_q;
    push_seg.last_segment = push_last_q;
    push_seg.chan_valid   = seg_valid_q;
    push_seg.range        = seg_range_q;
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // The push is promised by the column start, so the queue is never full here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_fifo #(
    .WIDTH($bits(trace_seg_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push),
    .push_ready(out_push_ready),
    .push_data (push_seg),
    .pop_valid (coord_cache_trace_valid),
    .pop_ready (cache_coord_trace_ready),
    .pop_data  (coord_cache_trace),
    .fifo_count(out_count)
  );

endmodule
