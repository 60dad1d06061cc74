// =============================================================================
// vgm_fifo.sv : flop-based synchronous FIFO with valid/ready ports
// =============================================================================
module vgm_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned AW   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CW   = $clog2(DEPTH + 1)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push_valid,
  output logic             push_ready,
  input  logic [WIDTH-1:0] push_data,
  output logic             pop_valid,
  input  logic             pop_ready,
  output logic [WIDTH-1:0] pop_data,
  output logic [CW-1:0]    fifo_count
);

  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [AW-1:0]    wr_ptr_q;
  logic [AW-1:0]    rd_ptr_q;
  logic [CW-1:0]    count_q;
  logic             push_fire;
  logic             pop_fire;

  assign push_ready = (count_q != CW'(DEPTH));
  assign pop_valid  = (count_q != '0);
  assign pop_data   = (32'(rd_ptr_q) < DEPTH) ? mem_q[rd_ptr_q] : '0;
  assign fifo_count = count_q;
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  function automatic logic [AW-1:0] ptr_next(input logic [AW-1:0] ptr);
    if (ptr == AW'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (pop_fire) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push_fire && (32'(wr_ptr_q) < DEPTH)) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

endmodule
