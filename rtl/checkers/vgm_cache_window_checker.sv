// =============================================================================
// vgm_cache_window_checker.sv : buffer-number table of the window stage
// =============================================================================
module vgm_cache_window_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   pair_valid,
    input logic [FRAME_TAG_W-1:0]                 pair_frame_tag,
    input logic [     BAND_W-1:0]                 pair_band,
    input logic                                   s_load,
    input logic                                   num_hit,
    input logic                                   pair_claim,
    input logic [  BUFNUM_W-1:0]                  num_pick,
    input logic [BUFNUM_NUM-1:0]                  num_valid_q,
    input logic [BUFNUM_NUM-1:0]                  num_live_q,
    input logic [BUFNUM_NUM-1:0]                  num_withdrawn_q,
    input logic [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] num_base_q,
    input logic [BUFNUM_NUM-1:0][    PITCH_W-1:0] num_pitch_q,
    input logic [BUFNUM_NUM-1:0][FRAME_TAG_W-1:0] bound_tag_q,
    input logic [BUFNUM_NUM-1:0][     BAND_W-1:0] bound_band_q,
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
  logic current_duplicate;

  always_comb begin
    duplicate         = 1'b0;
    current_duplicate = 1'b0;
    for (int i = 0; i < BUFNUM_NUM; i++) begin
      for (int j = i + 1; j < BUFNUM_NUM; j++) begin
        if (num_valid_q[i] && num_valid_q[j] && (num_base_q[i] == num_base_q[j]) &&
            (num_pitch_q[i] == num_pitch_q[j])) begin
          duplicate = 1'b1;
          if (!num_withdrawn_q[i] && !num_withdrawn_q[j]) begin
            current_duplicate = 1'b1;
          end
        end
      end
    end
  end

  // A buffer has at most one entry that is not withdrawn
  a_one_current_entry_per_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) !current_duplicate);

  a_live_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (num_live_q & ~num_valid_q) == '0);

  a_withdrawn_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (num_withdrawn_q & ~num_valid_q) == '0);

  a_withdrawn_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) (num_withdrawn_q & num_live_q) == '0);

  // A valid entry that a frame in flight or the newest pair names is live
  // unless it is withdrawn, so that a rollover to its buffer takes it with
  // the lines warmed under it
  logic named_not_live;

  function automatic logic current_not_live(input logic [BUFNUM_W-1:0] num);
    return num_valid_q[num] && !num_withdrawn_q[num] && !num_live_q[num];
  endfunction

  always_comb begin
    named_not_live = newest_valid_q && current_not_live(newest_num_q);
    for (int c = 0; c < 2; c++) begin
      if (frame_held[c] && current_not_live(frame_num_q[c])) begin
        named_not_live = 1'b1;
      end
    end
  end

  a_named_current_entry_live :
  assert property (@(posedge clk) disable iff (!rst_n) !named_not_live);

  // ---------------------------------------------------------------------------
  // Boundaries
  // ---------------------------------------------------------------------------
  // A pair is older than a boundary one frame ahead of it, or in its own
  // frame at a higher band
  logic [BUFNUM_NUM-1:0] older;

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      logic [FRAME_TAG_W-1:0] behind;
      behind   = bound_tag_q[n] - pair_frame_tag;
      older[n] = (behind == FRAME_TAG_W'(1)) ||
                 ((behind == '0) && (bound_band_q[n] > pair_band));
    end
  end

  // A pair hits a withdrawn entry only if it is older than the boundary
  a_withdrawn_hit_by_older :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_load && num_hit && num_withdrawn_q[num_pick]) |-> older[num_pick]);

  // A pair at or after the boundary drops the entry, unless it claims the
  // number in that cycle
  for (genvar n = 0; n < BUFNUM_NUM; n++) begin : g_passed
    a_withdrawn_dropped_when_passed :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pair_valid && num_withdrawn_q[n] && !older[n] &&
       !(window_tag_num_claim && (window_tag_claim_num == BUFNUM_W'(n)))) |=> !num_valid_q[n]);
  end

  // ---------------------------------------------------------------------------
  // Claims and the armed number
  // ---------------------------------------------------------------------------
  a_claim_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_tag_num_claim |-> !tag_window_num_busy[window_tag_claim_num]);

  // Only a pair with no other free number claims a withdrawn entry
  a_claim_not_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
    (window_tag_num_claim && !pair_claim) |-> !num_withdrawn_q[window_tag_claim_num]);

  // A withdrawn buffer's old entry is never announced as the armed number
  a_flip_num_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_tag_flip_valid |-> (num_valid_q[window_tag_flip_num] && num_live_q[window_tag_flip_num]));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_withdrawn_hit :
  cover property (@(posedge clk) disable iff (!rst_n) s_load && num_hit && num_withdrawn_q[num_pick]);

  c_withdrawn_claimed :
  cover property (@(posedge clk) disable iff (!rst_n) pair_claim && num_withdrawn_q[num_pick]);

  c_two_entries_one_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) duplicate);

endmodule

bind vgm_cache_window vgm_cache_window_checker u_window_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pair_valid           (pair_valid),
    .pair_frame_tag       (pair.tag.frame_tag),
    .pair_band            (pair.tag.line[LINE_W-1:LINE_IN_BAND_W]),
    .s_load               (s_load),
    .num_hit              (num_hit),
    .pair_claim           (pair_claim),
    .num_pick             (num_pick),
    .num_valid_q          (num_valid_q),
    .num_live_q           (num_live_q),
    .num_withdrawn_q      (num_withdrawn_q),
    .num_base_q           (num_base_q),
    .num_pitch_q          (num_pitch_q),
    .bound_tag_q          (bound_tag_q),
    .bound_band_q         (bound_band_q),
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
