// =============================================================================
// vgm_ram_hold_asap7.sv : read word hold behind ASAP7 macros
// =============================================================================
module vgm_ram_hold_asap7 #(
  parameter int unsigned WIDTH = 64,
  parameter bit          HOLD  = 1'b1
) (
  /* verilator lint_off UNUSEDSIGNAL */
  // Not used with HOLD clear
  input  logic             clk,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             read_valid,
  input  logic [WIDTH-1:0] read_word,
  output logic [WIDTH-1:0] ram_rdata
);

  // A macro output is valid only in the cycle after its read. Unless HOLD is
  // clear the word is kept in flops for the other cycles, as the behavioral
  // wrappers keep their registered read.
  if (HOLD) begin : g_hold
    logic [WIDTH-1:0] hold_q;

    always_ff @(posedge clk) begin
      if (read_valid) begin
        hold_q <= read_word;
      end
    end

    assign ram_rdata = read_valid ? read_word : hold_q;
  end else begin : g_no_hold
    assign ram_rdata = read_word;
  end

endmodule
