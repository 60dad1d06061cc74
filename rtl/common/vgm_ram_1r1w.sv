// =============================================================================
// vgm_ram_1r1w.sv : one-read one-write RAM wrapper, registered read
// =============================================================================
module vgm_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  parameter bit          HOLD  = 1'b1,
  localparam int unsigned AW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the read flag of HOLD clear is reset
  input  logic             rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             ram_we,
  input  logic [AW-1:0]    ram_waddr,
  input  logic [WIDTH-1:0] ram_wdata,
  input  logic             ram_re,
  input  logic [AW-1:0]    ram_raddr,
  output logic [WIDTH-1:0] ram_rdata
);

  // Behavioral model. A read of the address written in the same cycle returns
  // the old word, as the fakeregfile macros do.
  logic [WIDTH-1:0] mem_q [DEPTH];

  always_ff @(posedge clk) begin
    if (ram_we && (32'(ram_waddr) < DEPTH)) begin
      mem_q[ram_waddr] <= ram_wdata;
    end
  end

  // With HOLD clear the read word is valid only in the cycle after the read,
  // as at a macro output. All ones are shown in every other cycle, so that a
  // user relying on a held word fails in simulation.
  if (HOLD) begin : g_hold
    always_ff @(posedge clk) begin
      if (ram_re) begin
        ram_rdata <= (32'(ram_raddr) < DEPTH) ? mem_q[ram_raddr] : '1;
      end
    end
  end else begin : g_no_hold
    logic             read_q;
    logic [WIDTH-1:0] read_word_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= ram_re;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_re) begin
        read_word_q <= (32'(ram_raddr) < DEPTH) ? mem_q[ram_raddr] : '1;
      end
    end

    assign ram_rdata = read_q ? read_word_q : '1;
  end

endmodule
