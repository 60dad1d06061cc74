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

  // Raster start, rollover and the configuration they take. Only the sizes,
  // W_MIN and border mode are needed.
  input logic       timing_frame_start,
  input logic       timing_rollover,
  /* verilator lint_off UNUSEDSIGNAL */
  input frame_cfg_t timing_frame_cfg,
  input src_desc_t  timing_frame_src,
  /* verilator lint_on UNUSEDSIGNAL */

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
  localparam int unsigned COL_PERIOD = (3 * CELL_POINTS > NUM_QTY) ? 3 * CELL_POINTS : NUM_QTY;
  localparam int unsigned TIMER_W = 4;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned FLIP_OUT_LIMIT = 4;  // flip segments queued ahead of a lookahead line
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WAIT_LIMIT = 8;
  localparam int unsigned SEG_SHIFT = $clog2(SEG_PIXELS);

  typedef enum logic [2:0] {
    TRACE_IDLE,
    TRACE_REQUEST,
    TRACE_SETTLE,
    TRACE_WAIT,
    TRACE_COLUMNS,
    TRACE_DRAIN
  } trace_state_e;

  // Source fields of a frame taken at its rollover
  typedef struct packed {
    logic [LINE_W-1:0] width;
    logic [LINE_W-1:0] height;
    logic              border;
  } trace_src_t;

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
    end else if (lines_trace_accept || timing_frame_start) begin
      newest_valid_q <= 1'b1;
    end
  end

  // A raster start stands in for the last band of the frame before the
  // first one, so the first frame's lines are traced as after a rollover.
  always_ff @(posedge clk) begin
    if (timing_frame_start) begin
      newest_job_q.frame_tag  <= timing_frame_cfg.frame_tag - 1'b1;
      newest_job_q.band       <= timing_frame_cfg.v_active[LINE_W-1:LINE_IN_BAND_W] - 1'b1;
      newest_job_q.h_active   <= timing_frame_cfg.h_active;
      newest_job_q.v_active   <= timing_frame_cfg.v_active;
      newest_job_q.w_min      <= timing_frame_cfg.w_min;
      newest_job_q.src_width  <= timing_frame_src.width;
      newest_job_q.src_height <= timing_frame_src.height;
      newest_job_q.src_border <= timing_frame_src.border_mode;
    end else if (lines_trace_accept) begin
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
  // Source of the newest frame
  // ---------------------------------------------------------------------------
  // The next frame's first lines are traced before any of its bands reaches
  // the trace, while the newest band still carries the old frame's source. A
  // commit at the rollover may change the size, so the rollover's copy is kept
  // with its frame tag.
  logic                   roll_valid_q;
  logic [FRAME_TAG_W-1:0] roll_tag_q;
  trace_src_t             roll_src_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      roll_valid_q <= 1'b0;
      roll_tag_q   <= '0;
      roll_src_q   <= '0;
    end else if (timing_rollover) begin
      roll_valid_q      <= 1'b1;
      roll_tag_q        <= timing_frame_cfg.frame_tag;
      roll_src_q.width  <= timing_frame_src.width;
      roll_src_q.height <= timing_frame_src.height;
      roll_src_q.border <= timing_frame_src.border_mode;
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
  logic                              look_rolled;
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
  logic                              peek_restart;
  logic         [    MESH_COL_W-1:0] col_q;

  // Pixel path position. From a raster start until the pixel path takes a
  // line of the first frame it counts as the last line of the frame before.
  // While the pixel path is on the last line of a frame the blanking counts
  // as one line, so lines 0 to LOOKAHEAD of the next frame are traced before
  // its band 0 issues.
  logic                              start_hold_q;
  logic         [   FRAME_TAG_W-1:0] start_tag_q;
  logic         [        LINE_W-1:0] start_line_q;
  logic                              path_valid;
  logic         [        LINE_W-1:0] path_line;
  logic         [   FRAME_TAG_W-1:0] path_tag;
  logic         [        LINE_W-1:0] look_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_hold_q <= 1'b0;
      start_tag_q  <= '0;
      start_line_q <= '0;
    end else if (timing_frame_start) begin
      start_hold_q <= 1'b1;
      start_tag_q  <= timing_frame_cfg.frame_tag - 1'b1;
      start_line_q <= timing_frame_cfg.v_active - 1'b1;
    end else if (setup_trace_valid && (setup_trace_tag == start_tag_q + 1'b1)) begin
      start_hold_q <= 1'b0;
    end
  end

  assign path_valid = setup_trace_valid || start_hold_q;
  assign path_line  = start_hold_q ? start_line_q : setup_trace_line;
  assign path_tag   = start_hold_q ? start_tag_q : setup_trace_tag;
  assign look_limit = LINE_W'(regs_coord_lookahead) + LINE_W'(jump_wrap);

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
  assign look_rolled = roll_valid_q && (look_tag_q == roll_tag_q);
  assign look_have = look_issued && (look_entry.received > 5'(look_index));
  assign look_v_active = look_issued ? look_entry.job.v_active : newest_job_q.v_active;

  // Distance ahead of the pixel path, across one frame boundary at most
  assign look_same = (look_tag_q == path_tag);
  assign look_next = (look_tag_q == path_tag + 1'b1);
  assign look_ahead  = look_same ? look_line_q - path_line :
                                   look_line_q + newest_job_q.v_active - path_line;
  assign look_behind = !look_started_q || (look_same && (look_line_q <= path_line)) ||
                       (!look_same && !look_next);
  assign jump_wrap = (path_line + 1'b1 >= newest_job_q.v_active);
  assign jump_line = jump_wrap ? '0 : path_line + 1'b1;

  // The flip band belongs to the newest band's frame when it lies after that
  // band, and to the next frame otherwise.
  assign flip_tag = (timing_flip_band > newest_job_q.band) ? newest_job_q.frame_tag :
                                                             newest_job_q.frame_tag + 1'b1;

  // A line of the armed flip band is left to the flip trace until the band
  // issues, because its buffer and homography are not known before.
  assign look_blocked = !look_issued && timing_flip_valid && (timing_flip_band == look_band) &&
                        (flip_tag == look_tag_q);
  assign look_ready = path_valid && newest_valid_q && !look_behind &&
                      (look_ahead <= look_limit) && (look_ahead != '0) &&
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
    end else if (peek_restart) begin
      look_line_q  <= '0;
      look_first_q <= 1'b1;
    end else if (state_q == TRACE_IDLE) begin
      if (path_valid && newest_valid_q && look_behind) begin
        look_started_q <= 1'b1;
        look_line_q    <= jump_line;
        look_tag_q     <= jump_wrap ? path_tag + 1'b1 : path_tag;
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
  // Newer pose for band 0
  // ---------------------------------------------------------------------------
  logic look_band0_start;

  assign look_band0_start = start_look && !look_issued && (look_band == '0);

  vgm_coord_trace_peek u_peek (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pose_coord_peek_valid(pose_coord_peek_valid),
    .pose_coord_peek_hom  (pose_coord_peek_hom),
    .look_band0_start     (look_band0_start),
    .look_frame_tag       (look_tag_q),
    .lines_trace_accept   (lines_trace_accept),
    .line_band            (pose_coord_line.job.band),
    .line_frame_tag       (pose_coord_line.job.frame_tag),
    .peek_restart         (peek_restart)
  );

  // ---------------------------------------------------------------------------
  // Flip line
  // ---------------------------------------------------------------------------
  // Only the first line of the flip band is traced, once per flip pose. A
  // newer pose or the end of the flip drops a line in progress, and a newer
  // pose traces the line again.
  logic flip_run_q;
  logic flip_seen_q;
  logic flip_begin;
  logic flip_gone;
  logic flip_drop;

  assign flip_begin = timing_flip_valid && pose_coord_flip_valid &&
                      (pose_coord_flip_new || !flip_seen_q);
  assign flip_gone = !timing_flip_valid || !pose_coord_flip_valid || flip_begin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_run_q  <= 1'b0;
      flip_seen_q <= 1'b0;
    end else if (!timing_flip_valid || !pose_coord_flip_valid) begin
      flip_run_q  <= 1'b0;
      flip_seen_q <= 1'b0;
    end else if (flip_begin) begin
      flip_run_q  <= 1'b1;
      flip_seen_q <= 1'b1;
    end else if (commit_flip) begin
      flip_run_q <= 1'b0;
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
  logic                         abort_q;
  logic                         stale_q;
  logic                         flip_stale;

  // Turns between the lookahead and the flip line. When both could start,
  // the kind that did not start last goes, so a flip line waits for at most
  // one lookahead line and the lookahead for at most one flip line.
  logic                         look_want;
  logic                         flip_want;
  logic                         last_flip_q;

  assign look_want  = !look_behind && look_ready && !peek_restart;
  assign flip_want  = !flip_gone && newest_valid_q && flip_run_q;
  assign start_look = (state_q == TRACE_IDLE) && look_want && (!flip_want || last_flip_q);
  assign start_flip = (state_q == TRACE_IDLE) && flip_want && (!look_want || !last_flip_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_flip_q <= 1'b0;
    end else if (start_look || start_flip) begin
      last_flip_q <= start_flip;
    end
  end

  always_comb begin
    if (!start_look) begin
      src_width  = timing_flip_src.width;
      src_height = timing_flip_src.height;
      src_border = timing_flip_src.border_mode;
    end else if (look_issued) begin
      src_width  = look_entry.job.src.width;
      src_height = look_entry.job.src.height;
      src_border = look_entry.job.src.border_mode;
    end else if (look_rolled) begin
      src_width  = roll_src_q.width;
      src_height = roll_src_q.height;
      src_border = roll_src_q.border;
    end else begin
      src_width  = newest_job_q.src_width;
      src_height = newest_job_q.src_height;
      src_border = newest_job_q.src_border;
    end
  end

  assign src_tiles_x = (src_width + LINE_W'(3)) >> 2;
  assign src_tiles_y = (src_height + LINE_W'(3)) >> 2;

  // A line is committed, and the lookahead position moves on or the flip line
  // is done, only once its mesh rows are resident. A flip line waiting for its
  // rows is dropped when a newer flip pose restarts the run.
  assign commit = (state_q == TRACE_WAIT) && mesh_coord_trace_ready && !abort_q && !flip_stale;
  assign commit_look = commit && !kind_flip_q;
  assign commit_flip = commit && kind_flip_q;

  // A flip line in progress belongs to a run that a newer pose or the end of
  // the flip has closed, which the pulse of a newer pose shows for one cycle
  // only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else if (start_look || start_flip) begin
      stale_q <= 1'b0;
    end else if (kind_flip_q && flip_gone) begin
      stale_q <= 1'b1;
    end
  end

  assign flip_stale = kind_flip_q && (flip_gone || stale_q);

  // A lookahead line of band 0 in progress is given up when the lookahead
  // starts over, and held until its state returns to idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (state_q == TRACE_IDLE) begin
      abort_q <= 1'b0;
    end else if (peek_restart && !kind_flip_q) begin
      abort_q <= 1'b1;
    end
  end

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
      line_q     <= LINE_W'({timing_flip_band, LINE_IN_BAND_W'(0)});
      tag_q      <= flip_tag;
      flip_q     <= 1'b1;
      restart_q  <= 1'b1;
      h_active_q <= newest_job_q.h_active;
      w_min_q    <= newest_job_q.w_min;
      hom_q      <= truncate_pose(pose_coord_flip_hom);
    end
  end

  // ---------------------------------------------------------------------------
  // Line sequencing
  // ---------------------------------------------------------------------------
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
  assign col_room = (out_count + owed_q + col_segments) <=
                    (kind_flip_q ? COUNT_W'(FLIP_OUT_LIMIT) : COUNT_W'(OUT_DEPTH));

  // A stale flip line is dropped between columns
  assign flip_drop = (state_q == TRACE_COLUMNS) && !second_q && flip_stale;
  assign col_go    = (state_q == TRACE_COLUMNS) && !second_q && !flip_drop && !abort_q &&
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
          end else if (wait_expired || abort_q || flip_stale) begin
            state_q <= TRACE_IDLE;
          end
        end
        TRACE_COLUMNS: begin
          if (flip_drop || (abort_q && !second_q)) begin
            state_q <= TRACE_DRAIN;
          end else if (read_first) begin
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
  // Column transform and points
  // ---------------------------------------------------------------------------
  logic                         column_valid;
  logic       [2:0][TSUM_W-1:0] column_value;
  logic                         column_error;
  point_tag_t                   column_tag;
  logic                         column_first;

  vgm_coord_trace_column #(
    .SEG_PIXELS(SEG_PIXELS)
  ) u_column (
    .clk                 (clk),
    .rst_n               (rst_n),
    .read_first          (read_first),
    .read_second         (read_second),
    .read_col            (col_q),
    .read_run_first      (col_q == '0),
    .mesh_coord_rd_vertex(mesh_coord_rd_vertex),
    .mesh_coord_rd_error (mesh_coord_rd_error),
    .line_weight         (line_q[4:0]),
    .line_hom            (hom_q),
    .line_h_active       (h_active_q),
    .column_point_valid  (column_valid),
    .column_point_value  (column_value),
    .column_point_error  (column_error),
    .column_point_tag    (column_tag),
    .column_point_first  (column_first)
  );

  // ---------------------------------------------------------------------------
  // Short divide and tiles
  // ---------------------------------------------------------------------------
  logic       tile_valid;
  logic       tile_inside;
  tile_span_t tile_span;
  point_tag_t tile_tag;
  logic       tile_first;

  vgm_coord_trace_point u_point (
    .clk        (clk),
    .rst_n      (rst_n),
    .point_valid(column_valid),
    .point_u    (column_value[0]),
    .point_v    (column_value[1]),
    .point_w    (column_value[2]),
    .point_w_min(w_min_q),
    .point_error(column_error),
    .tile_valid (tile_valid),
    .tile_inside(tile_inside),
    .tile_span  (tile_span)
  );

  vgm_coord_delay #(
    .WIDTH($bits(point_tag_t) + 1),
    .DEPTH(TPOINT_LAT)
  ) u_delay_point (
    .clk      (clk),
    .delay_en (1'b1),
    .delay_in ({column_first, column_tag}),
    .delay_out({tile_first, tile_tag})
  );

  // ---------------------------------------------------------------------------
  // Segments and output queue
  // ---------------------------------------------------------------------------
  // The queue's push ready is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_coord_trace_segment #(
    .OUT_DEPTH(OUT_DEPTH)
  ) u_segment (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .tile_valid             (tile_valid),
    .tile_inside            (tile_inside),
    .tile_span              (tile_span),
    .tile_tag               (tile_tag),
    .tile_first             (tile_first),
    .line_tag               (tag_q),
    .line_flip              (flip_q),
    .line_restart           (restart_q),
    .line_number            (line_q),
    .line_border            (border_q),
    .line_tiles_x_max       (tiles_x_max_q),
    .line_tiles_y_max       (tiles_y_max_q),
    .segment_push           (push),
    .segment_push_ready     (out_push_ready),
    .segment_count          (out_count),
    .coord_cache_trace_valid(coord_cache_trace_valid),
    .cache_coord_trace_ready(cache_coord_trace_ready),
    .coord_cache_trace      (coord_cache_trace)
  );

endmodule
