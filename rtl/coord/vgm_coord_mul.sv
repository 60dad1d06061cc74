// =============================================================================
// vgm_coord_mul.sv : pipelined signed multiplier, three stages
// =============================================================================
module vgm_coord_mul #(
  parameter int unsigned A_W     = 32,
  parameter int unsigned B_W     = 38,
  parameter int unsigned P_W     = 70,
  parameter int unsigned CHUNK_W = 19,
  parameter int unsigned DROP_W  = 0
) (
  input  logic                  clk,
  input  logic                  mul_en,
  input  logic signed [A_W-1:0] mul_a,
  input  logic signed [B_W-1:0] mul_b,
  output logic signed [P_W-1:0] mul_p
);

  // The product is taken modulo 2^P_W, so a narrow P_W gives the low bits.
  // Partial products of the unsigned chunks that lie wholly below bit DROP_W
  // are left out, which makes the product low by less than 2^DROP_W for each
  // chunk shortened.
  localparam int unsigned NUM_CHUNKS = (B_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned EXT_W = NUM_CHUNKS * CHUNK_W;
  localparam int unsigned PART_W = A_W + CHUNK_W + 1;
  localparam int unsigned NUM_PAIRS = (NUM_CHUNKS + 1) / 2;

  logic signed [EXT_W-1:0]  b_ext;
  logic signed [PART_W-1:0] part_q [NUM_CHUNKS];
  logic signed [P_W-1:0]    pair_sum [NUM_PAIRS];
  logic signed [P_W-1:0]    pair_q [NUM_PAIRS];
  logic signed [P_W-1:0]    total;

  assign b_ext = EXT_W'(mul_b);

  function automatic logic signed [A_W-1:0] chunk_a(input logic signed [A_W-1:0] a,
                                                    input int chunk);
    int cut;
    cut     = int'(DROP_W) - (chunk + 1) * int'(CHUNK_W);
    chunk_a = a;
    for (int j = 0; j < A_W; j++) begin
      if ((chunk < int'(NUM_CHUNKS) - 1) && (j < cut)) begin
        chunk_a[j] = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Partial products, low chunks unsigned and the top chunk signed
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (mul_en) begin
      for (int i = 0; i < NUM_CHUNKS; i++) begin
        if (i == NUM_CHUNKS - 1) begin
          part_q[i] <= PART_W'(mul_a) * PART_W'($signed(b_ext[i*CHUNK_W+:CHUNK_W]));
        end else begin
          part_q[i] <= PART_W'(chunk_a(mul_a, i)) * $signed({1'b0, b_ext[i*CHUNK_W+:CHUNK_W]});
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairwise sums
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_sum[p] = P_W'(part_q[2*p]) <<< (2 * p * CHUNK_W);
      if (2 * p + 1 < NUM_CHUNKS) begin
        pair_sum[p] = pair_sum[p] + (P_W'(part_q[2*p+1]) <<< ((2 * p + 1) * CHUNK_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mul_en) begin
      pair_q <= pair_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Final sum
  // ---------------------------------------------------------------------------
  always_comb begin
    total = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      total = total + pair_q[p];
    end
  end

  always_ff @(posedge clk) begin
    if (mul_en) begin
      mul_p <= total;
    end
  end

endmodule
