// =============================================================================
// vgm_enc_above_store_checker.sv : above-line store port assertions
// =============================================================================
module vgm_enc_above_store_checker
  import vgm_enc_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                ctl_above_rd_en,
  input logic [ABOVE_AW-1:0] ctl_above_rd_addr,
  input logic                quant_above_wr_en,
  input logic [ABOVE_AW-1:0] quant_above_wr_addr,
  input ycc_t                quant_above_wr_data,
  input logic                held_valid_q
);

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_above_rd_en |=> !ctl_above_rd_en);

  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) quant_above_wr_en |=> !quant_above_wr_en);

  a_held_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid_q |-> !quant_above_wr_en && !ctl_above_rd_en);

  a_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid_q |-> $stable(
      quant_above_wr_addr
  ) && $stable(
      quant_above_wr_data
  ));

  a_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_above_rd_en |-> (ctl_above_rd_addr < ABOVE_AW'(SLICE_W_MAX)));

  a_write_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    quant_above_wr_en |-> (quant_above_wr_addr < ABOVE_AW'(SLICE_W_MAX)));

endmodule

bind vgm_enc_above_store vgm_enc_above_store_checker u_above_store_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .ctl_above_rd_en    (ctl_above_rd_en),
  .ctl_above_rd_addr  (ctl_above_rd_addr),
  .quant_above_wr_en  (quant_above_wr_en),
  .quant_above_wr_addr(quant_above_wr_addr),
  .quant_above_wr_data(quant_above_wr_data),
  .held_valid_q       (held_valid_q)
);
