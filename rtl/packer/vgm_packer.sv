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
  output logic      [           31:0]                  pack_regs_frame_crc
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned CMD_W = $bits(line_cmd_t);
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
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
  // Line command queue
  // ---------------------------------------------------------------------------
  logic                        cmd_fifo_valid;
  logic                        cmd_fifo_ready;
  line_cmd_t                   cmd_fifo_data;
  // Overflow of the command queue is checked by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [CMD_COUNT_W-1:0] cmd_fifo_count;
  logic                        cmd_push_ready;
  logic                        out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_fifo #(
    .WIDTH(CMD_W),
    .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(lb_pack_line_valid),
    .push_ready(cmd_push_ready),
    .push_data (lb_pack_line),
    .pop_valid (cmd_fifo_valid),
    .pop_ready (cmd_fifo_ready),
    .pop_data  (cmd_fifo_data),
    .fifo_count(cmd_fifo_count)
  );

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
  logic                         cmd_load;

  // A beat issues only if the output queue can take it one cycle later.
  assign issue_room = (OUT_COUNT_W'(stage_valid_q) + out_count) < OUT_COUNT_W'(OUT_DEPTH);
  assign issue_fire = cmd_valid_q && issue_room &&
                      (cmd_q.copy_above || enc_pack_chunk_avail[slice_q]);

  assign issue_last_beat = (beat_q == cmd_beats_q - 1'b1);
  assign issue_line_done = issue_fire && issue_last_beat && (slice_q == SLICE_W'(NUM_SLICES - 1));
  assign cmd_load = cmd_fifo_valid && (!cmd_valid_q || issue_line_done);
  assign cmd_fifo_ready = cmd_load;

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
      cmd_q       <= cmd_fifo_data;
      cmd_beats_q <= next_beats;
      cmd_tail_q  <= next_tail;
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

  assign out_push_valid = stage_valid_q;

  // ---------------------------------------------------------------------------
  // Output queue and stream register
  // ---------------------------------------------------------------------------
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

  always_ff @(posedge clk) begin
    if (stream_load) begin
      tdata_q      <= out_head.data;
      tkeep_q      <= out_head.keep;
      tlast_q      <= out_head.last;
      tuser_q      <= out_head.user;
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
