// =============================================================================
// vgm_cache_fill_buffer_checker.sv : fill slot contents against a shadow
// =============================================================================
module vgm_cache_fill_buffer_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rid_fill_we,
    input logic                 rid_fill_half,
    input logic [   SLOT_W-1:0] rid_fill_slot,
    input logic [BEAT_BITS-1:0] rid_fill_wdata,
    input logic                 data_fill_re,
    input logic [   SLOT_W-1:0] data_fill_slot,
    input logic [LINE_BITS-1:0] fill_data_rdata
);

  // The slots have no reset, so the shadow starts empty at time zero and a
  // read is checked only when both beats of its slot have been written. A
  // reset drops a read in flight, whose word is then not checked.
  logic [LINE_BITS-1:0] shadow_q      [SLOT_NUM];
  logic [          1:0] shadow_valid_q[SLOT_NUM];
  logic [LINE_BITS-1:0] expect_q;
  logic                 check_q;

  initial begin
    for (int s = 0; s < SLOT_NUM; s++) begin
      shadow_valid_q[s] = '0;
    end
  end

  always @(posedge clk) begin
    if (rid_fill_we && (32'(rid_fill_slot) < SLOT_NUM)) begin
      shadow_q[rid_fill_slot][rid_fill_half*BEAT_BITS+:BEAT_BITS] <= rid_fill_wdata;
      shadow_valid_q[rid_fill_slot][rid_fill_half]                <= 1'b1;
    end
    if (data_fill_re && (32'(data_fill_slot) < SLOT_NUM)) begin
      expect_q <= shadow_q[data_fill_slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= data_fill_re && (32'(data_fill_slot) < SLOT_NUM) &&
                 (shadow_valid_q[data_fill_slot] == '1);
    end
  end

  a_write_slot :
  assert property (@(posedge clk) rid_fill_we |-> (32'(rid_fill_slot) < SLOT_NUM));

  a_read_slot :
  assert property (@(posedge clk) data_fill_re |-> (32'(data_fill_slot) < SLOT_NUM));

  // A line reads back as its two beats were written
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) check_q |-> (fill_data_rdata == expect_q));

endmodule

bind vgm_cache_fill_buffer vgm_cache_fill_buffer_checker u_fill_buffer_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rid_fill_we    (rid_fill_we),
    .rid_fill_half  (rid_fill_half),
    .rid_fill_slot  (rid_fill_slot),
    .rid_fill_wdata (rid_fill_wdata),
    .data_fill_re   (data_fill_re),
    .data_fill_slot (data_fill_slot),
    .fill_data_rdata(fill_data_rdata)
);
