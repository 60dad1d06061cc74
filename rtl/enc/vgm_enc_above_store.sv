// =============================================================================
// vgm_enc_above_store.sv : reconstructed above line, one-port RAM
// =============================================================================
module vgm_enc_above_store
  import vgm_enc_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                ctl_above_rd_en,
  input  logic [ABOVE_AW-1:0] ctl_above_rd_addr,
  output ycc_t                above_ctl_rd_data,
  input  logic                quant_above_wr_en,
  input  logic [ABOVE_AW-1:0] quant_above_wr_addr,
  input  ycc_t                quant_above_wr_data
);

  // ---------------------------------------------------------------------------
  // Write held behind a read
  // ---------------------------------------------------------------------------
  // Reads come straight from the pixel input and always win. A write that meets
  // one goes in the next cycle, which is free because reads are two cycles
  // apart. The quantizer holds its output for at least two cycles, so the held
  // write takes its address and data from the write port unchanged.
  logic held_valid_q;
  logic write_go;

  assign write_go = !ctl_above_rd_en && (held_valid_q || quant_above_wr_en);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= ctl_above_rd_en && quant_above_wr_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  vgm_ram_1p #(
    .DEPTH(SLICE_W_MAX),
    .WIDTH(YCC_W)
  ) u_above_ram (
    .clk      (clk),
    .ram_en   (ctl_above_rd_en || write_go),
    .ram_we   (write_go),
    .ram_addr (ctl_above_rd_en ? ctl_above_rd_addr : quant_above_wr_addr),
    .ram_wdata(quant_above_wr_data),
    .ram_rdata(above_ctl_rd_data)
  );

endmodule
