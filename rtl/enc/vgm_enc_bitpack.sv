// =============================================================================
// vgm_enc_bitpack.sv : variable-length field packer into chunk words
// =============================================================================
module vgm_enc_bitpack
  import vgm_pkg::*;
  import vgm_enc_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   vlc_bitpack_valid,
  input  logic                   vlc_bitpack_first,
  input  logic [ RATE_PTR_W-1:0] vlc_bitpack_chunk_words,
  input  logic [    FIELD_W-1:0] vlc_bitpack_bits,
  input  logic [FIELD_LEN_W-1:0] vlc_bitpack_len,
  input  logic                   vlc_bitpack_last,
  output logic                   bitpack_rate_we_s6,
  output logic [AXIS_DATA_W-1:0] bitpack_rate_wdata_s6,
  output logic                   bitpack_rate_chunk_done,
  output logic [ RATE_PTR_W-1:0] bitpack_rate_chunk_words
);

  localparam int unsigned FILL_W = $clog2(AXIS_DATA_W);
  localparam int unsigned WIDE_W = 2 * AXIS_DATA_W;
  localparam int unsigned PLACE_W = FILL_W + 2;

  typedef enum logic [1:0] {
    PACK_IDLE,
    PACK_CODE,
    PACK_FLUSH,
    PACK_DONE
  } pack_state_e;

  // ---------------------------------------------------------------------------
  // Field placement, stream order with the first bit in bit 127
  // ---------------------------------------------------------------------------
  // The field is right-aligned in its port, so its last bit lands at stream
  // position fill + len - 1, which is one left shift of the zero-extended field.
  // A line's first field starts the chunk with an empty accumulator.
  pack_state_e                   state_q;
  logic        [AXIS_DATA_W-1:0] acc_q;
  logic        [     FILL_W-1:0] fill_q;
  logic        [AXIS_DATA_W-1:0] acc;
  logic        [     FILL_W-1:0] fill;
  logic        [     WIDE_W-1:0] field_wide;
  logic        [     WIDE_W-1:0] wide;
  logic        [    PLACE_W-1:0] field_shift;
  logic        [       FILL_W:0] fill_sum;
  logic                          chunk_start;
  logic                          take_field;
  logic                          word_full;
  logic                          flush_word;

  assign chunk_start = (state_q == PACK_IDLE) && vlc_bitpack_valid && vlc_bitpack_first;
  assign take_field  = chunk_start || ((state_q == PACK_CODE) && vlc_bitpack_valid);
  assign acc         = chunk_start ? '0 : acc_q;
  assign fill        = chunk_start ? '0 : fill_q;
  assign fill_sum    = {1'b0, fill} + vlc_bitpack_len;
  assign word_full   = fill_sum[FILL_W];
  assign field_shift = PLACE_W'(WIDE_W) - PLACE_W'(fill_sum);
  assign field_wide  = WIDE_W'(vlc_bitpack_bits) << field_shift;
  assign wide        = {acc, AXIS_DATA_W'(0)} | field_wide;
  assign flush_word  = (state_q == PACK_FLUSH) && (fill_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                  <= PACK_IDLE;
      fill_q                   <= '0;
      bitpack_rate_chunk_words <= '0;
    end else begin
      if (chunk_start) begin
        bitpack_rate_chunk_words <= vlc_bitpack_chunk_words;
      end
      if (take_field) begin
        fill_q <= fill_sum[FILL_W-1:0];
      end
      unique case (state_q)
        PACK_IDLE: begin
          if (chunk_start) begin
            state_q <= vlc_bitpack_last ? PACK_FLUSH : PACK_CODE;
          end
        end
        PACK_CODE: begin
          if (take_field && vlc_bitpack_last) begin
            state_q <= PACK_FLUSH;
          end
        end
        PACK_FLUSH: begin
          fill_q  <= '0;
          state_q <= PACK_DONE;
        end
        PACK_DONE: begin
          state_q <= PACK_IDLE;
        end
        default: begin
          state_q <= PACK_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_field) begin
      acc_q <= word_full ? wide[AXIS_DATA_W-1:0] : wide[WIDE_W-1:AXIS_DATA_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Word write, byte 0 of the stream in lane 0
  // ---------------------------------------------------------------------------
  // Words past the last coded one are never written. The rate buffer reads
  // them as zero padding.
  logic [AXIS_DATA_W-1:0] stream_word;
  logic [AXIS_DATA_W-1:0] lane_word;
  logic                   word_write;

  assign word_write  = (take_field && word_full) || flush_word;
  assign stream_word = (state_q == PACK_FLUSH) ? acc_q : wide[WIDE_W-1:AXIS_DATA_W];

  always_comb begin
    for (int lane = 0; lane < AXIS_KEEP_W; lane++) begin
      lane_word[8*lane+:8] = stream_word[AXIS_DATA_W-8-8*lane+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitpack_rate_we_s6      <= 1'b0;
      bitpack_rate_chunk_done <= 1'b0;
    end else begin
      bitpack_rate_we_s6      <= word_write;
      bitpack_rate_chunk_done <= (state_q == PACK_DONE);
    end
  end

  always_ff @(posedge clk) begin
    if (word_write) begin
      bitpack_rate_wdata_s6 <= lane_word;
    end
  end

endmodule
