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
  logic                  coded_line;
  logic [    LINE_W+3:0] chunk_bits;
  logic [    LINE_W+3:0] chunk_words_wide;
  logic                  store_valid_q;
  logic                  has_above_q;
  logic                  bpp10_q;
  logic [  ABOVE_AW-1:0] last_x_q;
  logic [RATE_PTR_W-1:0] chunk_words_q;
  logic                  line_start_q;

  assign coded_line = lb_enc_line_valid && !lb_enc_line.copy_above;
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
      chunk_words_q <= RATE_PTR_W'(CHUNK_WORDS_MAX);
      line_start_q  <= 1'b0;
    end else begin
      line_start_q <= coded_line;
      if (lb_enc_line_valid) begin
        chunk_words_q <= chunk_words_wide[RATE_PTR_W-1:0];
        if (lb_enc_line.copy_above) begin
          if (lb_enc_line.first_line) begin
            store_valid_q <= 1'b0;
          end
        end else begin
          store_valid_q <= 1'b1;
          has_above_q   <= store_valid_q && !lb_enc_line.first_line;
          bpp10_q       <= lb_enc_line.bpp10;
          last_x_q      <= ABOVE_AW'(lb_enc_line.slice_width - 1'b1);
        end
      end
    end
  end

  // Line number, parity, epoch and last-line flag only matter to the packer
  logic unused_line_fields;
  assign unused_line_fields = ^{lb_enc_line.line, lb_enc_line.last_line,
                                lb_enc_line.frame_tag, lb_enc_line.epoch,
                                chunk_words_wide[LINE_W+3:RATE_PTR_W]};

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

  logic                       quant_out_valid_s5;
  ycc_t                       quant_out_recon_s5;
  logic        [ABOVE_AW-1:0] quant_out_x_s5;
  pix_fields_t                quant_out_fields_s5;
  ycc_t                       above_rd_data_s1;

  vgm_enc_above_store u_above_store (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_above_rd_en    (lb_enc_pix_valid && has_above_q),
    .ctl_above_rd_addr  (pix_x_q),
    .above_ctl_rd_data  (above_rd_data_s1),
    .quant_above_wr_en  (quant_out_valid_s5),
    .quant_above_wr_addr(quant_out_x_s5),
    .quant_above_wr_data(quant_out_recon_s5)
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
  // Transform and reconstruction loop
  // ---------------------------------------------------------------------------
  logic      xform_valid_s3;
  ycc_t      xform_ycc_s3;
  pix_tag_t  xform_tag_s3;
  ycc_t      quant_left;
  logic      quant_group_clamp;
  logic      pred_valid_s4;
  logic      pred_mode_mid_s4;
  ycc_calc_t pred_residual_s4;
  ycc_calc_t pred_reference_s4;
  pix_tag_t  pred_tag_s4;

  vgm_enc_transform u_transform (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_xform_valid_s1 (pix_valid_s1),
    .ctl_xform_rgb_s1   (pix_rgb_s1),
    .ctl_xform_tag_s1   (pix_tag_s1),
    .xform_pred_valid_s3(xform_valid_s3),
    .xform_pred_ycc_s3  (xform_ycc_s3),
    .xform_pred_tag_s3  (xform_tag_s3)
  );

  vgm_enc_predict u_predict (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_pred_bpp10         (bpp10_q),
    .ctl_pred_has_above     (has_above_q),
    .xform_pred_valid_s3    (xform_valid_s3),
    .xform_pred_ycc_s3      (xform_ycc_s3),
    .xform_pred_tag_s3      (xform_tag_s3),
    .ctl_pred_above_s3      (above_s3),
    .ctl_pred_above_left_s3 (above_left_s3),
    .quant_pred_left        (quant_left),
    .quant_pred_group_clamp (quant_group_clamp),
    .pred_quant_valid_s4    (pred_valid_s4),
    .pred_quant_mode_mid_s4 (pred_mode_mid_s4),
    .pred_quant_residual_s4 (pred_residual_s4),
    .pred_quant_reference_s4(pred_reference_s4),
    .pred_quant_tag_s4      (pred_tag_s4)
  );

  vgm_enc_quant u_quant (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_quant_bpp10        (bpp10_q),
    .pred_quant_valid_s4    (pred_valid_s4),
    .pred_quant_mode_mid_s4 (pred_mode_mid_s4),
    .pred_quant_residual_s4 (pred_residual_s4),
    .pred_quant_reference_s4(pred_reference_s4),
    .pred_quant_tag_s4      (pred_tag_s4),
    .quant_pred_left        (quant_left),
    .quant_pred_group_clamp (quant_group_clamp),
    .quant_out_valid_s5     (quant_out_valid_s5),
    .quant_out_recon_s5     (quant_out_recon_s5),
    .quant_out_x_s5         (quant_out_x_s5),
    .quant_out_fields_s5    (quant_out_fields_s5)
  );

  // ---------------------------------------------------------------------------
  // Bit packer and rate buffer
  // ---------------------------------------------------------------------------
  logic                   bitpack_we_s6;
  logic [AXIS_DATA_W-1:0] bitpack_wdata_s6;
  logic                   bitpack_chunk_done;

  vgm_enc_bitpack u_bitpack (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_bitpack_start      (line_start_q),
    .ctl_bitpack_bpp10      (bpp10_q),
    .ctl_bitpack_chunk_words(chunk_words_q),
    .quant_bitpack_valid_s5 (quant_out_valid_s5),
    .quant_bitpack_fields_s5(quant_out_fields_s5),
    .bitpack_rate_we_s6     (bitpack_we_s6),
    .bitpack_rate_wdata_s6  (bitpack_wdata_s6),
    .bitpack_rate_chunk_done(bitpack_chunk_done)
  );

  // Room is judged against the largest chunk (10 bpp at 540 pixels), because
  // the bit rate and width of the next line arrive with its slot.
  vgm_enc_rate_buffer u_rate_buffer (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bitpack_rate_we_s6     (bitpack_we_s6),
    .bitpack_rate_wdata_s6  (bitpack_wdata_s6),
    .bitpack_rate_chunk_done(bitpack_chunk_done),
    .ctl_rate_chunk_words   (RATE_PTR_W'(CHUNK_WORDS_MAX)),
    .rate_ctl_room          (enc_lb_room),
    .enc_pack_chunk_avail   (enc_pack_chunk_avail),
    .pack_enc_rd_en         (pack_enc_rd_en),
    .enc_pack_rd_data       (enc_pack_rd_data),
    .pack_enc_chunk_pop     (pack_enc_chunk_pop)
  );

endmodule
