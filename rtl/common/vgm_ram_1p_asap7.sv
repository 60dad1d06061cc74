// =============================================================================
// vgm_ram_1p_asap7.sv : one-port RAM wrapper on ASAP7 macros
// =============================================================================
// The file name differs from the module name because the synthesis file list
// swaps this file for the behavioral one.
/* verilator lint_off DECLFILENAME */
module vgm_ram_1p
  import vgm_ram_asap7_pkg::*;
#(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  parameter bit HOLD = 1'b1,
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  /* verilator lint_off UNUSEDSIGNAL */
  // Not used by arrays in flops
  input  logic             rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             ram_en,
  input  logic             ram_we,
  input  logic [   AW-1:0] ram_addr,
  input  logic [WIDTH-1:0] ram_wdata,
  output logic [WIDTH-1:0] ram_rdata
);

  // ---------------------------------------------------------------------------
  // Small arrays in flops
  // ---------------------------------------------------------------------------
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_en) begin
        if (ram_we && (32'(ram_addr) < DEPTH)) begin
          mem_q[ram_addr] <= ram_wdata;
        end else begin
          ram_rdata <= (32'(ram_addr) < DEPTH) ? mem_q[ram_addr] : '0;
        end
      end
    end

    // ---------------------------------------------------------------------------
    // Macro tiles
    // ---------------------------------------------------------------------------
  end else begin : g_macro
    vgm_ram_macros_asap7 #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .HOLD    (HOLD),
      .TWO_PORT(1'b0)
    ) u_macros (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (ram_en && ram_we),
      .ram_waddr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_re   (ram_en && !ram_we),
      .ram_raddr(ram_addr),
      .ram_rdata(ram_rdata)
    );
  end

endmodule
