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
  input  logic                quant_above_wr_valid,
  input  logic [ABOVE_AW-1:0] quant_above_wr_x,
  input  logic [ COUNT_W-1:0] quant_above_wr_count,
  input  ycc_t [ GROUP_N-1:0] quant_above_wr_data
);

  // ---------------------------------------------------------------------------
  // Group write buffer
  // ---------------------------------------------------------------------------
  // Reads come straight from the pixel input and always win. A group's pixels
  // are written one per free cycle. Reads are at least two cycles apart and
  // groups at least six, so the buffer is always empty when the next group
  // arrives.
  ycc_t [ GROUP_N-1:0] pending_q;
  logic [ABOVE_AW-1:0] pending_x_q;
  logic [ COUNT_W-1:0] pending_count_q;
  logic                write_go;

  assign write_go = !ctl_above_rd_en && (pending_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= '0;
    end else if (quant_above_wr_valid) begin
      pending_count_q <= quant_above_wr_count;
    end else if (write_go) begin
      pending_count_q <= pending_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (quant_above_wr_valid) begin
      pending_q   <= quant_above_wr_data;
      pending_x_q <= quant_above_wr_x;
    end else if (write_go) begin
      pending_q   <= {pending_q[0], pending_q[GROUP_N-1:1]};
      pending_x_q <= pending_x_q + 1'b1;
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
    .rst_n    (rst_n),
    .ram_en   (ctl_above_rd_en || write_go),
    .ram_we   (write_go),
    .ram_addr (ctl_above_rd_en ? ctl_above_rd_addr : pending_x_q),
    .ram_wdata(pending_q[0]),
    .ram_rdata(above_ctl_rd_data)
  );

endmodule
