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
    input logic [LINE_ADDR_W-1:0]                 pair_base,
    input logic [    PITCH_W-1:0]                 pair_pitch,
    input logic                                   timing_flip_valid,
    input logic [LINE_ADDR_W-1:0]                 timing_flip_base,
    input logic [    PITCH_W-1:0]                 timing_flip_pitch,
    input logic                                   timing_flip_taken,
    input logic [FRAME_TAG_W-1:0]                 timing_flip_taken_tag,
    input logic [     BAND_W-1:0]                 timing_flip_taken_band,
    input logic                                   timing_frame_start,
    input logic                                   timing_rollover,
    input logic [FRAME_TAG_W-1:0]                 timing_frame_tag,
    input logic                                   issued_valid_q,
    input logic [  BUFNUM_W-1:0]                  issued_num_q,
    input logic                                   roll_take,
    input logic [  BUFNUM_W-1:0]                  roll_pick,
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
    input logic [           1:0]                  frame_rolled_q,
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

  // A valid entry that the newest pair or a frame in flight names is live
  // unless it is withdrawn, so that a rollover to its buffer takes it with
  // the lines warmed under it. A frame number taken at a rollover counts only
  // through the flip buffer, below.
  logic named_not_live;

  function automatic logic current_not_live(input logic [BUFNUM_W-1:0] num);
    return num_valid_q[num] && !num_withdrawn_q[num] && !num_live_q[num];
  endfunction

  always_comb begin
    named_not_live = newest_valid_q && current_not_live(newest_num_q);
    for (int c = 0; c < 2; c++) begin
      if (frame_held[c] && !frame_rolled_q[c] && current_not_live(frame_num_q[c])) begin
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
  // frame at a higher band. Pairs of the frame two before a raster start's
  // frame, until the next rollover, are older than every boundary.
  logic [BUFNUM_NUM-1:0]  older;
  logic                   before_stop_q;
  logic [FRAME_TAG_W-1:0] start_tag_q;
  logic                   pair_before_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_stop_q <= 1'b0;
      start_tag_q   <= '0;
    end else if (timing_frame_start) begin
      before_stop_q <= 1'b1;
      start_tag_q   <= timing_frame_tag;
    end else if (timing_rollover) begin
      before_stop_q <= 1'b0;
    end
  end

  assign pair_before_stop = before_stop_q && (start_tag_q - pair_frame_tag == FRAME_TAG_W'(2));

  function automatic logic older_than(input logic [FRAME_TAG_W-1:0] tag, input logic [BAND_W-1:0] band);
    logic [FRAME_TAG_W-1:0] behind;
    behind = tag - pair_frame_tag;
    return pair_before_stop || (behind == FRAME_TAG_W'(1)) || ((behind == '0) && (band > pair_band));
  endfunction

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      older[n] = older_than(bound_tag_q[n], bound_band_q[n]);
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

  // A raster start leaves no entry that is not withdrawn, and a flip band's
  // issue at most one, its own
  function automatic logic at_most_one(input logic [BUFNUM_NUM-1:0] numbers);
    return (numbers & (numbers - 1'b1)) == '0;
  endfunction

  a_start_withdraws_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_frame_start |=> (num_valid_q & ~num_withdrawn_q) == '0);

  a_flip_issue_withdraws_others :
  assert property (@(posedge clk) disable iff (!rst_n)
    (timing_flip_taken && !timing_frame_start) |=> at_most_one(num_valid_q & ~num_withdrawn_q));

  // Latest withdrawal. A raster start counts as one that keeps no buffer, at
  // band 0 of the frame that the stop's rollover prepared and never ran.
  logic                   latest_valid_q;
  logic [FRAME_TAG_W-1:0] latest_tag_q;
  logic [     BAND_W-1:0] latest_band_q;
  logic                   latest_keeps_q;
  logic [LINE_ADDR_W-1:0] latest_base_q;
  logic [    PITCH_W-1:0] latest_pitch_q;
  logic                   older_than_latest;
  logic                   claim_behind_q;
  logic [   BUFNUM_W-1:0] claim_num_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest_valid_q <= 1'b0;
      latest_tag_q   <= '0;
      latest_band_q  <= '0;
      latest_keeps_q <= 1'b0;
      latest_base_q  <= '0;
      latest_pitch_q <= '0;
    end else if (timing_frame_start) begin
      latest_valid_q <= 1'b1;
      latest_tag_q   <= timing_frame_tag - 1'b1;
      latest_band_q  <= '0;
      latest_keeps_q <= 1'b0;
    end else if (timing_flip_taken) begin
      latest_valid_q <= 1'b1;
      latest_tag_q   <= timing_flip_taken_tag;
      latest_band_q  <= timing_flip_taken_band;
      latest_keeps_q <= 1'b1;
      latest_base_q  <= timing_flip_base;
      latest_pitch_q <= timing_flip_pitch;
    end else if (timing_rollover && (timing_frame_tag - latest_tag_q == FRAME_TAG_W'(2))) begin
      latest_valid_q <= 1'b0;
    end
  end

  assign older_than_latest = latest_valid_q && older_than(latest_tag_q, latest_band_q) &&
                             !(latest_keeps_q && (pair_base == latest_base_q) && (pair_pitch == latest_pitch_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_behind_q <= 1'b0;
      claim_num_q    <= '0;
    end else begin
      claim_behind_q <= pair_claim && older_than_latest;
      claim_num_q    <= window_tag_claim_num;
    end
  end

  // A pair older than the latest withdrawal that claims a number for a
  // withdrawn buffer leaves the entry withdrawn, so arming that buffer again
  // never finds it
  a_older_claim_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n) claim_behind_q |-> num_withdrawn_q[claim_num_q]);

  // An entry is live only if, in the cycle before, the newest pair, a frame
  // in flight, the issued flip or the present flip buffer named it, or a
  // pair not older than the latest withdrawal, a claim or a rollover took it.
  // A replaced flip's entry that nothing else names is therefore no longer
  // live.
  logic [BUFNUM_NUM-1:0] named;
  logic [BUFNUM_NUM-1:0] named_q;

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      named[n] = timing_flip_valid && num_valid_q[n] && (num_base_q[n] == timing_flip_base) &&
                 (num_pitch_q[n] == timing_flip_pitch);
    end
    if (newest_valid_q) named[newest_num_q] = 1'b1;
    if (issued_valid_q) named[issued_num_q] = 1'b1;
    for (int c = 0; c < 2; c++) begin
      if (frame_held[c] && !frame_rolled_q[c]) named[frame_num_q[c]] = 1'b1;
    end
    if (s_load && !older_than_latest) named[num_pick] = 1'b1;
    if (roll_take) named[roll_pick] = 1'b1;
    if (window_tag_num_claim) named[window_tag_claim_num] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      named_q <= '0;
    end else begin
      named_q <= named;
    end
  end

  a_live_entry_named :
  assert property (@(posedge clk) disable iff (!rst_n) (num_live_q & ~named_q) == '0);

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
    .pair_base            (pair.src.base),
    .pair_pitch           (pair.src.pitch),
    .timing_flip_valid    (timing_flip_valid),
    .timing_flip_base     (timing_flip_src.base),
    .timing_flip_pitch    (timing_flip_src.pitch),
    .timing_flip_taken    (timing_flip_taken),
    .timing_flip_taken_tag(timing_flip_taken_tag),
    .timing_flip_taken_band(timing_flip_taken_band),
    .timing_frame_start   (timing_frame_start),
    .timing_rollover      (timing_rollover),
    .timing_frame_tag     (timing_frame_tag),
    .issued_valid_q       (issued_valid_q),
    .issued_num_q         (issued_num_q),
    .roll_take            (roll_take),
    .roll_pick            (roll_pick),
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
    .frame_rolled_q       (frame_rolled_q),
    .frame_num_q          (frame_num_q),
    .newest_valid_q       (newest_valid_q),
    .newest_num_q         (newest_num_q),
    .tag_window_num_busy  (tag_window_num_busy),
    .window_tag_num_claim (window_tag_num_claim),
    .window_tag_claim_num (window_tag_claim_num),
    .window_tag_flip_valid(window_tag_flip_valid),
    .window_tag_flip_num  (window_tag_flip_num)
);
