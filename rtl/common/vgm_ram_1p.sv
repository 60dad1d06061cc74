// =============================================================================
// vgm_ram_1p.sv : one-port RAM wrapper, registered read
// =============================================================================
module vgm_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned AW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             ram_en,
  input  logic             ram_we,
  input  logic [AW-1:0]    ram_addr,
  input  logic [WIDTH-1:0] ram_wdata,
  output logic [WIDTH-1:0] ram_rdata
);

  // Behavioral model for simulation. Synthesis reads vgm_ram_1p_asap7.sv
  // instead, which maps each shape onto ASAP7 macros.
  logic [WIDTH-1:0] mem_q [DEPTH];

  always_ff @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem_q[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem_q[ram_addr];
      end
    end
  end

endmodule
