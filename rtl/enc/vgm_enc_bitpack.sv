// =============================================================================
// vgm_enc_bitpack.sv : chunk bit packer and zero padding
// =============================================================================
module vgm_enc_bitpack
  import vgm_pkg::*;
  import vgm_enc_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          ctl_bitpack_start,
  input  logic                          ctl_bitpack_bpp10,
  input  logic        [ RATE_PTR_W-1:0] ctl_bitpack_chunk_words,
  input  logic                          quant_bitpack_valid_s5,
  input  pix_fields_t                   quant_bitpack_fields_s5,
  output logic                          bitpack_rate_we_s6,
  output logic        [AXIS_DATA_W-1:0] bitpack_rate_wdata_s6,
  output logic                          bitpack_rate_chunk_done
);

  localparam int unsigned FILL_W = $clog2(AXIS_DATA_W);
  localparam int unsigned WIDE_W = AXIS_DATA_W + RECORD_W;

  typedef enum logic [1:0] {
    PACK_IDLE,
    PACK_CODE,
    PACK_PAD,
    PACK_DONE
  } pack_state_e;

  // ---------------------------------------------------------------------------
  // Pixel record, mode bit first on a group's first pixel
  // ---------------------------------------------------------------------------
  pix_fields_t fields;
  logic [RECORD_W-2:0] body;
  logic [RECORD_W-1:0] record;
  logic [RECORD_LEN_W-1:0] record_len;

  assign fields = quant_bitpack_fields_s5;

  always_comb begin
    if (ctl_bitpack_bpp10) begin
      body = {fields.q_y, fields.q_co, fields.q_cg};
    end else begin
      body = {fields.q_y[2:0], fields.q_co, fields.q_cg, 2'b00};
    end
    if (fields.group_start) begin
      record = {fields.mode_mid, body};
    end else begin
      record = {body, 1'b0};
    end
    record_len = (ctl_bitpack_bpp10 ? RECORD_LEN_W'(9) : RECORD_LEN_W'(7)) +
        RECORD_LEN_W'(fields.group_start);
  end

  // ---------------------------------------------------------------------------
  // Accumulator, stream order with the first bit in bit 63
  // ---------------------------------------------------------------------------
  pack_state_e                   state_q;
  logic        [AXIS_DATA_W-1:0] acc_q;
  logic        [     FILL_W-1:0] fill_q;
  logic        [ RATE_PTR_W-1:0] word_count_q;
  logic        [ RATE_PTR_W-1:0] chunk_words_q;
  logic        [     WIDE_W-1:0] wide;
  logic        [       FILL_W:0] fill_sum;
  logic                          word_full;
  logic                          take_record;
  logic                          pad_word;

  assign wide        = {acc_q, RECORD_W'(0)} | ({record, AXIS_DATA_W'(0)} >> fill_q);
  assign fill_sum    = {1'b0, fill_q} + (FILL_W + 1)'(record_len);
  assign word_full   = fill_sum[FILL_W];
  assign take_record = (state_q == PACK_CODE) && quant_bitpack_valid_s5;
  assign pad_word    = (state_q == PACK_PAD) && (word_count_q != chunk_words_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= PACK_IDLE;
      fill_q        <= '0;
      word_count_q  <= '0;
      chunk_words_q <= '0;
    end else begin
      unique case (state_q)
        PACK_IDLE: begin
          if (ctl_bitpack_start) begin
            state_q       <= PACK_CODE;
            fill_q        <= FILL_W'(HEADER_BITS);
            word_count_q  <= '0;
            chunk_words_q <= ctl_bitpack_chunk_words;
          end
        end
        PACK_CODE: begin
          if (take_record) begin
            fill_q <= fill_sum[FILL_W-1:0];
            if (word_full) begin
              word_count_q <= word_count_q + 1'b1;
            end
            if (fields.last_pixel) begin
              state_q <= PACK_PAD;
            end
          end
        end
        PACK_PAD: begin
          if (pad_word) begin
            fill_q       <= '0;
            word_count_q <= word_count_q + 1'b1;
          end else begin
            state_q <= PACK_DONE;
          end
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

  // Header 0x00: a coded chunk starts with a clear copy-above flag
  always_ff @(posedge clk) begin
    if ((state_q == PACK_IDLE) && ctl_bitpack_start) begin
      acc_q <= '0;
    end else if (take_record) begin
      if (word_full) begin
        acc_q <= {wide[RECORD_W-1:0], (AXIS_DATA_W - RECORD_W)'(0)};
      end else begin
        acc_q <= wide[WIDE_W-1:RECORD_W];
      end
    end else if (pad_word) begin
      acc_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Word write, byte 0 of the stream in lane 0
  // ---------------------------------------------------------------------------
  logic [AXIS_DATA_W-1:0] stream_word;
  logic [AXIS_DATA_W-1:0] lane_word;

  assign stream_word = (state_q == PACK_PAD) ? acc_q : wide[WIDE_W-1:RECORD_W];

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
      bitpack_rate_we_s6      <= (take_record && word_full) || pad_word;
      bitpack_rate_chunk_done <= (state_q == PACK_DONE);
    end
  end

  always_ff @(posedge clk) begin
    if ((take_record && word_full) || pad_word) begin
      bitpack_rate_wdata_s6 <= lane_word;
    end
  end

endmodule
