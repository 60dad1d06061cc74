// =============================================================================
// vgm_coord_csa.sv : carry-save reduction of partial product rows
// =============================================================================
module vgm_coord_csa
  import vgm_coord_pkg::*;
#(
  parameter int unsigned ROWS  = 3,
  parameter int unsigned WIDTH = 8
) (
  input  logic [ ROWS-1:0][WIDTH-1:0] csa_rows,
  output logic [WIDTH-1:0]            csa_sum,
  output logic [WIDTH-1:0]            csa_carry
);

  // Each level adds the rows three at a time with full adders and passes
  // the one or two left over, until a sum and a carry row remain. The sum
  // of the two equals the sum of the rows modulo 2^WIDTH.
  localparam int unsigned LEVELS = csa_levels(ROWS);

  logic [ROWS-1:0][WIDTH-1:0] level_rows[LEVELS+1];

  assign level_rows[0] = csa_rows;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN = csa_rows_at(ROWS, l);
    localparam int unsigned GROUPS = IN / 3;
    localparam int unsigned OUT = csa_rows_at(ROWS, l + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;

      assign a = level_rows[l][3*g];
      assign b = level_rows[l][3*g+1];
      assign c = level_rows[l][3*g+2];
      assign level_rows[l+1][2*g] = a ^ b ^ c;
      assign level_rows[l+1][2*g+1] = ((a & b) | ((a ^ b) & c)) << 1;
    end

    for (genvar r = 0; r < IN - 3 * GROUPS; r++) begin : g_pass
      assign level_rows[l+1][2*GROUPS+r] = level_rows[l][3*GROUPS+r];
    end

    for (genvar r = OUT; r < ROWS; r++) begin : g_unused
      assign level_rows[l+1][r] = '0;
    end
  end

  assign csa_sum   = level_rows[LEVELS][0];
  assign csa_carry = level_rows[LEVELS][1];

endmodule
