// =============================================================================
// vgm_cache_free_ring.sv : free list of read IDs or fill slots
// =============================================================================
module vgm_cache_free_ring
  import vgm_cache_pkg::*;
#(
    parameter  int unsigned ENTRY_NUM = 128,  // ring length, a multiple of four
    parameter  int unsigned FREE_NUM  = 128,  // IDs 0 to FREE_NUM - 1 free after reset
    parameter  int unsigned ID_W      = 7,
    parameter  int unsigned COUNT_W   = 8,
    localparam int unsigned INDEX_W   = $clog2(ENTRY_NUM)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [         2:0]            ring_take,
    input  logic                           ring_push,
    input  logic [    ID_W-1:0]            ring_push_id,
    output logic [ COUNT_W-1:0]            ring_count,
    output logic [BANK_NUM-1:0][ID_W-1:0] ring_offer
);

  logic [ENTRY_NUM-1:0][   ID_W-1:0] ring_q;
  logic [  INDEX_W-1:0]              head_q;
  logic [  COUNT_W-1:0]              count_q;
  logic [ BANK_NUM-1:0][   ID_W-1:0] column;

  // ---------------------------------------------------------------------------
  // Offered IDs
  // ---------------------------------------------------------------------------
  // The r-th allocation of a cycle takes the ID r places after the head. The
  // four positions from the head lie in four columns, so each column is read
  // at one row only.
  always_comb begin
    for (int j = 0; j < BANK_NUM; j++) begin
      column[j] = (int'(head_q) < ENTRY_NUM) ?
          ring_q[INDEX_W'(ring_column(int'(head_q), j, ENTRY_NUM))] : '0;
    end
    for (int r = 0; r < BANK_NUM; r++) begin
      ring_offer[r] = column[head_q[BANK_W-1:0]+BANK_W'(r)];
    end
  end

  // ---------------------------------------------------------------------------
  // Take and return
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRY_NUM; i++) begin
        ring_q[i] <= ID_W'(i);
      end
      head_q  <= '0;
      count_q <= COUNT_W'(FREE_NUM);
    end else begin
      head_q  <= INDEX_W'(ring_add(int'(head_q), int'(ring_take), ENTRY_NUM));
      count_q <= count_q - COUNT_W'(ring_take) + COUNT_W'(ring_push);
      if (ring_push && (ring_add(int'(head_q), int'(count_q), ENTRY_NUM) < ENTRY_NUM)) begin
        ring_q[INDEX_W'(ring_add(int'(head_q), int'(count_q), ENTRY_NUM))] <= ring_push_id;
      end
    end
  end

  assign ring_count = count_q;

endmodule
