// =============================================================================
// vgm_enc_bitpack_checker.sv : bit packer sequencing assertions
// =============================================================================
module vgm_enc_bitpack_checker
  import vgm_enc_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  ctl_bitpack_start,
  input logic                  quant_bitpack_valid_s5,
  input logic [           1:0] state_q,
  input logic [RATE_PTR_W-1:0] word_count_q,
  input logic [RATE_PTR_W-1:0] chunk_words_q,
  input logic                  word_full,
  input logic                  take_record
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_CODE = 2'd1;

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_bitpack_start |-> (state_q == STATE_IDLE));

  a_record_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    quant_bitpack_valid_s5 |-> (state_q == STATE_CODE));

  a_code_fits_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take_record && word_full) |-> (word_count_q < chunk_words_q));

  a_word_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q != STATE_IDLE) |-> (word_count_q <= chunk_words_q));

endmodule

bind vgm_enc_bitpack vgm_enc_bitpack_checker u_bitpack_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .ctl_bitpack_start     (ctl_bitpack_start),
  .quant_bitpack_valid_s5(quant_bitpack_valid_s5),
  .state_q               (state_q),
  .word_count_q          (word_count_q),
  .chunk_words_q         (chunk_words_q),
  .word_full             (word_full),
  .take_record           (take_record)
);
