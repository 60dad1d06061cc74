// =============================================================================
// vgm_cache_issue_queue.sv : allocations waiting for their fill address
// =============================================================================
module vgm_cache_issue_queue
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter  type         data_t  = logic,
    parameter  int unsigned DEPTH   = 128,    // a multiple of four
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic  [BANK_NUM-1:0]                 queue_push,
    input  logic  [BANK_NUM-1:0][   BANK_W-1:0]  queue_push_rank,
    input  logic  [BANK_NUM-1:0][READ_ID_W-1:0]  queue_push_rid,
    input  data_t [BANK_NUM-1:0]                 queue_push_data,
    input  logic                                 queue_pop,
    output logic                [READ_ID_W-1:0]  queue_head_rid,
    output data_t                                queue_head_data,
    output logic                [  COUNT_W-1:0]  queue_count
);

  typedef struct packed {
    logic [READ_ID_W-1:0] rid;
    data_t                data;
  } entry_t;

  logic   [   DEPTH-1:0][READ_ID_W-1:0] rid_q;
  data_t  [   DEPTH-1:0]                data_q;
  logic   [ INDEX_W-1:0]                head_q;
  logic   [ COUNT_W-1:0]                count_q;
  logic   [ INDEX_W-1:0]                tail;
  logic   [         2:0]                push_count;
  entry_t [BANK_NUM-1:0]                lane_entry;
  logic   [BANK_NUM-1:0]                column_we;
  entry_t [BANK_NUM-1:0]                column_entry;
  logic   [BANK_NUM-1:0][  INDEX_W-1:0] column_index;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always_comb begin
    push_count = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      push_count = push_count + 3'(queue_push[b]);
    end
  end

  assign tail = INDEX_W'(ring_add(int'(head_q), int'(count_q), DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= INDEX_W'(ring_add(int'(head_q), int'(queue_pop), DEPTH));
      count_q <= count_q + COUNT_W'(push_count) - COUNT_W'(queue_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // The pushes of a cycle take consecutive positions from the tail, so each
  // column of four is written by one push at most.
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      lane_entry[b].rid  = queue_push_rid[b];
      lane_entry[b].data = queue_push_data[b];
    end
    for (int j = 0; j < BANK_NUM; j++) begin
      column_index[j] = INDEX_W'(ring_column(int'(tail), j, DEPTH));
    end
  end

  vgm_cache_column_write #(
      .entry_t(entry_t)
  ) u_column_write (
      .lane_valid  (queue_push),
      .lane_rank   (queue_push_rank),
      .lane_entry  (lane_entry),
      .write_column(tail[BANK_W-1:0]),
      .column_we   (column_we),
      .column_entry(column_entry)
  );

  always_ff @(posedge clk) begin
    for (int j = 0; j < BANK_NUM; j++) begin
      if (column_we[j]) begin
        rid_q[column_index[j]]  <= column_entry[j].rid;
        data_q[column_index[j]] <= column_entry[j].data;
      end
    end
  end

  assign queue_head_rid  = rid_q[head_q];
  assign queue_head_data = data_q[head_q];
  assign queue_count     = count_q;

endmodule
