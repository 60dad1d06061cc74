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
  input logic                quant_above_wr_valid,
  input logic [ABOVE_AW-1:0] quant_above_wr_x,
  input logic [ COUNT_W-1:0] quant_above_wr_count,
  input logic [ COUNT_W-1:0] pending_count_q,
  input logic [ABOVE_AW-1:0] pending_x_q,
  input logic                write_go
);

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_above_rd_en |=> !ctl_above_rd_en);

  // A group's writes are drained before the next group's arrive
  a_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    quant_above_wr_valid |-> (pending_count_q == '0) ||
                             ((pending_count_q == COUNT_W'(1)) && write_go));

  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    quant_above_wr_valid |-> (quant_above_wr_count != '0));

  a_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_above_rd_en |-> (ctl_above_rd_addr < ABOVE_AW'(SLICE_W_MAX)));

  a_write_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_go |-> (pending_x_q < ABOVE_AW'(SLICE_W_MAX)));

  a_group_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    quant_above_wr_valid |-> (quant_above_wr_x + ABOVE_AW'(quant_above_wr_count) <=
                              ABOVE_AW'(SLICE_W_MAX)));

endmodule

bind vgm_enc_above_store vgm_enc_above_store_checker u_above_store_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .ctl_above_rd_en     (ctl_above_rd_en),
  .ctl_above_rd_addr   (ctl_above_rd_addr),
  .quant_above_wr_valid(quant_above_wr_valid),
  .quant_above_wr_x    (quant_above_wr_x),
  .quant_above_wr_count(quant_above_wr_count),
  .pending_count_q     (pending_count_q),
  .pending_x_q         (pending_x_q),
  .write_go            (write_go)
);
