// =============================================================================
// vgm_enc_entropy.sv : mode codes, size prefixes and residual fields
// =============================================================================
module vgm_enc_entropy
  import vgm_pkg::*;
  import vgm_enc_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          quant_entropy_valid_q,
  input  group_code_t                   quant_entropy_code_q,
  output logic                          vlc_bitpack_valid,
  output logic                          vlc_bitpack_first,
  output logic        [ RATE_PTR_W-1:0] vlc_bitpack_chunk_words,
  output logic        [    FIELD_W-1:0] vlc_bitpack_bits,
  output logic        [FIELD_LEN_W-1:0] vlc_bitpack_len,
  output logic                          vlc_bitpack_last
);

  typedef logic [COMP_FIELD_W-1:0] comp_field_t;
  typedef logic [COMP_LEN_W-1:0] comp_len_t;

  // ---------------------------------------------------------------------------
  // Component fields: size prefix, then the group's residuals
  // ---------------------------------------------------------------------------
  group_code_t                code;
  comp_field_t [NUM_COMP-1:0] field;
  comp_len_t   [NUM_COMP-1:0] field_len;

  assign code = quant_entropy_code_q;

  always_comb begin
    field     = '0;
    field_len = '0;
    for (int k = 0; k < NUM_COMP; k++) begin
      comp_field_t               body;
      comp_len_t                 body_len;
      comp_field_t               prefix;
      comp_len_t                 prefix_len;
      logic        [RESID_W-1:0] mask;
      logic        [RESID_W-1:0] masked;
      mask     = RESID_W'((1 << code.width[k]) - 1);
      masked   = '0;
      body     = '0;
      body_len = '0;
      for (int j = 0; j < GROUP_N; j++) begin
        if (COUNT_W'(j) < code.count) begin
          masked   = code.residual[j][k] & mask;
          body     = (body << code.width[k]) | comp_field_t'(masked);
          body_len = body_len + comp_len_t'(code.width[k]);
        end
      end
      prefix     = '0;
      prefix_len = comp_len_t'(1);
      if (code.delta_mag[k] != '0) begin
        prefix     = ((comp_field_t'(1) << code.delta_mag[k]) - 1'b1) << 2 |
            comp_field_t'(code.delta_neg[k]);
        prefix_len = comp_len_t'(code.delta_mag[k]) + comp_len_t'(2);
      end
      if (code.mode == MODE_FLAT) begin
        field[k]     = '0;
        field_len[k] = '0;
      end else if (code.prefix_on[k]) begin
        field[k]     = (prefix << body_len) | body;
        field_len[k] = prefix_len + body_len;
      end else begin
        field[k]     = body;
        field_len[k] = body_len;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Emission, one component per cycle
  // ---------------------------------------------------------------------------
  // Y goes with the mode code, and on a line's first group with the header,
  // whose eight bits are zero on a coded chunk.
  comp_field_t [  NUM_COMP-1:0] field_q;
  comp_len_t   [  NUM_COMP-1:0] field_len_q;
  logic        [           1:0] mode_code_q;
  logic                         first_q;
  logic                         last_q;
  logic        [RATE_PTR_W-1:0] chunk_words_q;
  logic        [  NUM_COMP-1:0] emit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_q <= '0;
    end else begin
      emit_q <= {emit_q[NUM_COMP-2:0], quant_entropy_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (quant_entropy_valid_q) begin
      field_q       <= field;
      field_len_q   <= field_len;
      mode_code_q   <= code.mode;
      first_q       <= code.first;
      last_q        <= code.last;
      chunk_words_q <= code.chunk_words;
    end
  end

  logic [FIELD_LEN_W-1:0] code_len;

  assign code_len = (mode_code_q == MODE_PRED) ? FIELD_LEN_W'(1) : FIELD_LEN_W'(2);

  always_comb begin
    vlc_bitpack_valid       = |emit_q;
    vlc_bitpack_first       = emit_q[0] && first_q;
    vlc_bitpack_last        = emit_q[NUM_COMP-1] && last_q;
    vlc_bitpack_chunk_words = chunk_words_q;
    vlc_bitpack_bits        = '0;
    vlc_bitpack_len         = '0;
    for (int k = 0; k < NUM_COMP; k++) begin
      if (emit_q[k]) begin
        vlc_bitpack_bits = FIELD_W'(field_q[k]);
        vlc_bitpack_len  = FIELD_LEN_W'(field_len_q[k]);
      end
    end
    if (emit_q[0]) begin
      vlc_bitpack_bits = vlc_bitpack_bits | (FIELD_W'(mode_code_q) << field_len_q[0]);
      vlc_bitpack_len  = vlc_bitpack_len + code_len + (first_q ? FIELD_LEN_W'(HEADER_BITS) : '0);
    end
  end

endmodule
