// =============================================================================
// vgm_enc_bitpack_checker.sv : bit packer sequencing assertions
// =============================================================================
module vgm_enc_bitpack_checker
  import vgm_enc_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   vlc_bitpack_valid,
  input logic                   vlc_bitpack_first,
  input logic                   vlc_bitpack_last,
  input logic [ RATE_PTR_W-1:0] vlc_bitpack_chunk_words,
  input logic [    FIELD_W-1:0] vlc_bitpack_bits,
  input logic [FIELD_LEN_W-1:0] vlc_bitpack_len,
  input logic [            1:0] state_q,
  input logic                   chunk_start,
  input logic [ RATE_PTR_W-1:0] bitpack_rate_chunk_words,
  input logic                   word_write,
  input logic                   bitpack_rate_we_s6,
  input logic                   bitpack_rate_chunk_done
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_CODE = 2'd1;

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  a_first_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    vlc_bitpack_valid && vlc_bitpack_first |-> (state_q == STATE_IDLE));

  a_field_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    vlc_bitpack_valid && !vlc_bitpack_first |-> (state_q == STATE_CODE));

  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) vlc_bitpack_last |-> vlc_bitpack_valid);

  // The coverage exclusion of a one-field chunk relies on this
  a_first_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) !(vlc_bitpack_first && vlc_bitpack_last));

  a_field_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    vlc_bitpack_valid |-> (vlc_bitpack_len <= FIELD_LEN_W'(FIELD_W)));

  a_field_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    vlc_bitpack_valid && (vlc_bitpack_len < FIELD_LEN_W'(FIELD_W)) |->
      ((vlc_bitpack_bits >> vlc_bitpack_len) == '0));

  // ---------------------------------------------------------------------------
  // Chunk size, the writer the rate-buffer proof assumes
  // ---------------------------------------------------------------------------
  logic [RATE_PTR_W-1:0] word_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_count_q <= '0;
    end else if (chunk_start) begin
      word_count_q <= RATE_PTR_W'(word_write);
    end else if (word_write) begin
      word_count_q <= word_count_q + 1'b1;
    end
  end

  a_code_fits_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_write |-> chunk_start ? (vlc_bitpack_chunk_words != '0) :
                                 (word_count_q < bitpack_rate_chunk_words));

  a_chunk_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q != STATE_IDLE) |-> (bitpack_rate_chunk_words <= RATE_PTR_W'(CHUNK_WORDS_MAX)));

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    bitpack_rate_chunk_done |-> !bitpack_rate_we_s6);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    bitpack_rate_chunk_done |-> (state_q == STATE_IDLE) && !vlc_bitpack_valid);

endmodule

bind vgm_enc_bitpack vgm_enc_bitpack_checker u_bitpack_checker (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .vlc_bitpack_valid       (vlc_bitpack_valid),
  .vlc_bitpack_first       (vlc_bitpack_first),
  .vlc_bitpack_last        (vlc_bitpack_last),
  .vlc_bitpack_chunk_words (vlc_bitpack_chunk_words),
  .vlc_bitpack_bits        (vlc_bitpack_bits),
  .vlc_bitpack_len         (vlc_bitpack_len),
  .state_q                 (state_q),
  .chunk_start             (chunk_start),
  .bitpack_rate_chunk_words(bitpack_rate_chunk_words),
  .word_write              (word_write),
  .bitpack_rate_we_s6      (bitpack_rate_we_s6),
  .bitpack_rate_chunk_done (bitpack_rate_chunk_done)
);
