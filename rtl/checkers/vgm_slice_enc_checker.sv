// =============================================================================
// vgm_slice_enc_checker.sv : slice encoder input protocol assertions
// =============================================================================
module vgm_slice_enc_checker
  import vgm_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic              lb_enc_line_valid,
  input logic              line_copy_above,
  input logic [LINE_W-1:0] line_slice_width,
  input logic              lb_enc_pix_valid,
  input logic              pack_enc_rd_en,
  input logic              pack_enc_chunk_pop,
  input logic              enc_pack_chunk_avail
);

  localparam int unsigned SLICE_W_MIN = 12;
  localparam int unsigned SLICE_W_MAX = 540;

  // ---------------------------------------------------------------------------
  // Pixels still owed by the current coded line
  // ---------------------------------------------------------------------------
  logic [LINE_W-1:0] pixels_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixels_left_q <= '0;
    end else if (lb_enc_line_valid) begin
      pixels_left_q <= line_copy_above ? '0 : line_slice_width;
    end else if (lb_enc_pix_valid && (pixels_left_q != '0)) begin
      pixels_left_q <= pixels_left_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Line commands
  // ---------------------------------------------------------------------------
  a_line_complete :
  assert property (@(posedge clk) disable iff (!rst_n) lb_enc_line_valid |-> (pixels_left_q == '0));

  a_width_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lb_enc_line_valid |-> (line_slice_width >= LINE_W'(SLICE_W_MIN)) &&
                          (line_slice_width <= LINE_W'(SLICE_W_MAX)) &&
                          (line_slice_width[1:0] == 2'b00));

  // ---------------------------------------------------------------------------
  // Pixels
  // ---------------------------------------------------------------------------
  a_pix_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) lb_enc_pix_valid |=> !lb_enc_pix_valid);

  a_pix_not_with_line :
  assert property (@(posedge clk) disable iff (!rst_n) !(lb_enc_pix_valid && lb_enc_line_valid));

  a_pix_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) lb_enc_pix_valid |-> (pixels_left_q != '0));

  // ---------------------------------------------------------------------------
  // Packer side
  // ---------------------------------------------------------------------------
  logic read_since_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_since_pop_q <= 1'b0;
    end else if (pack_enc_chunk_pop) begin
      read_since_pop_q <= 1'b0;
    end else if (pack_enc_rd_en) begin
      read_since_pop_q <= 1'b1;
    end
  end

  a_read_available :
  assert property (@(posedge clk) disable iff (!rst_n) pack_enc_rd_en |-> enc_pack_chunk_avail);

  a_pop_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) pack_enc_chunk_pop |-> read_since_pop_q);

endmodule

bind vgm_slice_enc vgm_slice_enc_checker u_slice_enc_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .lb_enc_line_valid   (lb_enc_line_valid),
  .line_copy_above     (lb_enc_line.copy_above),
  .line_slice_width    (lb_enc_line.slice_width),
  .lb_enc_pix_valid    (lb_enc_pix_valid),
  .pack_enc_rd_en      (pack_enc_rd_en),
  .pack_enc_chunk_pop  (pack_enc_chunk_pop),
  .enc_pack_chunk_avail(enc_pack_chunk_avail)
);
