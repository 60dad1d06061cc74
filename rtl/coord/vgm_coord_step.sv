// =============================================================================
// vgm_coord_step.sv : split-carry accumulator for per-pixel stepping
// =============================================================================
module vgm_coord_step #(
  parameter int unsigned VALUE_W = 76,
  parameter int unsigned INC_W   = 73,
  parameter int unsigned LOW_W   = 38
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      step_advance,
  input  logic                      step_valid,
  input  logic                      step_load,
  input  logic signed [VALUE_W-1:0] step_base,
  input  logic signed [  INC_W-1:0] step_inc,
  output logic signed [VALUE_W-1:0] step_value
);

  // The low half adds in the issue stage and the high half one stage later
  // with the registered carry, so no add in the loop is wider than LOW_W + 1.
  // The value of a pair appears two advances after it is issued.
  localparam int unsigned HIGH_W = VALUE_W - LOW_W;

  logic [  LOW_W-1:0] low_q;
  logic [  LOW_W-1:0] low_out_q;
  logic               carry_q;
  logic [VALUE_W-1:0] inc_q;
  logic [ HIGH_W-1:0] high_q;
  logic [ HIGH_W-1:0] base_high_q;
  logic               valid_mid_q;
  logic               load_mid_q;

  // ---------------------------------------------------------------------------
  // Low half
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (step_advance && step_valid) begin
      if (step_load) begin
        low_q       <= step_base[LOW_W-1:0];
        carry_q     <= 1'b0;
        inc_q       <= VALUE_W'(step_inc);
        base_high_q <= step_base[VALUE_W-1:LOW_W];
      end else begin
        {carry_q, low_q} <= {1'b0, low_q} + {1'b0, inc_q[LOW_W-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // High half
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_mid_q <= 1'b0;
      load_mid_q  <= 1'b0;
    end else if (step_advance) begin
      valid_mid_q <= step_valid;
      load_mid_q  <= step_load;
    end
  end

  always_ff @(posedge clk) begin
    if (step_advance && valid_mid_q) begin
      if (load_mid_q) begin
        high_q <= base_high_q;
      end else begin
        high_q <= high_q + inc_q[VALUE_W-1:LOW_W] + HIGH_W'(carry_q);
      end
      low_out_q <= low_q;
    end
  end

  assign step_value = {high_q, low_out_q};

endmodule
