// =============================================================================
// vgm_cache_window.sv : footprint clamp, buffer numbers, channel windows
// =============================================================================
module vgm_cache_window
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // pixel pairs
    input  logic                                           pair_valid,
    output logic                                           pair_ready,
    input  coord_pair_t                                    pair,
    // armed flip
    input  logic                                           timing_flip_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A buffer is named by its base and pitch, the other fields are not needed
    input  src_desc_t                                      timing_flip_src,
    // job issue of the flip band
    input  logic                                           timing_flip_taken,
    input  logic        [FRAME_TAG_W-1:0]                  timing_flip_taken_tag,
    input  logic        [     BAND_W-1:0]                  timing_flip_taken_band,
    // raster start or rollover, and the buffer of the next frame's band 0
    input  logic                                           timing_frame_start,
    input  logic                                           timing_rollover,
    input  logic        [FRAME_TAG_W-1:0]                  timing_frame_tag,
    input  src_desc_t                                      timing_frame_src,
    /* verilator lint_on UNUSEDSIGNAL */
    // frame tag of the probe offered to the tag stage
    input  logic        [FRAME_TAG_W-1:0]                  prefetch_window_probe_frame,
    // buffer numbers
    input  logic        [ BUFNUM_NUM-1:0]                  tag_window_num_busy,
    output logic                                           window_tag_num_claim,
    output logic        [   BUFNUM_W-1:0]                  window_tag_claim_num,
    output logic        [ BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] window_rid_num_base,
    output logic        [ BUFNUM_NUM-1:0][    PITCH_W-1:0] window_rid_num_pitch,
    output logic                                           window_tag_newest_valid,
    output logic        [   BUFNUM_W-1:0]                  window_tag_newest_num,
    output logic                                           window_tag_flip_valid,
    output logic        [   BUFNUM_W-1:0]                  window_tag_flip_num,
    // window requests
    output logic                                           win_valid,
    input  logic                                           win_ready,
    output win_req_t                                       win
);

  localparam int unsigned CW = 12;  // clamped texel index

  typedef struct packed {
    logic [CW-1:0]     cx0;
    logic [CW-1:0]     cx1;
    logic [CW-1:0]     cy0;
    logic [CW-1:0]     cy1;
    logic [3:0]        outside;
    logic [FRAC_W-1:0] fx;
    logic [FRAC_W-1:0] fy;
    logic              lookup;
    logic              skip;
  } footprint_t;

  // ---------------------------------------------------------------------------
  // Footprint clamp and border flags
  // ---------------------------------------------------------------------------
  footprint_t [FOOTPRINTS-1:0] fp_in;

  function automatic logic [CW-1:0] clamp_index(input logic signed [16:0] index,
                                                input logic [LINE_W-1:0] size);
    if (index < 0) begin
      return '0;
    end
    if (index >= $signed({5'b0, size})) begin
      return CW'(size - 1'b1);
    end
    return index[CW-1:0];
  endfunction

  function automatic logic is_outside(input logic signed [16:0] index,
                                      input logic [LINE_W-1:0] size);
    return (index < 0) || (index >= $signed({5'b0, size}));
  endfunction

  always_comb begin
    for (int f = 0; f < FOOTPRINTS; f++) begin
      logic signed [16:0] x0;
      logic signed [16:0] x1;
      logic signed [16:0] y0;
      logic signed [16:0] y1;
      logic               out_x0;
      logic               out_x1;
      logic               out_y0;
      logic               out_y1;

      x0           = 17'($signed(pair.coord[f].u[COORD_W-1:FRAC_W]));
      y0           = 17'($signed(pair.coord[f].v[COORD_W-1:FRAC_W]));
      x1           = x0 + 17'sd1;
      y1           = y0 + 17'sd1;
      out_x0       = is_outside(x0, pair.src.width);
      out_x1       = is_outside(x1, pair.src.width);
      out_y0       = is_outside(y0, pair.src.height);
      out_y1       = is_outside(y1, pair.src.height);

      fp_in[f].cx0 = clamp_index(x0, pair.src.width);
      fp_in[f].cx1 = clamp_index(x1, pair.src.width);
      fp_in[f].cy0 = clamp_index(y0, pair.src.height);
      fp_in[f].cy1 = clamp_index(y1, pair.src.height);
      fp_in[f].fx  = pair.coord[f].u[FRAC_W-1:0];
      fp_in[f].fy  = pair.coord[f].v[FRAC_W-1:0];
      if (pair.src.border_mode) begin
        fp_in[f].outside = {out_x1 | out_y1, out_x0 | out_y1, out_x1 | out_y0, out_x0 | out_y0};
      end else begin
        fp_in[f].outside = '0;
      end
      fp_in[f].skip   = pair.chan_valid[f] && (fp_in[f].outside == 4'b1111);
      fp_in[f].lookup = pair.chan_valid[f] && (fp_in[f].outside != 4'b1111);
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer number table
  // ---------------------------------------------------------------------------
  // The number of the armed flip buffer is claimed as soon as the flip is
  // armed, and the buffer of the next frame's band 0 at its rollover, so
  // probes can allocate before the first pair of either arrives.
  localparam int unsigned FRAME_COPIES = 2;

  logic [  BUFNUM_NUM-1:0]                  num_valid_q;
  logic [  BUFNUM_NUM-1:0]                  num_live_q;
  logic [  BUFNUM_NUM-1:0]                  num_withdrawn_q;
  logic [  BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] num_base_q;
  logic [  BUFNUM_NUM-1:0][    PITCH_W-1:0] num_pitch_q;
  logic [  BUFNUM_NUM-1:0]                  num_match;
  logic [  BUFNUM_NUM-1:0]                  old_match;
  logic [  BUFNUM_NUM-1:0]                  flip_match;
  logic [  BUFNUM_NUM-1:0]                  roll_match;
  logic [  BUFNUM_NUM-1:0]                  num_free;
  logic [  BUFNUM_NUM-1:0]                  pair_open;
  logic [  BUFNUM_NUM-1:0]                  pair_free;
  logic [  BUFNUM_NUM-1:0]                  roll_free;
  logic [  BUFNUM_NUM-1:0]                  flip_free;
  logic                                     num_hit;
  logic                                     old_hit;
  logic                                     flip_hit;
  logic                                     roll_hit;
  logic                                     pair_any_free;
  logic                                     pair_any_current;
  logic                                     roll_any_free;
  logic                                     flip_any_free;
  logic [    BUFNUM_W-1:0]                  match_index;
  logic [    BUFNUM_W-1:0]                  old_hit_index;
  logic [    BUFNUM_W-1:0]                  num_hit_index;
  logic [    BUFNUM_W-1:0]                  flip_hit_index;
  logic [    BUFNUM_W-1:0]                  roll_hit_index;
  logic [    BUFNUM_W-1:0]                  pair_free_index;
  logic [    BUFNUM_W-1:0]                  pair_open_index;
  logic [    BUFNUM_W-1:0]                  pair_current_index;
  logic [    BUFNUM_W-1:0]                  roll_free_index;
  logic [    BUFNUM_W-1:0]                  flip_free_index;
  logic [    BUFNUM_W-1:0]                  num_pick;
  logic [    BUFNUM_W-1:0]                  roll_pick;
  logic                                     pair_claim;
  logic                                     roll_claim;
  logic                                     flip_claim;
  logic                                     roll_take;
  logic                                     newest_valid_q;
  logic [    BUFNUM_W-1:0]                  newest_num_q;
  logic [  BUFNUM_NUM-1:0]                  num_held;
  logic [  BUFNUM_NUM-1:0]                  num_drop;
  logic [  BUFNUM_NUM-1:0]                  num_busy;
  logic [  BUFNUM_NUM-1:0]                  num_named;
  logic [  BUFNUM_NUM-1:0]                  num_flip_kept;
  logic [  BUFNUM_NUM-1:0]                  num_issued;
  logic [  BUFNUM_NUM-1:0]                  flip_names;
  logic [  BUFNUM_NUM-1:0]                  num_load_holds;
  logic [  BUFNUM_NUM-1:0]                  num_claimed;
  logic [  BUFNUM_NUM-1:0]                  num_loaded;
  logic [  BUFNUM_NUM-1:0]                  num_valid_next;
  logic [  BUFNUM_NUM-1:0]                  num_withdrawn_next;
  logic [  BUFNUM_NUM-1:0]                  num_withdrawn_kept;
  logic [  BUFNUM_NUM-1:0]                  num_mark;

  // Boundary of a withdrawn entry, the flip band that withdrew it
  logic [  BUFNUM_NUM-1:0][FRAME_TAG_W-1:0] bound_tag_q;
  logic [  BUFNUM_NUM-1:0][     BAND_W-1:0] bound_band_q;
  logic [      BAND_W-1:0]                  pair_band;
  logic [  BUFNUM_NUM-1:0]                  pair_older;
  logic [  BUFNUM_NUM-1:0]                  pair_passed;

  // Latest withdrawal, a flip band or a raster start, and the buffer of the
  // flip band, which it does not withdraw
  logic                                     last_valid_q;
  logic [ FRAME_TAG_W-1:0]                  last_tag_q;
  logic [      BAND_W-1:0]                  last_band_q;
  logic                                     last_keeps_q;
  logic [ LINE_ADDR_W-1:0]                  last_base_q;
  logic [     PITCH_W-1:0]                  last_pitch_q;
  logic                                     pair_behind;
  logic                                     prestart_valid_q;
  logic                                     pair_prestart;
  logic                                     withdraw;
  logic [ FRAME_TAG_W-1:0]                  withdraw_tag;
  logic [      BAND_W-1:0]                  withdraw_band;

  // Number of a flip that has issued, until its band's first pair is loaded
  logic                                     issued_valid_q;
  logic [    BUFNUM_W-1:0]                  issued_num_q;
  logic                                     issue_num_valid;
  logic [    BUFNUM_W-1:0]                  issue_num;
  logic                                     flip_valid_q;
  logic [    BUFNUM_W-1:0]                  flip_num_q;

  // Next frame's buffer, held until it has a number
  logic                                     roll_start_q;
  logic                                     roll_frame_q;
  logic [ FRAME_TAG_W-1:0]                  roll_tag_q;
  logic [ LINE_ADDR_W-1:0]                  roll_base_q;
  logic [     PITCH_W-1:0]                  roll_pitch_q;
  logic                                     roll_waiting;
  logic [ FRAME_TAG_W-1:0]                  lapse_tag;
  logic                                     roll_start_left;
  logic                                     roll_frame_left;

  // Buffer number per frame in flight, selected by frame tag bit 0
  logic [FRAME_COPIES-1:0]                  frame_known_q;
  logic [FRAME_COPIES-1:0]                  frame_valid_q;
  logic [FRAME_COPIES-1:0][FRAME_TAG_W-1:0] frame_tag_q;
  logic [FRAME_COPIES-1:0][   BUFNUM_W-1:0] frame_num_q;
  logic [FRAME_COPIES-1:0]                  frame_rolled_q;
  logic [FRAME_COPIES-1:0]                  frame_held;
  logic                                     pair_copy;
  logic                                     roll_copy;
  logic                                     probe_copy;
  logic                                     pair_next_held;

  logic                                     s_valid_q;
  logic [    BUFNUM_W-1:0]                  s_num_q;
  logic                                     s_load;

  assign pair_copy  = pair.tag.frame_tag[0];
  assign roll_copy  = roll_tag_q[0];
  assign probe_copy = prefetch_window_probe_frame[0];
  assign pair_band  = pair.tag.line[LINE_W-1:LINE_IN_BAND_W];

  assign roll_waiting = roll_start_q || roll_frame_q;
  assign lapse_tag    = roll_tag_q + FRAME_TAG_W'(2);

  always_comb begin
    for (int c = 0; c < FRAME_COPIES; c++) begin
      frame_held[c] = frame_known_q[c] && frame_valid_q[c];
    end
  end

  // A pair may not claim the number of the frame after its own
  assign pair_next_held = frame_held[!pair_copy] &&
                          (frame_tag_q[!pair_copy] == pair.tag.frame_tag + 1'b1);

  // Table entry num names the buffer of this base and pitch
  function automatic logic names_buffer(input int unsigned num, input logic [LINE_ADDR_W-1:0] base,
                                        input logic [PITCH_W-1:0] pitch);
    return num_valid_q[num] && (num_base_q[num] == base) && (num_pitch_q[num] == pitch);
  endfunction

  // Found flag and index of the lowest set bit
  function automatic logic [BUFNUM_W:0] first_number(input logic [BUFNUM_NUM-1:0] numbers);
    logic [BUFNUM_W:0] first;
    first = '0;
    for (int n = BUFNUM_NUM - 1; n >= 0; n--) begin
      if (numbers[n]) begin
        first = {1'b1, BUFNUM_W'(n)};
      end
    end
    return first;
  endfunction

  // Pair against a boundary. A pair of the frame before the boundary's, or of
  // an earlier band of the same frame, is older. A frame two behind counts as
  // not older, except the frame before a stop, whose pairs can still come
  // after the raster start and are older than every boundary since. Until the
  // first rollover after the start, that frame's tag is two behind the start's.
  assign pair_prestart = prestart_valid_q && (pair.tag.frame_tag == lapse_tag);

  function automatic logic pair_before(input logic [FRAME_TAG_W-1:0] tag, input logic [BAND_W-1:0] band);
    return pair_prestart || (pair.tag.frame_tag + 1'b1 == tag) || ((pair.tag.frame_tag == tag) && (pair_band < band));
  endfunction

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      pair_older[n]  = pair_before(bound_tag_q[n], bound_band_q[n]);
      pair_passed[n] = pair_valid && num_withdrawn_q[n] && !pair_older[n];
    end
  end

  // A pair older than the latest withdrawal reads a buffer that the withdrawal
  // withdrew, unless it reads the flip band's own buffer. Such a pair holds no
  // entry and sets neither the newest nor a frame's number.
  assign pair_behind = last_valid_q && pair_before(last_tag_q, last_band_q) &&
                       !(last_keeps_q && (pair.src.base == last_base_q) && (pair.src.pitch == last_pitch_q));

  // Free numbers per claimant. A number that a frame or the newest pair still
  // names is kept from the claims of a rollover and a flip, because probes of
  // that frame would otherwise read the new buffer under it, and so is the
  // number a waiting rollover hits. The number that the waiting pair hits and
  // the number of an issued flip are kept from every claim, because a pair
  // loaded with that number in the cycle of the claim would read the new
  // buffer's lines. A withdrawn entry is kept for the older pairs of its
  // buffer, and a pair claims it only when no other number is free. Pairs
  // behind that pair may be the ones that would drop it, so waiting for it
  // could hold the input for ever. Older pairs of its buffer then claim a
  // number of their own and fetch their tiles again.
  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      logic newest_held;
      logic frame_named;
      logic frame_holds;
      logic other_named;
      logic pair_names;
      logic pair_hits;
      logic claimable;

      flip_names[n] = timing_flip_valid && names_buffer(n, timing_flip_src.base, timing_flip_src.pitch);
      newest_held = newest_valid_q && (newest_num_q == BUFNUM_W'(n));
      frame_named = 1'b0;
      frame_holds = 1'b0;
      for (int c = 0; c < FRAME_COPIES; c++) begin
        frame_named = frame_named || (frame_held[c] && (frame_num_q[c] == BUFNUM_W'(n)));
        frame_holds = frame_holds || (frame_held[c] && (frame_num_q[c] == BUFNUM_W'(n)) &&
                                      (!frame_rolled_q[c] || flip_names[n]));
      end
      other_named = frame_held[!roll_copy] && (frame_num_q[!roll_copy] == BUFNUM_W'(n));

      pair_names = names_buffer(n, pair.src.base, pair.src.pitch);
      num_match[n] = pair_names && (!num_withdrawn_q[n] || pair_older[n]);
      old_match[n] = pair_names && num_withdrawn_q[n] && pair_older[n];
      flip_match[n] = flip_names[n] && num_live_q[n];
      roll_match[n] = num_live_q[n] && names_buffer(n, roll_base_q, roll_pitch_q);
      pair_hits = pair_valid && num_match[n];
      num_issued[n] = issued_valid_q && (issued_num_q == BUFNUM_W'(n));
      num_flip_kept[n] = (flip_valid_q && (flip_num_q == BUFNUM_W'(n))) || num_issued[n];
      num_busy[n] = tag_window_num_busy[n] || (s_valid_q && (s_num_q == BUFNUM_W'(n)));
      num_named[n] = newest_held || frame_holds;
      claimable = !num_busy[n] && !flip_match[n] && !num_flip_kept[n] && !pair_hits;
      num_free[n] = claimable && !num_withdrawn_q[n];
      pair_open[n] = claimable && !(pair_next_held && (frame_num_q[!pair_copy] == BUFNUM_W'(n)));
      pair_free[n] = pair_open[n] && !num_withdrawn_q[n];
      // A raster start replaces every earlier value, so it keeps none
      roll_free[n] = num_free[n] && (roll_start_q || !(newest_held || other_named));
      flip_free[n] = num_free[n] && !newest_held && !frame_named && !(roll_waiting && roll_match[n]);
    end
  end

  // First match per search. A pair older than a boundary takes the withdrawn
  // entry of its buffer ahead of a newer one.
  assign {num_hit, match_index}                 = first_number(num_match);
  assign {old_hit, old_hit_index}               = first_number(old_match);
  assign {flip_hit, flip_hit_index}             = first_number(flip_match);
  assign {roll_hit, roll_hit_index}             = first_number(roll_match);
  assign {pair_any_free, pair_open_index}       = first_number(pair_open);
  assign {pair_any_current, pair_current_index} = first_number(pair_free);
  assign {roll_any_free, roll_free_index}       = first_number(roll_free);
  assign {flip_any_free, flip_free_index}       = first_number(flip_free);

  assign num_hit_index   = old_hit ? old_hit_index : match_index;
  assign pair_free_index = pair_any_current ? pair_current_index : pair_open_index;
  assign num_pick        = num_hit ? num_hit_index : pair_free_index;
  assign roll_pick       = roll_hit ? roll_hit_index : roll_free_index;

  assign window_rid_num_base  = num_base_q;
  assign window_rid_num_pitch = num_pitch_q;

  // Withdrawn buffers. At the job issue of a flip band every valid entry but
  // the flip's own is withdrawn, with that band as its boundary. A withdrawn
  // entry is never live, so a flip or rollover to its buffer claims a new
  // number, and only a pair older than the boundary takes it. The first pair
  // at or after the boundary drops it as soon as it waits at the input,
  // because pairs arrive in band order. It is dropped once a rollover has
  // prepared the second frame after its boundary's, so a frame tag that has
  // wrapped is never taken as older.
  //
  // Any other entry stays live while the present flip buffer, the issued
  // flip, a frame copy set by a pair or the newest pair holds it. A raster
  // start holds the number it takes in the cycle of the take, a cycle before
  // the newest number shows it, and a pair loaded with an entry makes it
  // live. A rollover's number holds only while the armed flip names it,
  // because a replaced flip's buffer is read by no band and the renderer may
  // write it. The current buffer's number is held by its pairs. A pair older
  // than the latest withdrawal holds nothing, because its band may end
  // without a later pair. A flip or rollover to the buffer of an entry that
  // is neither live nor withdrawn drops the entry, so a replaced flip that is
  // armed again claims a new number. A raster start drops every entry,
  // because the buffer may have been written while the eye was stopped.
  // Numbers still busy stay unclaimable, so fills of the pairs from before
  // the start keep their base and pitch.
  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      logic stale;
      logic expired;

      num_loaded[n] = s_load && (num_pick == BUFNUM_W'(n));
      num_load_holds[n] = num_loaded[n] && !pair_behind;
      num_held[n] = num_load_holds[n] || num_named[n] ||
                    (roll_take && (roll_pick == BUFNUM_W'(n)) && (roll_start_q || flip_names[n])) ||
                    (flip_hit && (flip_hit_index == BUFNUM_W'(n))) || num_issued[n];

      stale = !num_live_q[n] && !num_withdrawn_q[n] && !num_loaded[n] &&
              (flip_names[n] || (roll_waiting && names_buffer(n, roll_base_q, roll_pitch_q)));
      expired = num_withdrawn_q[n] && (bound_tag_q[n] == lapse_tag);

      num_drop[n] = timing_frame_start || stale || pair_passed[n] || expired;
    end
  end

  // The issued flip keeps the number it hits or claims in the issue cycle. A
  // flip that issues without one withdraws every entry.
  assign issue_num_valid = flip_hit || flip_claim;
  assign issue_num       = flip_hit ? flip_hit_index : flip_free_index;

  // Only a pair from before the start or a flip that the start ends can claim
  // in a raster start's cycle, so those claims are withdrawn
  always_comb begin
    num_claimed = '0;
    if (window_tag_num_claim) begin
      num_claimed[window_tag_claim_num] = 1'b1;
    end
    num_valid_next = (num_valid_q & ~num_drop) | num_claimed;

    num_mark = '0;
    if (timing_frame_start) begin
      num_mark = num_claimed;
    end else if (timing_flip_taken) begin
      num_mark = num_valid_next;
      if (issue_num_valid) begin
        num_mark[issue_num] = 1'b0;
      end
    end else if (pair_claim && pair_behind) begin
      num_mark[pair_free_index] = 1'b1;
    end
    num_withdrawn_kept = num_withdrawn_q & ~num_drop & ~num_claimed;
    num_withdrawn_next = num_withdrawn_kept | num_mark;
  end

  // Number of the probe's frame. A frame whose rollover or pairs were never
  // seen takes the newest pair's number.
  always_comb begin
    if (frame_known_q[probe_copy] && (frame_tag_q[probe_copy] == prefetch_window_probe_frame)) begin
      window_tag_newest_valid = frame_valid_q[probe_copy];
      window_tag_newest_num   = frame_num_q[probe_copy];
    end else begin
      window_tag_newest_valid = newest_valid_q;
      window_tag_newest_num   = newest_num_q;
    end
  end

  // The armed number goes to the tag stage a cycle late, which keeps the
  // compare of the flip buffer against the table off the probe handshake. A
  // raster start withdraws the armed number with the flip.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_valid_q <= 1'b0;
      flip_num_q   <= '0;
    end else begin
      flip_valid_q <= flip_hit && !timing_frame_start;
      flip_num_q   <= flip_hit_index;
    end
  end

  // An issued flip keeps its number until its band's pairs arrive, so that
  // the lines warmed by its probes are still found
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid_q <= 1'b0;
      issued_num_q   <= '0;
    end else if (timing_frame_start) begin
      issued_valid_q <= 1'b0;
    end else if (timing_flip_taken) begin
      issued_valid_q <= issue_num_valid;
      issued_num_q   <= issue_num;
    end else if (s_load && (num_pick == issued_num_q)) begin
      issued_valid_q <= 1'b0;
    end
  end

  assign window_tag_flip_valid = flip_valid_q;
  assign window_tag_flip_num   = flip_num_q;

  // ---------------------------------------------------------------------------
  // Pair register and split state
  // ---------------------------------------------------------------------------
  footprint_t [FOOTPRINTS-1:0] s_fp_q;
  pair_tag_t                   s_tag_q;
  logic       [FOOTPRINTS-1:0] s_chan_valid_q;
  logic       [     RGB_W-1:0] s_border_color_q;
  logic                        s_second_q;
  logic                        s_done;
  logic                        win_last;

  assign s_done = win_valid && win_ready && win_last;
  assign s_load = pair_valid && (num_hit || pair_any_free) && (!s_valid_q || s_done);
  assign pair_ready = s_load;

  // Claims in order of priority: a pair, a raster start or rollover, an armed
  // flip
  assign roll_take = roll_waiting && !s_load && !timing_frame_start && !timing_rollover &&
                     (roll_hit || roll_any_free);
  assign pair_claim = s_load && !num_hit;
  assign roll_claim = roll_take && !roll_hit;
  assign flip_claim = timing_flip_valid && !flip_hit && flip_any_free && !pair_claim && !roll_claim;
  assign window_tag_num_claim = pair_claim || roll_claim || flip_claim;

  always_comb begin
    if (pair_claim) begin
      window_tag_claim_num = pair_free_index;
    end else if (roll_claim) begin
      window_tag_claim_num = roll_free_index;
    end else begin
      window_tag_claim_num = flip_free_index;
    end
  end

  // A pair makes a raster start's buffer moot, and a pair of the next frame
  // its rollover's buffer
  assign roll_start_left = roll_start_q && !(s_load && !pair_behind);
  assign roll_frame_left = roll_frame_q && !(s_load && (pair.tag.frame_tag == roll_tag_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      roll_start_q <= 1'b0;
      roll_frame_q <= 1'b0;
      roll_tag_q   <= '0;
      roll_base_q  <= '0;
      roll_pitch_q <= '0;
    end else if (timing_frame_start || timing_rollover) begin
      roll_start_q <= timing_frame_start;
      roll_frame_q <= timing_rollover;
      roll_tag_q   <= timing_frame_tag;
      roll_base_q  <= timing_frame_src.base;
      roll_pitch_q <= timing_frame_src.pitch;
    end else if (roll_take) begin
      roll_start_q <= 1'b0;
      roll_frame_q <= 1'b0;
    end else begin
      roll_start_q <= roll_start_left;
      roll_frame_q <= roll_frame_left;
      // A flip band that issues before the take is the frame's band 0 or a
      // later band, and it withdraws the buffer taken at the rollover
      if (timing_flip_taken) begin
        roll_base_q  <= timing_flip_src.base;
        roll_pitch_q <= timing_flip_src.pitch;
      end
    end
  end

  // Frame copies. A rollover marks its frame known without a number until
  // the number is taken, and a pair of a frame retires the frame before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_known_q  <= '0;
      frame_valid_q  <= '0;
      frame_tag_q    <= '0;
      frame_num_q    <= '0;
      frame_rolled_q <= '0;
    end else begin
      if (s_load && !pair_behind) begin
        frame_known_q[pair_copy]  <= 1'b1;
        frame_valid_q[pair_copy]  <= 1'b1;
        frame_tag_q[pair_copy]    <= pair.tag.frame_tag;
        frame_num_q[pair_copy]    <= num_pick;
        frame_rolled_q[pair_copy] <= 1'b0;
        if (frame_tag_q[!pair_copy] != pair.tag.frame_tag + 1'b1) begin
          frame_valid_q[!pair_copy] <= 1'b0;
        end
      end

      if (timing_rollover) begin
        frame_known_q[timing_frame_tag[0]] <= 1'b1;
        frame_valid_q[timing_frame_tag[0]] <= 1'b0;
        frame_tag_q[timing_frame_tag[0]]   <= timing_frame_tag;
      end else if (roll_take && roll_frame_q) begin
        frame_valid_q[roll_copy]  <= 1'b1;
        frame_num_q[roll_copy]    <= roll_pick;
        frame_rolled_q[roll_copy] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid_q       <= 1'b0;
      s_num_q         <= '0;
      s_second_q      <= 1'b0;
      num_valid_q     <= '0;
      num_live_q      <= '0;
      num_withdrawn_q <= '0;
      num_base_q      <= '0;
      num_pitch_q     <= '0;
      newest_valid_q  <= 1'b0;
      newest_num_q    <= '0;
    end else begin
      if (s_load) begin
        s_valid_q      <= 1'b1;
        s_num_q        <= num_pick;
        s_second_q     <= 1'b0;
        if (!pair_behind) begin
          newest_valid_q <= 1'b1;
          newest_num_q   <= num_pick;
        end
      end else if (s_done) begin
        s_valid_q <= 1'b0;
      end else if (win_valid && win_ready) begin
        s_second_q <= 1'b1;
      end

      if (roll_take && roll_start_q) begin
        newest_valid_q <= 1'b1;
        newest_num_q   <= roll_pick;
      end

      num_valid_q     <= num_valid_next;
      num_withdrawn_q <= num_withdrawn_next;
      num_live_q      <= ((num_live_q & num_held) | num_load_holds | num_claimed) &
                         num_valid_next & ~num_withdrawn_next;

      if (pair_claim) begin
        num_base_q[pair_free_index]  <= pair.src.base;
        num_pitch_q[pair_free_index] <= pair.src.pitch;
      end else if (roll_claim) begin
        num_base_q[roll_free_index]  <= roll_base_q;
        num_pitch_q[roll_free_index] <= roll_pitch_q;
      end else if (flip_claim) begin
        num_base_q[flip_free_index]  <= timing_flip_src.base;
        num_pitch_q[flip_free_index] <= timing_flip_src.pitch;
      end
    end
  end

  // A raster start is a withdrawal that keeps no buffer. The eye stopped after
  // the rollover into a frame that never ran, so the start's boundary is band 0
  // of that frame and the pairs of the frame before it are older.
  assign withdraw      = timing_frame_start || timing_flip_taken;
  assign withdraw_tag  = timing_frame_start ? timing_frame_tag - 1'b1 : timing_flip_taken_tag;
  assign withdraw_band = timing_frame_start ? '0 : timing_flip_taken_band;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_tag_q   <= '0;
      last_band_q  <= '0;
      last_keeps_q <= 1'b0;
      last_base_q  <= '0;
      last_pitch_q <= '0;
    end else if (withdraw) begin
      last_valid_q <= 1'b1;
      last_tag_q   <= withdraw_tag;
      last_band_q  <= withdraw_band;
      last_keeps_q <= !timing_frame_start;
      if (!timing_frame_start) begin
        last_base_q  <= timing_flip_src.base;
        last_pitch_q <= timing_flip_src.pitch;
      end
    end else if (last_tag_q == lapse_tag) begin
      last_valid_q <= 1'b0;
    end
  end

  // Frame before the stop, until the first rollover after the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prestart_valid_q <= 1'b0;
    end else if (timing_frame_start) begin
      prestart_valid_q <= 1'b1;
    end else if (timing_rollover) begin
      prestart_valid_q <= 1'b0;
    end
  end

  // An entry withdrawn again keeps its first boundary. An older pair's claim
  // takes the latest one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_tag_q  <= '0;
      bound_band_q <= '0;
    end else begin
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        if (num_mark[n] && !num_withdrawn_kept[n]) begin
          bound_tag_q[n]  <= withdraw ? withdraw_tag : last_tag_q;
          bound_band_q[n] <= withdraw ? withdraw_band : last_band_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_load) begin
      s_fp_q           <= fp_in;
      s_tag_q          <= pair.tag;
      s_chan_valid_q   <= pair.chan_valid;
      s_border_color_q <= pair.src.border_color;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel window origins
  // ---------------------------------------------------------------------------
  // A channel whose two footprints fit one window at their lowest tile is
  // served there in the first request. Otherwise pixel 0 is served from its
  // own lowest tile in the first request and pixel 1 in the second.
  logic [  FOOTPRINTS-1:0][TILE_W-1:0] txa;
  logic [  FOOTPRINTS-1:0][TILE_W-1:0] txb;
  logic [  FOOTPRINTS-1:0][TILE_W-1:0] tya;
  logic [  FOOTPRINTS-1:0][TILE_W-1:0] tyb;
  logic [NUM_CHANNELS-1:0]             split;
  logic [NUM_CHANNELS-1:0][TILE_W-1:0] origin_x;
  logic [NUM_CHANNELS-1:0][TILE_W-1:0] origin_y;
  logic [  FOOTPRINTS-1:0]             served;

  function automatic logic fits(input logic [TILE_W-1:0] lo_x, input logic [TILE_W-1:0] hi_x,
                                input logic [TILE_W-1:0] lo_y, input logic [TILE_W-1:0] hi_y,
                                input logic [TILE_W-1:0] org_x, input logic [TILE_W-1:0] org_y);
    return (lo_x >= org_x) && ({1'b0, hi_x} <= {1'b0, org_x} + 1'b1) &&
           (lo_y >= org_y) && ({1'b0, hi_y} <= {1'b0, org_y} + 1'b1);
  endfunction

  always_comb begin
    for (int f = 0; f < FOOTPRINTS; f++) begin
      txa[f] = s_fp_q[f].cx0[CW-1:2];
      txb[f] = s_fp_q[f].cx1[CW-1:2];
      tya[f] = s_fp_q[f].cy0[CW-1:2];
      tyb[f] = s_fp_q[f].cy1[CW-1:2];
    end

    served = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic              look_a;
      logic              look_b;
      logic [TILE_W-1:0] min_x;
      logic [TILE_W-1:0] min_y;
      logic              fit;
      look_a = s_fp_q[c].lookup;
      look_b = s_fp_q[c+3].lookup;
      min_x = (txa[c] < txa[c+3]) ? txa[c] : txa[c+3];
      min_y = (tya[c] < tya[c+3]) ? tya[c] : tya[c+3];
      fit = fits(txa[c], txb[c], tya[c], tyb[c], min_x, min_y) &&
          fits(txa[c+3], txb[c+3], tya[c+3], tyb[c+3], min_x, min_y);
      split[c] = look_a && look_b && !fit;

      if (s_second_q || (look_b && !look_a)) begin
        origin_x[c] = txa[c+3];
        origin_y[c] = tya[c+3];
      end else if (look_a && look_b && fit) begin
        origin_x[c] = min_x;
        origin_y[c] = min_y;
      end else begin
        origin_x[c] = txa[c];
        origin_y[c] = tya[c];
      end

      if (s_second_q) begin
        served[c+3] = split[c];
      end else begin
        served[c]   = look_a;
        served[c+3] = look_b && !split[c];
      end
    end
    win_last = s_second_q || (split == '0);
  end

  // ---------------------------------------------------------------------------
  // Selections and banks
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0][1:0][1:0] need_tile;  // [c][j][i], tile (origin_x + i, origin_y + j)

  always_comb begin
    need_tile = '0;
    for (int f = 0; f < FOOTPRINTS; f++) begin
      int c;
      c = f % 3;
      if (served[f]) begin
        need_tile[c][1'(tya[f]-origin_y[c])][1'(txa[f]-origin_x[c])] = 1'b1;
        need_tile[c][1'(tya[f]-origin_y[c])][1'(txb[f]-origin_x[c])] = 1'b1;
        need_tile[c][1'(tyb[f]-origin_y[c])][1'(txa[f]-origin_x[c])] = 1'b1;
        need_tile[c][1'(tyb[f]-origin_y[c])][1'(txb[f]-origin_x[c])] = 1'b1;
      end
    end
  end

  always_comb begin
    win.meta.tag          = s_tag_q;
    win.meta.chan_valid   = s_chan_valid_q;
    win.meta.border_color = s_border_color_q;
    win.meta.last         = win_last;
    win.num               = s_num_q;
    win.chan              = '0;

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      win.meta.origin_x0[c] = origin_x[c][0];
      win.meta.origin_y0[c] = origin_y[c][0];
    end

    for (int f = 0; f < FOOTPRINTS; f++) begin
      int c;
      c = f % 3;
      win.meta.sel[f] = '0;
      if (served[f] || (win_last && s_fp_q[f].skip)) begin
        win.meta.sel[f].serve   = 1'b1;
        win.meta.sel[f].outside = s_fp_q[f].outside;
        win.meta.sel[f].fx      = s_fp_q[f].fx;
        win.meta.sel[f].fy      = s_fp_q[f].fy;
      end
      if (served[f]) begin
        win.meta.sel[f].x0 = 3'(s_fp_q[f].cx0 - {origin_x[c], 2'b00});
        win.meta.sel[f].x1 = 3'(s_fp_q[f].cx1 - {origin_x[c], 2'b00});
        win.meta.sel[f].y0 = 3'(s_fp_q[f].cy0 - {origin_y[c], 2'b00});
        win.meta.sel[f].y1 = 3'(s_fp_q[f].cy1 - {origin_y[c], 2'b00});
      end
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int j = 0; j < 2; j++) begin
        for (int i = 0; i < 2; i++) begin
          logic [BANK_W-1:0] bank;
          bank                      = {origin_y[c][0] ^ j[0], origin_x[c][0] ^ i[0]};
          win.chan[c].need[bank]    = need_tile[c][j][i];
          win.chan[c].tile[bank].tx = origin_x[c] + TILE_W'(i);
          win.chan[c].tile[bank].ty = origin_y[c] + TILE_W'(j);
        end
      end
    end
  end

  assign win_valid = s_valid_q;

endmodule
