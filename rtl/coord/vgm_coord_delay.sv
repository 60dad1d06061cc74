// =============================================================================
// vgm_coord_delay.sv : enabled shift register for datapath alignment
// =============================================================================
module vgm_coord_delay #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 1
) (
  input  logic             clk,
  input  logic             delay_en,
  input  logic [WIDTH-1:0] delay_in,
  output logic [WIDTH-1:0] delay_out
);

  logic [WIDTH-1:0] stage_q[DEPTH];

  always_ff @(posedge clk) begin
    if (delay_en) begin
      stage_q[0] <= delay_in;
      for (int i = 1; i < DEPTH; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign delay_out = stage_q[DEPTH-1];

endmodule
