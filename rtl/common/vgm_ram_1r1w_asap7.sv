// =============================================================================
// vgm_ram_1r1w_asap7.sv : one-read one-write RAM wrapper on ASAP7 macros
// =============================================================================
// The file name differs from the module name because the synthesis file list
// swaps this file for the behavioral one.
/* verilator lint_off DECLFILENAME */
module vgm_ram_1r1w
  import vgm_ram_asap7_pkg::*;
#(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  parameter bit HOLD = 1'b1,
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  /* verilator lint_off UNUSEDSIGNAL */
  // Not used by arrays in flops
  input  logic             rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             ram_we,
  input  logic [   AW-1:0] ram_waddr,
  input  logic [WIDTH-1:0] ram_wdata,
  input  logic             ram_re,
  input  logic [   AW-1:0] ram_raddr,
  output logic [WIDTH-1:0] ram_rdata
);

  // ---------------------------------------------------------------------------
  // Small arrays in flops
  // ---------------------------------------------------------------------------
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_we && (32'(ram_waddr) < DEPTH)) begin
        mem_q[ram_waddr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_re) begin
        ram_rdata <= (32'(ram_raddr) < DEPTH) ? mem_q[ram_raddr] : '0;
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
      .TWO_PORT(1'b1)
    ) u_macros (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_re   (ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata)
    );
  end

endmodule
