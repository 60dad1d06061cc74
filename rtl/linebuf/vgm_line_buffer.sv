// =============================================================================
// vgm_line_buffer.sv : double-buffered line store and slice distributor
// =============================================================================
module vgm_line_buffer
  import vgm_pkg::*;
(
  // The bound checker samples rst_n in disable iff, which Verilator counts as
  // a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                      clk,
  input  logic                                      rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                      filter_lb_valid,
  output logic                                      lb_filter_ready,
  input  pixel_pair_t                               filter_lb_pair,
  input  logic         [            1:0]            filter_lb_poison,
  input  logic                                      timing_lb_slot_valid,
  input  encode_slot_t                              timing_lb_slot,
  input  logic                                      timing_lb_vblank,
  input  logic         [FRAME_TAG_W-1:0]            timing_lb_vblank_tag,
  output logic                                      lb_coord_abort,
  output logic         [     LINE_W-1:0]            lb_coord_abort_line,
  input  logic         [ NUM_SLICES-1:0]            enc_lb_room,
  input  logic                                      pack_lb_room,
  output logic                                      lb_enc_line_valid,
  output line_cmd_t                                 lb_enc_line,
  output logic         [ NUM_SLICES-1:0]            lb_enc_pix_valid,
  output logic         [ NUM_SLICES-1:0][RGB_W-1:0] lb_enc_pix,
  output logic                                      lb_pack_line_valid,
  output line_cmd_t                                 lb_pack_line,
  output logic                                      lb_regs_miss,
  output logic         [     LINE_W-1:0]            lb_regs_poisoned
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_HALVES = 2;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_SEL_W = $clog2(NUM_BANKS);
  localparam int unsigned MAX_PAIRS = 1080;  // h_active 2160
  localparam int unsigned PAIR_W = 2 * RGB_W;
  localparam int unsigned PAIR_INDEX_W = $clog2(MAX_PAIRS + 1);
  localparam int unsigned BANK_DEPTH = MAX_PAIRS / NUM_BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned SLICE_W = $clog2(NUM_SLICES);
  localparam int unsigned GROUP_W = PAIR_INDEX_W - 2;

  // ---------------------------------------------------------------------------
  // Half state
  // ---------------------------------------------------------------------------
  logic      [ NUM_HALVES-1:0]                   half_open_q;
  logic      [ NUM_HALVES-1:0][      LINE_W-1:0] half_line_q;
  logic      [ NUM_HALVES-1:0][ FRAME_TAG_W-1:0] half_tag_q;
  logic      [ NUM_HALVES-1:0][PAIR_INDEX_W-1:0] half_count_q;
  logic      [ NUM_HALVES-1:0][      LINE_W-1:0] half_poison_q;
  // The epoch of each half is compared with the slot by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ NUM_HALVES-1:0][ EPOCH_TAG_W-1:0] half_epoch_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Last slotted line and the frame expected next, for discarding late pairs
  logic                                          frame_known_q;
  logic      [     LINE_W-1:0]                   slot_line_q;
  logic      [FRAME_TAG_W-1:0]                   slot_tag_q;
  logic      [FRAME_TAG_W-1:0]                   next_tag_q;

  // ---------------------------------------------------------------------------
  // Pair intake
  // ---------------------------------------------------------------------------
  // Pairs are placed by x, so last_in_line and the odd x bit are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  pair_tag_t                                     in_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          in_half;
  logic                                          in_match;
  logic                                          in_wait;
  logic                                          in_stale;
  logic                                          in_fire;
  logic                                          in_write;

  assign in_tag = filter_lb_pair.tag;
  assign in_half = in_tag.line[0];

  assign in_match = half_open_q[in_half] &&
                    (half_line_q[in_half] == in_tag.line) &&
                    (half_tag_q[in_half] == in_tag.frame_tag);

  // A pair waits only for a later line of the slotted frame or for the next
  // frame. Every other pair, of a slotted line or of an older frame, is
  // discarded, so a pair delayed past the next frame's first slot never
  // stalls the warp path.
  assign in_wait = ((in_tag.frame_tag == slot_tag_q) && (in_tag.line > slot_line_q)) ||
                   (in_tag.frame_tag == next_tag_q);
  assign in_stale = frame_known_q && !in_match && !in_wait;

  // Writes pause in slot and blanking cycles, so the half state has one updater.
  assign lb_filter_ready = !timing_lb_slot_valid && !timing_lb_vblank && (in_match || in_stale);
  assign in_fire = filter_lb_valid && lb_filter_ready;
  assign in_write = in_fire && in_match;

  // Write stage
  logic                    wr_valid_q;
  logic                    wr_half_q;
  logic [PAIR_INDEX_W-1:0] wr_index_q;
  logic [      PAIR_W-1:0] wr_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= in_write;
    end
  end

  always_ff @(posedge clk) begin
    if (in_write) begin
      wr_half_q  <= in_half;
      wr_index_q <= in_tag.x[PAIR_INDEX_W:1];
      wr_data_q  <= filter_lb_pair.rgb;
    end
  end

  // ---------------------------------------------------------------------------
  // Encode slot decision
  // ---------------------------------------------------------------------------
  logic                    slot_half;
  logic                    slot_next_half;
  logic [      LINE_W-1:0] slot_next_line;
  logic [PAIR_INDEX_W-1:0] slot_pairs;
  logic                    slot_complete;
  logic                    slot_coded;
  logic                    slot_next_kept;

  assign slot_half = timing_lb_slot.line[0];
  assign slot_next_half = !slot_half;
  assign slot_next_line = timing_lb_slot.line + 1'b1;
  assign slot_pairs = PAIR_INDEX_W'(timing_lb_slot.h_active >> 1);

  assign slot_complete = half_open_q[slot_half] &&
                         (half_line_q[slot_half] == timing_lb_slot.line) &&
                         (half_tag_q[slot_half] == timing_lb_slot.frame_tag) &&
                         (half_count_q[slot_half] == slot_pairs);

  // The packer must have a run free for a coded line, because its chunks
  // would otherwise be stranded in the encoders.
  assign slot_coded = slot_complete && (&enc_lb_room) && pack_lb_room;

  // Line 1 may already be open from blanking and keeps its pairs.
  assign slot_next_kept = half_open_q[slot_next_half] &&
                          (half_line_q[slot_next_half] == slot_next_line) &&
                          (half_tag_q[slot_next_half] == timing_lb_slot.frame_tag);

  // ---------------------------------------------------------------------------
  // Half and frame state updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_open_q   <= '0;
      half_line_q   <= '0;
      half_tag_q    <= '0;
      half_count_q  <= '0;
      half_poison_q <= '0;
      half_epoch_q  <= '0;
      frame_known_q <= 1'b0;
      slot_line_q   <= '0;
      slot_tag_q    <= '0;
      next_tag_q    <= '0;
    end else begin
      if (timing_lb_vblank) begin
        for (int h = 0; h < NUM_HALVES; h++) begin
          half_open_q[h]  <= 1'b1;
          half_line_q[h]  <= LINE_W'(h);
          half_tag_q[h]    <= timing_lb_vblank_tag;
          half_count_q[h]  <= '0;
          half_poison_q[h] <= '0;
        end
      end else if (timing_lb_slot_valid) begin
        half_open_q[slot_half] <= 1'b0;
        if (!timing_lb_slot.last_line && !slot_next_kept) begin
          half_open_q[slot_next_half]  <= 1'b1;
          half_line_q[slot_next_half]  <= slot_next_line;
          half_tag_q[slot_next_half]    <= timing_lb_slot.frame_tag;
          half_count_q[slot_next_half]  <= '0;
          half_poison_q[slot_next_half] <= '0;
        end
      end else if (in_write) begin
        half_count_q[in_half] <= half_count_q[in_half] + 1'b1;
        half_poison_q[in_half] <= half_poison_q[in_half] + LINE_W'(filter_lb_poison[0]) +
                                  LINE_W'(filter_lb_poison[1]);
        half_epoch_q[in_half] <= in_tag.epoch;
      end

      // Blanking follows the last slot of a frame, so every line of the
      // slotted frame is then stale, and its tag names the next frame even
      // after a stop, where the tag skips one.
      if (timing_lb_vblank) begin
        frame_known_q <= 1'b1;
        next_tag_q    <= timing_lb_vblank_tag;
      end else if (timing_lb_slot_valid) begin
        frame_known_q <= 1'b1;
        slot_line_q   <= timing_lb_slot.line;
        slot_tag_q    <= timing_lb_slot.frame_tag;
        next_tag_q    <= timing_lb_slot.frame_tag + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line commands, abort and miss
  // ---------------------------------------------------------------------------
  logic                   line_valid_q;
  line_cmd_t              line_cmd_q;
  logic                   abort_q;
  logic                   miss_q;
  logic      [LINE_W-1:0] poisoned_q;
  line_cmd_t              slot_cmd;

  always_comb begin
    slot_cmd             = '0;
    slot_cmd.line        = timing_lb_slot.line;
    slot_cmd.first_line  = timing_lb_slot.first_line;
    slot_cmd.last_line   = timing_lb_slot.last_line;
    slot_cmd.frame_tag   = timing_lb_slot.frame_tag;
    slot_cmd.copy_above  = !slot_coded;
    slot_cmd.bpp10       = timing_lb_slot.bpp10;
    slot_cmd.epoch       = timing_lb_slot.epoch;
    slot_cmd.slice_width = timing_lb_slot.h_active >> 2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
      abort_q      <= 1'b0;
      miss_q       <= 1'b0;
      poisoned_q   <= '0;
    end else begin
      line_valid_q <= timing_lb_slot_valid;
      abort_q      <= timing_lb_slot_valid && !slot_coded;
      miss_q       <= timing_lb_slot_valid && !slot_coded;
      poisoned_q   <= (timing_lb_slot_valid && slot_coded) ? half_poison_q[slot_half] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (timing_lb_slot_valid) begin
      line_cmd_q <= slot_cmd;
    end
  end

  assign lb_enc_line_valid   = line_valid_q;
  assign lb_enc_line         = line_cmd_q;
  assign lb_pack_line_valid  = line_valid_q;
  assign lb_pack_line        = line_cmd_q;
  assign lb_coord_abort      = abort_q;
  assign lb_coord_abort_line = line_cmd_q.line;
  assign lb_regs_miss        = miss_q;
  assign lb_regs_poisoned    = poisoned_q;

  // ---------------------------------------------------------------------------
  // Slice read schedule
  // ---------------------------------------------------------------------------
  // One pair is read per cycle, slice 0 to 3 in turn, so every slice gets a
  // pair (two pixels) every four cycles from one port per half.
  logic                                      stream_active_q;
  logic                                      stream_half_q;
  logic [     SLICE_W-1:0]                   stream_slice_q;
  logic [     GROUP_W-1:0]                   stream_group_q;
  logic [     GROUP_W-1:0]                   stream_last_group_q;
  logic [  NUM_SLICES-1:0][PAIR_INDEX_W-1:0] stream_base_q;

  logic [     GROUP_W-1:0]                   slot_slice_pairs;
  logic                                      stream_done;
  logic [PAIR_INDEX_W-1:0]                   rd_index;

  assign slot_slice_pairs = GROUP_W'(timing_lb_slot.h_active >> 3);
  assign stream_done      = (stream_slice_q == SLICE_W'(NUM_SLICES - 1)) &&
                            (stream_group_q == stream_last_group_q);
  assign rd_index = stream_base_q[stream_slice_q] + PAIR_INDEX_W'(stream_group_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q <= 1'b0;
      stream_slice_q  <= '0;
      stream_group_q  <= '0;
    end else begin
      if (timing_lb_slot_valid && slot_coded) begin
        stream_active_q <= 1'b1;
        stream_slice_q  <= '0;
        stream_group_q  <= '0;
      end else if (stream_active_q) begin
        stream_slice_q <= stream_slice_q + 1'b1;
        if (stream_slice_q == SLICE_W'(NUM_SLICES - 1)) begin
          stream_group_q <= stream_group_q + 1'b1;
        end
        if (stream_done) begin
          stream_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (timing_lb_slot_valid && slot_coded) begin
      stream_half_q <= slot_half;
      stream_last_group_q <= slot_slice_pairs - 1'b1;
      stream_base_q[0] <= '0;
      stream_base_q[1] <= PAIR_INDEX_W'(slot_slice_pairs);
      stream_base_q[2] <= PAIR_INDEX_W'(slot_slice_pairs) << 1;
      stream_base_q[3] <= PAIR_INDEX_W'(slot_slice_pairs) + (PAIR_INDEX_W'(slot_slice_pairs) << 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Line store, four banks per half interleaved by pair index
  // ---------------------------------------------------------------------------
  logic [NUM_HALVES-1:0][NUM_BANKS-1:0]             bank_we;
  logic [NUM_HALVES-1:0][NUM_BANKS-1:0]             bank_re;
  logic [NUM_HALVES-1:0][NUM_BANKS-1:0][PAIR_W-1:0] bank_rdata;

  for (genvar h = 0; h < NUM_HALVES; h++) begin : g_half
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      logic                   ram_en;
      logic [BANK_ADDR_W-1:0] ram_addr;

      assign bank_we[h][b] = wr_valid_q && (wr_half_q == 1'(h)) &&
                             (wr_index_q[BANK_SEL_W-1:0] == BANK_SEL_W'(b));
      assign bank_re[h][b] = stream_active_q && (stream_half_q == 1'(h)) &&
                             (rd_index[BANK_SEL_W-1:0] == BANK_SEL_W'(b));
      assign ram_en = bank_we[h][b] || bank_re[h][b];
      assign ram_addr      = bank_we[h][b] ? BANK_ADDR_W'(wr_index_q >> BANK_SEL_W)
                                           : BANK_ADDR_W'(rd_index >> BANK_SEL_W);

      vgm_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(PAIR_W)
      ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ram_en   (ram_en),
        .ram_we   (bank_we[h][b]),
        .ram_addr (ram_addr),
        .ram_wdata(wr_data_q),
        .ram_rdata(bank_rdata[h][b])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Slice pixel output
  // ---------------------------------------------------------------------------
  logic                              rd_valid_q;
  logic [   SLICE_W-1:0]             rd_slice_q;
  logic [BANK_SEL_W-1:0]             rd_bank_q;
  logic [    PAIR_W-1:0]             rd_pair;
  logic [NUM_SLICES-2:0][PAIR_W-1:0] stage_pair_q;
  logic [NUM_SLICES-1:0][ RGB_W-1:0] upper_pix_q;
  logic [NUM_SLICES-1:0][ RGB_W-1:0] pix_q;
  logic                              pix_valid_q;
  logic [           1:0]             group_delay_q;
  logic                              group_load;
  logic                              upper_emit;

  assign rd_pair    = bank_rdata[stream_half_q][rd_bank_q];
  assign group_load = rd_valid_q && (rd_slice_q == SLICE_W'(NUM_SLICES - 1));
  assign upper_emit = group_delay_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q    <= 1'b0;
      pix_valid_q   <= 1'b0;
      group_delay_q <= '0;
    end else begin
      rd_valid_q    <= stream_active_q;
      pix_valid_q   <= group_load || upper_emit;
      group_delay_q <= {group_delay_q[0], group_load};
    end
  end

  always_ff @(posedge clk) begin
    if (stream_active_q) begin
      rd_slice_q <= stream_slice_q;
      rd_bank_q  <= rd_index[BANK_SEL_W-1:0];
    end
    if (rd_valid_q && !group_load) begin
      stage_pair_q[rd_slice_q] <= rd_pair;
    end
    if (group_load) begin
      for (int s = 0; s < NUM_SLICES - 1; s++) begin
        pix_q[s]       <= stage_pair_q[s][RGB_W-1:0];
        upper_pix_q[s] <= stage_pair_q[s][PAIR_W-1:RGB_W];
      end
      pix_q[NUM_SLICES-1]       <= rd_pair[RGB_W-1:0];
      upper_pix_q[NUM_SLICES-1] <= rd_pair[PAIR_W-1:RGB_W];
    end else if (upper_emit) begin
      pix_q <= upper_pix_q;
    end
  end

  assign lb_enc_pix_valid = {NUM_SLICES{pix_valid_q}};
  assign lb_enc_pix       = pix_q;

endmodule
