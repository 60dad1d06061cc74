// =============================================================================
// vgm_packer.sv : chunk framing onto the panel AXI4-Stream
// =============================================================================
module vgm_packer
  import vgm_pkg::*;
(
  // The bound checker samples rst_n in disable iff, which Verilator counts as
  // a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                         clk,
  input  logic                                         rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                         lb_pack_line_valid,
  input  line_cmd_t                                    lb_pack_line,
  output logic                                         pack_lb_room,
  input  logic      [ NUM_SLICES-1:0]                  enc_pack_chunk_avail,
  output logic      [ NUM_SLICES-1:0]                  pack_enc_rd_en,
  input  logic      [ NUM_SLICES-1:0][AXIS_DATA_W-1:0] enc_pack_rd_data,
  output logic      [ NUM_SLICES-1:0]                  pack_enc_chunk_pop,
  output logic                                         m_axis_tvalid,
  input  logic                                         m_axis_tready,
  output logic      [AXIS_DATA_W-1:0]                  m_axis_tdata,
  output logic      [AXIS_KEEP_W-1:0]                  m_axis_tkeep,
  output logic                                         m_axis_tlast,
  output logic      [AXIS_USER_W-1:0]                  m_axis_tuser,
  output logic                                         pack_regs_frame_done,
  output logic                                         pack_regs_frame_dropped,
  output logic      [           31:0]                  pack_regs_frame_crc
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned RUN_DEPTH = 8;
  localparam int unsigned RUN_INDEX_W = $clog2(RUN_DEPTH);
  localparam int unsigned RUN_COUNT_W = $clog2(RUN_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned SLICE_W = $clog2(NUM_SLICES);
  localparam int unsigned KEEP_COUNT_W = $clog2(AXIS_KEEP_W);
  localparam logic [7:0] COPY_HEADER = 8'h80;

  typedef struct packed {
    logic [AXIS_DATA_W-1:0] data;
    logic [AXIS_KEEP_W-1:0] keep;
    logic                   last;
    chunk_user_t            user;
    logic                   frame_end;
  } beat_t;

  localparam int unsigned BEAT_BITS = $bits(beat_t);

  // ---------------------------------------------------------------------------
  // Run queue
  // ---------------------------------------------------------------------------
  // Consecutive lines of one frame with the same copy-above flag share an
  // entry, so a stalled stream adds about one entry per frame. A line that
  // finds no entry and no run to join overflows and drops its frame.
  typedef struct packed {
    logic [LINE_W-1:0]      line;         // next line to send
    logic [LINE_W-1:0]      end_line;     // last line of the run
    logic                   first_line;   // next line is line 0 of the frame
    logic                   last_line;    // run ends with the frame's last line
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic                   copy_above;
    logic                   bpp10;
    logic [EPOCH_TAG_W-1:0] epoch;
    logic [LINE_W-1:0]      slice_width;
    logic                   discard;      // frame dropped, drain without output
  } run_t;

  logic [  RUN_DEPTH-1:0] run_valid_q;
  run_t [  RUN_DEPTH-1:0] run_q;
  logic [RUN_INDEX_W-1:0] run_head_q;
  logic [RUN_INDEX_W-1:0] run_tail_q;  // next free entry
  logic [RUN_COUNT_W-1:0] run_count_q;
  logic [  RUN_DEPTH-1:0] run_tail_frame_q;  // entry holds the tail's frame
  logic                   drop_q;  // dropping the rest of a frame

  logic [RUN_INDEX_W-1:0] run_last;
  // A join reads only the tail's end line and flags.
  /* verilator lint_off UNUSEDSIGNAL */
  run_t                   run_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  run_t                   run_head;
  run_t                   in_run;
  logic                   in_valid;
  logic                   in_join;
  logic                   in_full;
  logic                   in_drop;
  logic                   in_overflow;
  logic                   in_push;
  logic                   head_skip;
  logic                   head_take;
  logic                   head_pop;
  logic [  RUN_DEPTH-1:0] overflow_mark;

  assign run_last = run_tail_q - 1'b1;
  assign run_tail = run_q[run_last];
  assign run_head = run_q[run_head_q];
  assign in_full  = (run_count_q == RUN_COUNT_W'(RUN_DEPTH));

  always_comb begin
    in_run             = '0;
    in_run.line        = lb_pack_line.line;
    in_run.end_line    = lb_pack_line.line;
    in_run.first_line  = lb_pack_line.first_line;
    in_run.last_line   = lb_pack_line.last_line;
    in_run.frame_tag   = lb_pack_line.frame_tag;
    in_run.copy_above  = lb_pack_line.copy_above;
    in_run.bpp10       = lb_pack_line.bpp10;
    in_run.epoch       = lb_pack_line.epoch;
    in_run.slice_width = lb_pack_line.slice_width;
    in_run.discard     = drop_q && !lb_pack_line.first_line;
  end

  // A line joins the tail run when it is the next line of the same frame with
  // the same flags. The tail may be the head being sent, whose end line the
  // join moves.
  assign in_valid = lb_pack_line_valid;
  assign in_join = in_valid && (run_count_q != '0) && run_valid_q[run_last] &&
                   !in_run.first_line && !run_tail.last_line &&
                   (in_run.line == run_tail.end_line + 1'b1) &&
                   (in_run.frame_tag == run_tail.frame_tag) &&
                   (in_run.copy_above == run_tail.copy_above) &&
                   (in_run.bpp10 == run_tail.bpp10) &&
                   (in_run.epoch == run_tail.epoch) &&
                   (in_run.slice_width == run_tail.slice_width) &&
                   (in_run.discard == run_tail.discard);

  // Copy-above lines of a dropped frame need no drain and are let go at once.
  // Coded lines always find room, because the line buffer codes a line only
  // while an entry is free.
  assign in_drop = in_valid && in_run.discard && in_run.copy_above;
  assign in_overflow = in_valid && !in_drop && !in_join && in_full;
  assign in_push = in_valid && !in_drop && !in_join && !in_full;

  // The overflowing frame's runs already queued sit at the tail and are
  // drained without output, so the frame is dropped whole unless it has begun.
  always_comb begin
    for (int i = 0; i < RUN_DEPTH; i++) begin
      overflow_mark[i] = in_overflow && !in_run.first_line && run_valid_q[i] &&
                         run_tail_frame_q[i] && (run_q[i].frame_tag == in_run.frame_tag);
    end
  end

  // Head side: a dropped copy-above run leaves at once, any other run gives
  // one line to the command register at a time.
  logic cmd_load;

  assign head_skip = (run_count_q != '0) && run_head.discard && run_head.copy_above;
  assign head_take = cmd_load;
  assign head_pop  = head_skip ||
                     (head_take && (run_head.line == run_head.end_line) &&
                      !(in_join && (run_last == run_head_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q      <= '0;
      run_head_q       <= '0;
      run_tail_q       <= '0;
      run_count_q      <= '0;
      run_tail_frame_q <= '0;
      drop_q           <= 1'b0;
    end else begin
      if (in_push) begin
        run_valid_q[run_tail_q] <= 1'b1;
        run_tail_q              <= run_tail_q + 1'b1;
        if ((run_count_q == '0) || in_run.first_line ||
            (in_run.frame_tag != run_tail.frame_tag)) begin
          run_tail_frame_q <= RUN_DEPTH'(1) << run_tail_q;
        end else begin
          run_tail_frame_q[run_tail_q] <= 1'b1;
        end
      end
      if (head_pop) begin
        run_valid_q[run_head_q] <= 1'b0;
        run_head_q              <= run_head_q + 1'b1;
      end
      if (in_push != head_pop) begin
        run_count_q <= in_push ? run_count_q + 1'b1 : run_count_q - 1'b1;
      end

      // A frame is dropped from its overflow to the next frame's first line.
      if (in_valid && in_run.first_line) begin
        drop_q <= in_overflow;
      end else if (in_overflow) begin
        drop_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RUN_DEPTH; i++) begin
      if (in_push && (run_tail_q == RUN_INDEX_W'(i))) begin
        run_q[i] <= in_run;
      end else begin
        if (in_join && (run_last == RUN_INDEX_W'(i))) begin
          run_q[i].end_line  <= in_run.line;
          run_q[i].last_line <= in_run.last_line;
        end
        if (head_take && (run_head_q == RUN_INDEX_W'(i))) begin
          run_q[i].line       <= run_q[i].line + 1'b1;
          run_q[i].first_line <= 1'b0;
        end
        if (overflow_mark[i]) begin
          run_q[i].discard <= 1'b1;
        end
      end
    end
  end

  // One pulse per dropped frame
  logic frame_dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_dropped_q <= 1'b0;
    end else begin
      frame_dropped_q <= in_overflow && (!drop_q || in_run.first_line);
    end
  end

  assign pack_regs_frame_dropped = frame_dropped_q;
  assign pack_lb_room            = !in_full;

  // Command taken from the head run
  line_cmd_t cmd_fifo_data;
  logic      cmd_fifo_valid;
  logic      cmd_discard;

  always_comb begin
    cmd_fifo_data             = '0;
    cmd_fifo_data.line        = run_head.line;
    cmd_fifo_data.first_line  = run_head.first_line;
    cmd_fifo_data.last_line   = run_head.last_line && (run_head.line == run_head.end_line);
    cmd_fifo_data.frame_tag   = run_head.frame_tag;
    cmd_fifo_data.copy_above  = run_head.copy_above;
    cmd_fifo_data.bpp10       = run_head.bpp10;
    cmd_fifo_data.epoch       = run_head.epoch;
    cmd_fifo_data.slice_width = run_head.slice_width;
  end

  assign cmd_fifo_valid = (run_count_q != '0) && !head_skip;
  assign cmd_discard    = run_head.discard;

  // Chunk size of the next command
  logic [      LINE_W-1:0] next_bytes;
  logic [      BEAT_W-1:0] next_beats;
  logic [KEEP_COUNT_W-1:0] next_tail;

  always_comb begin
    next_bytes = cmd_fifo_data.slice_width;
    if (cmd_fifo_data.bpp10) begin
      next_bytes = cmd_fifo_data.slice_width + (cmd_fifo_data.slice_width >> 2);
    end
    next_beats = BEAT_W'((next_bytes + LINE_W'(AXIS_KEEP_W - 1)) >> KEEP_COUNT_W);
    next_tail  = next_bytes[KEEP_COUNT_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Beat issue
  // ---------------------------------------------------------------------------
  logic                         cmd_valid_q;
  // Slice width and frame parity are used only when the command is loaded.
  /* verilator lint_off UNUSEDSIGNAL */
  line_cmd_t                    cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      BEAT_W-1:0] cmd_beats_q;
  logic      [KEEP_COUNT_W-1:0] cmd_tail_q;
  logic      [     SLICE_W-1:0] slice_q;
  logic      [      BEAT_W-1:0] beat_q;

  logic                         out_push_valid;
  logic      [ OUT_COUNT_W-1:0] out_count;
  logic                         stage_valid_q;

  logic                         issue_room;
  logic                         issue_fire;
  logic                         issue_last_beat;
  logic                         issue_line_done;
  logic                         cmd_discard_q;

  // A beat issues only if the output queue can take it one cycle later. Beats
  // of a dropped frame are read from the encoders and go nowhere.
  assign issue_room = (OUT_COUNT_W'(stage_valid_q) + out_count) < OUT_COUNT_W'(OUT_DEPTH);
  assign issue_fire = cmd_valid_q && (issue_room || cmd_discard_q) &&
                      (cmd_q.copy_above || enc_pack_chunk_avail[slice_q]);

  assign issue_last_beat = (beat_q == cmd_beats_q - 1'b1);
  assign issue_line_done = issue_fire && issue_last_beat && (slice_q == SLICE_W'(NUM_SLICES - 1));
  assign cmd_load = cmd_fifo_valid && (!cmd_valid_q || issue_line_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      slice_q     <= '0;
      beat_q      <= '0;
    end else begin
      if (cmd_load) begin
        cmd_valid_q <= 1'b1;
      end else if (issue_line_done) begin
        cmd_valid_q <= 1'b0;
      end
      if (issue_fire) begin
        if (issue_last_beat) begin
          beat_q  <= '0;
          slice_q <= slice_q + 1'b1;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) begin
      cmd_q         <= cmd_fifo_data;
      cmd_discard_q <= cmd_discard;
      cmd_beats_q   <= next_beats;
      cmd_tail_q    <= next_tail;
    end
  end

  always_comb begin
    pack_enc_rd_en = '0;
    pack_enc_rd_en[slice_q] = issue_fire && !cmd_q.copy_above;
  end

  // ---------------------------------------------------------------------------
  // Data stage, encoder word arrives here
  // ---------------------------------------------------------------------------
  logic                          stage_copy_q;
  logic                          stage_first_q;
  logic                          stage_last_q;
  logic        [    SLICE_W-1:0] stage_slice_q;
  logic        [AXIS_KEEP_W-1:0] stage_keep_q;
  chunk_user_t                   stage_user_q;
  logic                          stage_frame_end_q;
  logic                          stage_discard_q;

  logic        [AXIS_KEEP_W-1:0] issue_keep;
  chunk_user_t                   issue_user;

  always_comb begin
    issue_keep = '1;
    if (issue_last_beat && (cmd_tail_q != '0)) begin
      issue_keep = AXIS_KEEP_W'((1 << cmd_tail_q) - 1);
    end
    issue_user                = '0;
    issue_user.start_of_frame = cmd_q.first_line && (slice_q == '0);
    issue_user.start_of_line  = (slice_q == '0);
    issue_user.slice          = slice_q;
    issue_user.copy_above     = cmd_q.copy_above;
    issue_user.bpp10          = cmd_q.bpp10;
    issue_user.epoch          = cmd_q.epoch;
    issue_user.line           = cmd_q.line;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= issue_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      stage_copy_q      <= cmd_q.copy_above;
      stage_first_q     <= (beat_q == '0);
      stage_last_q      <= issue_last_beat;
      stage_slice_q     <= slice_q;
      stage_keep_q      <= issue_keep;
      stage_user_q      <= (beat_q == '0) ? issue_user : '0;
      stage_frame_end_q <= cmd_q.last_line && issue_line_done;
      stage_discard_q   <= cmd_discard_q;
    end
  end

  // The chunk leaves the encoder once its last word has been read.
  always_comb begin
    pack_enc_chunk_pop = '0;
    pack_enc_chunk_pop[stage_slice_q] = stage_valid_q && stage_last_q && !stage_copy_q;
  end

  beat_t stage_beat;

  always_comb begin
    stage_beat.data = enc_pack_rd_data[stage_slice_q];
    if (stage_copy_q) begin
      stage_beat.data = stage_first_q ? AXIS_DATA_W'(COPY_HEADER) : '0;
    end
    for (int b = 0; b < AXIS_KEEP_W; b++) begin
      if (!stage_keep_q[b]) begin
        stage_beat.data[8*b+:8] = '0;
      end
    end
    stage_beat.keep      = stage_keep_q;
    stage_beat.last      = stage_last_q;
    stage_beat.user      = stage_user_q;
    stage_beat.frame_end = stage_frame_end_q;
  end

  assign out_push_valid = stage_valid_q && !stage_discard_q;

  // ---------------------------------------------------------------------------
  // Output queue and stream register
  // ---------------------------------------------------------------------------
  // Overflow of the output queue is checked by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  out_pop_valid;
  logic                  out_pop_ready;
  logic  [BEAT_BITS-1:0] out_pop_data;
  beat_t                 out_head;

  vgm_fifo #(
    .WIDTH(BEAT_BITS),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(out_push_valid),
    .push_ready(out_push_ready),
    .push_data (stage_beat),
    .pop_valid (out_pop_valid),
    .pop_ready (out_pop_ready),
    .pop_data  (out_pop_data),
    .fifo_count(out_count)
  );

  assign out_head = beat_t'(out_pop_data);

  logic                          tvalid_q;
  logic        [AXIS_DATA_W-1:0] tdata_q;
  logic        [AXIS_KEEP_W-1:0] tkeep_q;
  logic                          tlast_q;
  chunk_user_t                   tuser_q;
  logic                          tframe_end_q;
  logic                          frame_done_q;
  logic                          stream_load;
  logic                          stream_fire;

  // ---------------------------------------------------------------------------
  // Frame CRC-32, reflected, over every valid byte
  // ---------------------------------------------------------------------------
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;

  logic [31:0] crc_q;
  logic [31:0] crc_seed;
  logic [31:0] crc_next;

  function automatic logic [31:0] crc_beat(input logic [31:0] crc_in,
                                           input logic [AXIS_DATA_W-1:0] data,
                                           input logic [AXIS_KEEP_W-1:0] keep);
    logic [31:0] crc;
    crc = crc_in;
    for (int lane = 0; lane < AXIS_KEEP_W; lane++) begin
      if (keep[lane]) begin
        crc = crc ^ {24'b0, data[8*lane+:8]};
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? ((crc >> 1) ^ CRC_POLY) : (crc >> 1);
        end
      end
    end
    return crc;
  endfunction

  assign crc_seed = tuser_q.start_of_frame ? '1 : crc_q;
  assign crc_next = crc_beat(crc_seed, tdata_q, tkeep_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '1;
    end else if (stream_fire) begin
      crc_q <= crc_next;
    end
  end

  // Valid with pack_regs_frame_done, which follows the frame's last beat. The
  // register block latches it, so no copy is held here.
  assign pack_regs_frame_crc = ~crc_q;

  assign stream_fire = tvalid_q && m_axis_tready;
  assign stream_load = out_pop_valid && (!tvalid_q || m_axis_tready);
  assign out_pop_ready = stream_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q     <= 1'b0;
      frame_done_q <= 1'b0;
    end else begin
      if (stream_load) begin
        tvalid_q <= 1'b1;
      end else if (m_axis_tready) begin
        tvalid_q <= 1'b0;
      end
      frame_done_q <= stream_fire && tframe_end_q;
    end
  end

  // Stream sideband, known from reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tkeep_q <= '0;
      tlast_q <= 1'b0;
      tuser_q <= '0;
    end else if (stream_load) begin
      tkeep_q <= out_head.keep;
      tlast_q <= out_head.last;
      tuser_q <= out_head.user;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_load) begin
      tdata_q      <= out_head.data;
      tframe_end_q <= out_head.frame_end;
    end
  end

  assign m_axis_tvalid        = tvalid_q;
  assign m_axis_tdata         = tdata_q;
  assign m_axis_tkeep         = tkeep_q;
  assign m_axis_tlast         = tlast_q;
  assign m_axis_tuser         = AXIS_USER_W'(tuser_q);
  assign pack_regs_frame_done = frame_done_q;

endmodule
