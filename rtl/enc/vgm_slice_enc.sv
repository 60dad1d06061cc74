// =============================================================================
// vgm_slice_enc.sv : slice encoder for one slice of one eye
// =============================================================================
module vgm_slice_enc
  import vgm_pkg::*;
  import vgm_enc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        lb_enc_line_valid,
  input  line_cmd_t                   lb_enc_line,
  input  logic                        lb_enc_pix_valid,
  input  logic      [      RGB_W-1:0] lb_enc_pix,
  output logic                        enc_lb_room,
  output logic                        enc_pack_chunk_avail,
  input  logic                        pack_enc_rd_en,
  output logic      [AXIS_DATA_W-1:0] enc_pack_rd_data,
  input  logic                        pack_enc_chunk_pop
);

  // ---------------------------------------------------------------------------
  // Line command
  // ---------------------------------------------------------------------------
  logic [    LINE_W+3:0] chunk_bits;
  logic [    LINE_W+3:0] chunk_words_wide;
  logic                  store_valid_q;
  logic                  has_above_q;
  logic                  bpp10_q;
  logic [  ABOVE_AW-1:0] last_x_q;
  logic [  ABOVE_AW-1:0] width_q;
  logic [RATE_PTR_W-1:0] chunk_words_q;

  assign chunk_bits       = {lb_enc_line.slice_width, 3'b000} +
      (lb_enc_line.bpp10 ? {3'b000, lb_enc_line.slice_width, 1'b0} : '0);
  assign chunk_words_wide = (chunk_bits + (LINE_W + 4)'(63)) >> 6;

  // A first line clears the store before anything else, so a copy-above first
  // line leaves the next line predicting as a first line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
      has_above_q   <= 1'b0;
      bpp10_q       <= 1'b0;
      last_x_q      <= '0;
      width_q       <= ABOVE_AW'(SLICE_W_MAX);
      chunk_words_q <= RATE_PTR_W'(CHUNK_WORDS_MAX);
    end else if (lb_enc_line_valid) begin
      if (lb_enc_line.copy_above) begin
        if (lb_enc_line.first_line) begin
          store_valid_q <= 1'b0;
        end
      end else begin
        store_valid_q <= 1'b1;
        has_above_q   <= store_valid_q && !lb_enc_line.first_line;
        bpp10_q       <= lb_enc_line.bpp10;
        last_x_q      <= ABOVE_AW'(lb_enc_line.slice_width - 1'b1);
        width_q       <= ABOVE_AW'(lb_enc_line.slice_width);
        chunk_words_q <= chunk_words_wide[RATE_PTR_W-1:0];
      end
    end
  end

  // Line number, tag, epoch and last-line flag only matter to the packer
  logic unused_line_fields;
  assign unused_line_fields = ^{lb_enc_line.line, lb_enc_line.last_line,
                                lb_enc_line.frame_tag, lb_enc_line.epoch,
                                chunk_words_wide[LINE_W+3:RATE_PTR_W]};

  // ---------------------------------------------------------------------------
  // Guard limit of group 0
  // ---------------------------------------------------------------------------
  // B - 8 - R_1 = (bpp - 3) W - 2G + 3 with G = ceil(W / 3) groups. The group
  // count is (W + 2) x 683 / 2048, exact for every width up to the
  // specification's 540.
  localparam int unsigned THIRD_MUL = 683;
  localparam int unsigned THIRD_SHIFT = 11;

  typedef logic signed [BITS_W-1:0] bits_t;

  logic      [ABOVE_AW+THIRD_SHIFT-1:0] group_count_wide;
  bits_t                                width_bits;
  bits_t                                group_bits;
  line_ctx_t                            line_ctx;

  assign group_count_wide = (ABOVE_AW + THIRD_SHIFT)'(width_q + 2'd2) *
      (ABOVE_AW + THIRD_SHIFT)'(THIRD_MUL);
  assign width_bits = bits_t'(width_q);
  assign group_bits = bits_t'(group_count_wide[ABOVE_AW+THIRD_SHIFT-1:THIRD_SHIFT]);

  logic unused_group_fraction;
  assign unused_group_fraction = ^group_count_wide[THIRD_SHIFT-1:0];

  always_comb begin
    line_ctx.has_above = has_above_q;
    line_ctx.bpp10 = bpp10_q;
    line_ctx.chunk_words = chunk_words_q;
    line_ctx.first_limit = (bpp10_q ? (width_bits <<< 3) - width_bits :
                                      (width_bits <<< 2) + width_bits) -
        (group_bits <<< 1) + bits_t'(3);
  end

  // ---------------------------------------------------------------------------
  // Pixel position
  // ---------------------------------------------------------------------------
  logic     [ABOVE_AW-1:0] pix_x_q;
  logic     [         1:0] group_pos_q;
  logic                    first_group_q;
  pix_tag_t                pix_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_x_q       <= '0;
      group_pos_q   <= '0;
      first_group_q <= 1'b1;
    end else if (lb_enc_line_valid) begin
      pix_x_q       <= '0;
      group_pos_q   <= '0;
      first_group_q <= 1'b1;
    end else if (lb_enc_pix_valid) begin
      pix_x_q <= pix_x_q + 1'b1;
      if (group_pos_q == 2'd2) begin
        group_pos_q   <= '0;
        first_group_q <= 1'b0;
      end else begin
        group_pos_q <= group_pos_q + 1'b1;
      end
    end
  end

  assign pix_tag.x           = pix_x_q;
  assign pix_tag.first_pixel = (pix_x_q == '0);
  assign pix_tag.first_group = first_group_q;
  assign pix_tag.group_start = (group_pos_q == '0);
  assign pix_tag.last_pixel  = (pix_x_q == last_x_q);

  // ---------------------------------------------------------------------------
  // Input stage and above-line read
  // ---------------------------------------------------------------------------
  logic                 pix_valid_s1;
  logic     [RGB_W-1:0] pix_rgb_s1;
  pix_tag_t             pix_tag_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_s1 <= 1'b0;
    end else begin
      pix_valid_s1 <= lb_enc_pix_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lb_enc_pix_valid) begin
      pix_rgb_s1 <= lb_enc_pix;
      pix_tag_s1 <= pix_tag;
    end
  end

  logic                quant_out_valid_q;
  logic [ABOVE_AW-1:0] quant_out_x_q;
  logic [ COUNT_W-1:0] quant_out_count_q;
  ycc_t [ GROUP_N-1:0] quant_out_recon_q;
  ycc_t                above_rd_data_s1;

  vgm_enc_above_store u_above_store (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_above_rd_en     (lb_enc_pix_valid && has_above_q),
    .ctl_above_rd_addr   (pix_x_q),
    .above_ctl_rd_data   (above_rd_data_s1),
    .quant_above_wr_valid(quant_out_valid_q),
    .quant_above_wr_x    (quant_out_x_q),
    .quant_above_wr_count(quant_out_count_q),
    .quant_above_wr_data (quant_out_recon_q)
  );

  // Above and above-left, aligned with the transform output
  logic valid_s2;
  ycc_t above_s2;
  ycc_t above_left_s2;
  ycc_t above_s3;
  ycc_t above_left_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= pix_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pix_valid_s1) begin
      above_s2      <= above_rd_data_s1;
      above_left_s2 <= above_s2;
    end
    if (valid_s2) begin
      above_s3      <= above_s2;
      above_left_s3 <= above_left_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Transform and group assembly
  // ---------------------------------------------------------------------------
  logic     xform_valid_s3;
  ycc_t     xform_ycc_s3;
  pix_tag_t xform_tag_s3;
  phase_t   group_phase_q;
  group_t   group_head_q;
  group_t   group_data_q;

  vgm_enc_transform u_transform (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_xform_valid_s1  (pix_valid_s1),
    .ctl_xform_rgb_s1    (pix_rgb_s1),
    .ctl_xform_tag_s1    (pix_tag_s1),
    .xform_group_valid_s3(xform_valid_s3),
    .xform_group_ycc_s3  (xform_ycc_s3),
    .xform_group_tag_s3  (xform_tag_s3)
  );

  vgm_enc_group u_group (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_group_ctx          (line_ctx),
    .xform_group_valid_s3   (xform_valid_s3),
    .xform_group_ycc_s3     (xform_ycc_s3),
    .xform_group_tag_s3     (xform_tag_s3),
    .ctl_group_above_s3     (above_s3),
    .ctl_group_above_left_s3(above_left_s3),
    .group_phase_q          (group_phase_q),
    .group_head_q           (group_head_q),
    .group_data_q           (group_data_q)
  );

  // ---------------------------------------------------------------------------
  // Rate control and reconstruction loop
  // ---------------------------------------------------------------------------
  logic        [   QP_W-1:0] rate_qp_q;
  qp_shift_t                 rate_shift_q;
  bits_t                     rate_limit_q;
  logic        [   QP_W-1:0] rate_mid_qp_q;
  qp_shift_t                 rate_mid_shift_q;
  logic        [ COST_W-1:0] rate_mid_cost_q;
  comp_vec_t   [GROUP_N-1:0] pred_residual;
  comp_size_t  [GROUP_N-1:0] pred_size;
  ycc_t        [GROUP_N-1:0] pred_recon;
  ycc_t                      quant_left_q;
  logic        [ COST_W-1:0] quant_cost_q;
  logic                      quant_code_valid_q;
  group_code_t               quant_code_q;

  vgm_enc_rate_ctl u_rate_ctl (
    .clk              (clk),
    .rst_n            (rst_n),
    .group_phase_q    (group_phase_q),
    .group_head_q     (group_head_q),
    .group_data_q     (group_data_q),
    .quant_rate_cost_q(quant_cost_q),
    .rate_qp_q        (rate_qp_q),
    .rate_shift_q     (rate_shift_q),
    .rate_limit_q     (rate_limit_q),
    .rate_mid_qp_q    (rate_mid_qp_q),
    .rate_mid_shift_q (rate_mid_shift_q),
    .rate_mid_cost_q  (rate_mid_cost_q)
  );

  vgm_enc_predict u_predict (
    .clk                (clk),
    .group_phase_q      (group_phase_q),
    .group_data_q       (group_data_q),
    .rate_shift_q       (rate_shift_q),
    .quant_pred_left_q  (quant_left_q),
    .pred_quant_residual(pred_residual),
    .pred_quant_size    (pred_size),
    .pred_quant_recon   (pred_recon)
  );

  vgm_enc_quant u_quant (
    .clk                  (clk),
    .rst_n                (rst_n),
    .group_phase_q        (group_phase_q),
    .group_data_q         (group_data_q),
    .rate_shift_q         (rate_shift_q),
    .rate_limit_q         (rate_limit_q),
    .rate_mid_shift_q     (rate_mid_shift_q),
    .rate_mid_cost_q      (rate_mid_cost_q),
    .pred_quant_residual  (pred_residual),
    .pred_quant_size      (pred_size),
    .pred_quant_recon     (pred_recon),
    .quant_pred_left_q    (quant_left_q),
    .quant_rate_cost_q    (quant_cost_q),
    .quant_entropy_valid_q(quant_code_valid_q),
    .quant_entropy_code_q (quant_code_q),
    .quant_out_valid_q    (quant_out_valid_q),
    .quant_out_x_q        (quant_out_x_q),
    .quant_out_count_q    (quant_out_count_q),
    .quant_out_recon_q    (quant_out_recon_q)
  );

  // The midpoint qp is folded into its shifts and cost
  logic unused_mid_qp;
  assign unused_mid_qp = ^{rate_mid_qp_q, rate_qp_q};

  // ---------------------------------------------------------------------------
  // Entropy coder, bit packer and rate buffer
  // ---------------------------------------------------------------------------
  logic                   vlc_valid;
  logic                   vlc_first;
  logic [ RATE_PTR_W-1:0] vlc_chunk_words;
  logic [    FIELD_W-1:0] vlc_bits;
  logic [FIELD_LEN_W-1:0] vlc_len;
  logic                   vlc_last;
  logic                   bitpack_we_s6;
  logic [AXIS_DATA_W-1:0] bitpack_wdata_s6;
  logic                   bitpack_chunk_done;
  logic [ RATE_PTR_W-1:0] bitpack_chunk_words;

  vgm_enc_entropy u_entropy (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .quant_entropy_valid_q  (quant_code_valid_q),
    .quant_entropy_code_q   (quant_code_q),
    .vlc_bitpack_valid      (vlc_valid),
    .vlc_bitpack_first      (vlc_first),
    .vlc_bitpack_chunk_words(vlc_chunk_words),
    .vlc_bitpack_bits       (vlc_bits),
    .vlc_bitpack_len        (vlc_len),
    .vlc_bitpack_last       (vlc_last)
  );

  vgm_enc_bitpack u_bitpack (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .vlc_bitpack_valid       (vlc_valid),
    .vlc_bitpack_first       (vlc_first),
    .vlc_bitpack_chunk_words (vlc_chunk_words),
    .vlc_bitpack_bits        (vlc_bits),
    .vlc_bitpack_len         (vlc_len),
    .vlc_bitpack_last        (vlc_last),
    .bitpack_rate_we_s6      (bitpack_we_s6),
    .bitpack_rate_wdata_s6   (bitpack_wdata_s6),
    .bitpack_rate_chunk_done (bitpack_chunk_done),
    .bitpack_rate_chunk_words(bitpack_chunk_words)
  );

  // Room is judged against the largest chunk (10 bpp at 540 pixels), because
  // the bit rate and width of the next line arrive with its slot.
  vgm_enc_rate_buffer u_rate_buffer (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .bitpack_rate_we_s6      (bitpack_we_s6),
    .bitpack_rate_wdata_s6   (bitpack_wdata_s6),
    .bitpack_rate_chunk_done (bitpack_chunk_done),
    .bitpack_rate_chunk_words(bitpack_chunk_words),
    .ctl_rate_chunk_words    (RATE_PTR_W'(CHUNK_WORDS_MAX)),
    .rate_ctl_room           (enc_lb_room),
    .enc_pack_chunk_avail    (enc_pack_chunk_avail),
    .pack_enc_rd_en          (pack_enc_rd_en),
    .enc_pack_rd_data        (enc_pack_rd_data),
    .pack_enc_chunk_pop      (pack_enc_chunk_pop)
  );

endmodule
