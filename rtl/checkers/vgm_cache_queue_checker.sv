// =============================================================================
// vgm_cache_queue_checker.sv : request queue bounds and half access
// =============================================================================
module vgm_cache_queue_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                tag_queue_valid,
    input logic                queue_tag_ready,
    input logic                queue_data_valid,
    input logic                data_queue_pop,
    input logic [QCOUNT_W-1:0] count_q,
    input logic [  QSEQ_W-1:0] head_seq_q,
    input logic [  QSEQ_W-1:0] tail_seq_q,
    input logic [         8:0] rows_q,
    input logic [         3:0] rb_count_q,
    input logic                inflight_q,
    input logic                pr_valid_q,
    input logic                wb_valid_q,
    input logic                pr_write,
    input logic                row_read,
    input logic                write_half,
    input logic                read_half
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tag_queue_valid |-> queue_tag_ready);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) data_queue_pop |-> queue_data_valid);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= QCOUNT_W'(QUEUE_DEPTH));

  a_count_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(count_q) == 32'(rb_count_q) + 2 * 32'(inflight_q) + 2 * 32'(rows_q) +
                    2 * 32'(pr_valid_q) + 32'(wb_valid_q));

  a_seq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    QSEQ_W'(tail_seq_q - head_seq_q) == QSEQ_W'(count_q));

  a_read_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rb_count_q <= 4'd8);

  a_one_access_per_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pr_write && row_read) |-> (write_half != read_half));

endmodule

bind vgm_cache_queue vgm_cache_queue_checker u_queue_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tag_queue_valid (tag_queue_valid),
    .queue_tag_ready (queue_tag_ready),
    .queue_data_valid(queue_data_valid),
    .data_queue_pop  (data_queue_pop),
    .count_q         (count_q),
    .head_seq_q      (head_seq_q),
    .tail_seq_q      (tail_seq_q),
    .rows_q          (rows_q),
    .rb_count_q      (rb_count_q),
    .inflight_q      (inflight_q),
    .pr_valid_q      (pr_valid_q),
    .wb_valid_q      (wb_valid_q),
    .pr_write        (pr_write),
    .row_read        (row_read),
    .write_half      (wrow_q[0]),
    .read_half       (rrow_q[0])
);
