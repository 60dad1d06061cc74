// =============================================================================
// vgm_cache_write_queue_checker.sv : write queue bounds and array port use
// =============================================================================
module vgm_cache_write_queue_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 data_wq_push,
    input logic                                 data_wq_free,
    input logic                                 wq_data_free_valid,
    input logic [     COUNT_W-1:0]              count_q,
    input logic [NUM_CHANNELS-1:0][COUNT_W-1:0] written_q,
    input logic [NUM_CHANNELS-1:0]              data_wq_read,
    input logic [NUM_CHANNELS-1:0]              wq_array_we
);

  // The data stage reads a line from the fill buffer only with room for it
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) data_wq_push |-> (count_q < COUNT_W'(DEPTH)));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(DEPTH));

  a_free_ready :
  assert property (@(posedge clk) disable iff (!rst_n) data_wq_free |-> wq_data_free_valid);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_written_bound :
    assert property (@(posedge clk) disable iff (!rst_n) written_q[c] <= count_q);

    // One port: a channel writes only in a cycle its array is not read
    a_write_idle_port :
    assert property (@(posedge clk) disable iff (!rst_n) wq_array_we[c] |-> !data_wq_read[c]);
  end

endmodule

bind vgm_cache_write_queue vgm_cache_write_queue_checker #(
    .DEPTH(DEPTH)
) u_write_queue_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .data_wq_push      (data_wq_push),
    .data_wq_free      (data_wq_free),
    .wq_data_free_valid(wq_data_free_valid),
    .count_q           (count_q),
    .written_q         (written_q),
    .data_wq_read      (data_wq_read),
    .wq_array_we       (wq_array_we)
);
