// =============================================================================
// vgm_cache_window_checker.sv : buffer-number table of the window stage
// =============================================================================
module vgm_cache_window_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [BUFNUM_NUM-1:0]                  num_valid_q,
    input logic [BUFNUM_NUM-1:0]                  num_live_q,
    input logic [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] num_base_q,
    input logic [BUFNUM_NUM-1:0][    PITCH_W-1:0] num_pitch_q,
    input logic [           1:0]                  frame_held,
    input logic [           1:0][   BUFNUM_W-1:0] frame_num_q,
    input logic                                   newest_valid_q,
    input logic [  BUFNUM_W-1:0]                  newest_num_q,
    input logic [BUFNUM_NUM-1:0]                  tag_window_num_busy,
    input logic                                   window_tag_num_claim,
    input logic [  BUFNUM_W-1:0]                  window_tag_claim_num,
    input logic                                   window_tag_flip_valid,
    input logic [  BUFNUM_W-1:0]                  window_tag_flip_num
);

  // ---------------------------------------------------------------------------
  // Table entries
  // ---------------------------------------------------------------------------
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < BUFNUM_NUM; i++) begin
      for (int j = i + 1; j < BUFNUM_NUM; j++) begin
        if (num_valid_q[i] && num_valid_q[j] && (num_base_q[i] == num_base_q[j]) &&
            (num_pitch_q[i] == num_pitch_q[j])) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_one_entry_per_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  a_live_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (num_live_q & ~num_valid_q) == '0);

  // A valid entry that a frame in flight or the newest pair names is live, so
  // that a rollover to its buffer takes it with the lines warmed under it
  logic named_not_live;

  always_comb begin
    named_not_live = newest_valid_q && num_valid_q[newest_num_q] && !num_live_q[newest_num_q];
    for (int c = 0; c < 2; c++) begin
      if (frame_held[c] && num_valid_q[frame_num_q[c]] && !num_live_q[frame_num_q[c]]) begin
        named_not_live = 1'b1;
      end
    end
  end

  a_named_entry_live :
  assert property (@(posedge clk) disable iff (!rst_n) !named_not_live);

  // ---------------------------------------------------------------------------
  // Claims and the armed number
  // ---------------------------------------------------------------------------
  a_claim_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_tag_num_claim |-> !tag_window_num_busy[window_tag_claim_num]);

  // A withdrawn buffer's old entry is never announced as the armed number
  a_flip_num_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_tag_flip_valid |-> (num_valid_q[window_tag_flip_num] && num_live_q[window_tag_flip_num]));

endmodule

bind vgm_cache_window vgm_cache_window_checker u_window_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .num_valid_q          (num_valid_q),
    .num_live_q           (num_live_q),
    .num_base_q           (num_base_q),
    .num_pitch_q          (num_pitch_q),
    .frame_held           (frame_held),
    .frame_num_q          (frame_num_q),
    .newest_valid_q       (newest_valid_q),
    .newest_num_q         (newest_num_q),
    .tag_window_num_busy  (tag_window_num_busy),
    .window_tag_num_claim (window_tag_num_claim),
    .window_tag_claim_num (window_tag_claim_num),
    .window_tag_flip_valid(window_tag_flip_valid),
    .window_tag_flip_num  (window_tag_flip_num)
);
