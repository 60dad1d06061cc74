// =============================================================================
// vgm_cache_prefetch_checker.sv : prefetch engine handshake and walker assertions
// =============================================================================
module vgm_cache_prefetch_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            coord_cache_trace_valid,
    input logic                                            cache_coord_trace_ready,
    input trace_seg_t                                      coord_cache_trace,
    input logic                                            timing_flip_valid,
    input logic                                            prefetch_tag_probe_valid,
    input logic                                            tag_prefetch_probe_ready,
    input probe_t                                          prefetch_tag_probe,
    input logic        [FRAME_TAG_W-1:0]                   prefetch_tag_probe_frame,
    input logic                                            prefetch_tag_unpin,
    input logic                                            probe_push,
    input logic                                            probe_push_ready,
    input logic                                            look_offer,
    input logic                                            flip_offer,
    input logic                                            look_grant,
    input logic                                            flip_grant,
    input logic                                            probe_flip_last_q,
    input logic                                            look_want,
    input logic                                            flip_want,
    input logic                                            look_take,
    input logic                                            flip_take,
    input logic                                            enter_flip_last_q,
    input logic                                            s1_valid_q,
    input logic                                            s1_flip_q,
    input logic        [            1:0]                   s2_valid_q,
    input logic        [            1:0]                   s2_leave,
    input logic        [            1:0]                   walk_active,
    input logic        [            1:0]                   walk_load,
    input logic        [            1:0]                   walk_step,
    input logic        [            1:0]                   walk_cancel,
    input logic        [            1:0][NUM_CHANNELS-1:0] walk_chan_active,
    input tile_t       [            1:0][NUM_CHANNELS-1:0] walk_cursor,
    input tile_range_t [            1:0][NUM_CHANNELS-1:0] walk_box
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FLIP = 1;

  logic trace_fire;
  assign trace_fire = coord_cache_trace_valid && cache_coord_trace_ready;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // From the second edge in reset, because a reset present from time zero
  // gives the flops no falling edge before the first clock.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !cache_coord_trace_ready && !prefetch_tag_probe_valid && !prefetch_tag_unpin);

  // ---------------------------------------------------------------------------
  // Trace port, checked as a source
  // ---------------------------------------------------------------------------
  a_trace_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_trace_valid && !cache_coord_trace_ready |=> coord_cache_trace_valid);

  a_trace_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_trace_valid && !cache_coord_trace_ready |=> $stable(
      coord_cache_trace
  ));

  // The range store holds the specification's largest segment count
  a_trace_segment_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
    trace_fire |-> coord_cache_trace.segment < SEG_W'(TRACE_SEG_NUM));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    a_trace_range_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
      trace_fire && coord_cache_trace.chan_valid[c] |->
        coord_cache_trace.range[c].lo.tx <= coord_cache_trace.range[c].hi.tx &&
        coord_cache_trace.range[c].lo.ty <= coord_cache_trace.range[c].hi.ty);
  end

  // ---------------------------------------------------------------------------
  // Probe port
  // ---------------------------------------------------------------------------
  a_probe_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_tag_probe_valid && !tag_prefetch_probe_ready |=> prefetch_tag_probe_valid);

  a_probe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_tag_probe_valid && !tag_prefetch_probe_ready |=> $stable(
      prefetch_tag_probe
  ) && $stable(
      prefetch_tag_probe_frame
  ));

  // Only flip probes pin, and every flip probe names the next buffer
  a_probe_pin_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_tag_probe_valid |-> prefetch_tag_probe.pin == prefetch_tag_probe.next_buffer);

  // Every probe names a tile, at most one per bank, in one aligned 2x2-tile
  // block
  a_probe_named :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_tag_probe_valid |-> prefetch_tag_probe.tiles.need != '0);

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    a_probe_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_tag_probe_valid && prefetch_tag_probe.tiles.need[b] |->
        tile_bank(
        prefetch_tag_probe.tiles.tile[b]
    ) == BANK_W'(b));

    for (genvar e = 0; e < BANK_NUM; e++) begin : g_other
      if (e != b) begin : g_pair
        a_probe_block :
        assert property (@(posedge clk) disable iff (!rst_n)
          prefetch_tag_probe_valid && prefetch_tag_probe.tiles.need[b] &&
            prefetch_tag_probe.tiles.need[e] |->
            prefetch_tag_probe.tiles.tile[b].tx[TILE_W-1:1] ==
              prefetch_tag_probe.tiles.tile[e].tx[TILE_W-1:1] &&
            prefetch_tag_probe.tiles.tile[b].ty[TILE_W-1:1] ==
              prefetch_tag_probe.tiles.tile[e].ty[TILE_W-1:1]);
      end
    end
  end

  a_unpin_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_tag_unpin |=> !prefetch_tag_unpin);

  // ---------------------------------------------------------------------------
  // Stages and walkers
  // ---------------------------------------------------------------------------
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) probe_push |-> probe_push_ready);

  // A segment enters stage 1 only when its own stage 2 can take it next, so
  // stage 1 never stalls and one trace never waits behind the other
  a_stage1_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid_q |-> !s2_valid_q[s1_flip_q] || s2_leave[s1_flip_q]);

  // Turns at stage 0 and at the probe output: with both sources waiting, the
  // one that went last waits
  a_enter_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
    look_want && flip_want |-> (flip_take == !enter_flip_last_q) && (look_take == enter_flip_last_q));

  a_enter_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    (look_want != flip_want) |-> (look_take == look_want) && (flip_take == flip_want));

  a_probe_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
    look_offer && flip_offer && probe_push |-> flip_grant == !probe_flip_last_q);

  a_probe_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(look_grant && flip_grant));

  // Checked over two cycles as well, from the offers alone
  a_probe_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
    look_offer && flip_offer && probe_push ##1 look_offer && flip_offer && probe_push |->
      flip_grant != $past(
      flip_grant
  ));

  a_probe_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
    (look_offer || flip_offer) && probe_push_ready |-> probe_push);

  a_flip_armed :
  assert property (@(posedge clk) disable iff (!rst_n) walk_step[FLIP] |-> timing_flip_valid);

  for (genvar k = 0; k < 2; k++) begin : g_walk
    a_step_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_step[k] |-> walk_active[k] && !walk_cancel[k]);

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_cursor
      a_cursor_in_rect :
      assert property (@(posedge clk) disable iff (!rst_n)
        walk_chan_active[k][c] |->
          walk_cursor[k][c].tx[TILE_W-1:1] >= walk_box[k][c].lo.tx[TILE_W-1:1] &&
          walk_cursor[k][c].tx[TILE_W-1:1] <= walk_box[k][c].hi.tx[TILE_W-1:1] &&
          walk_cursor[k][c].ty[TILE_W-1:1] >= walk_box[k][c].lo.ty[TILE_W-1:1] &&
          walk_cursor[k][c].ty[TILE_W-1:1] <= walk_box[k][c].hi.ty[TILE_W-1:1] &&
          walk_box[k][c].lo.tx <= walk_box[k][c].hi.tx &&
          walk_box[k][c].lo.ty <= walk_box[k][c].hi.ty);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_probe_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    prefetch_tag_probe_valid && !tag_prefetch_probe_ready);

  c_trace_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    coord_cache_trace_valid && !cache_coord_trace_ready);

  c_flip_probe :
  cover property (@(posedge clk) disable iff (!rst_n)
    prefetch_tag_probe_valid && tag_prefetch_probe_ready && prefetch_tag_probe.pin);

  c_full_probe :
  cover property (@(posedge clk) disable iff (!rst_n)
    prefetch_tag_probe_valid && (&prefetch_tag_probe.tiles.need));

  c_probe_turn :
  cover property (@(posedge clk) disable iff (!rst_n) look_offer && flip_offer && probe_push);

  c_enter_turn :
  cover property (@(posedge clk) disable iff (!rst_n) look_want && flip_want);

  c_flip_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) walk_cancel[FLIP]);

  c_unpin :
  cover property (@(posedge clk) disable iff (!rst_n) prefetch_tag_unpin);

endmodule

bind vgm_cache_prefetch vgm_cache_prefetch_checker u_prefetch_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .coord_cache_trace_valid (coord_cache_trace_valid),
    .cache_coord_trace_ready (cache_coord_trace_ready),
    .coord_cache_trace       (coord_cache_trace),
    .timing_flip_valid       (timing_flip_valid),
    .prefetch_tag_probe_valid(prefetch_tag_probe_valid),
    .tag_prefetch_probe_ready(tag_prefetch_probe_ready),
    .prefetch_tag_probe      (prefetch_tag_probe),
    .prefetch_tag_probe_frame(prefetch_tag_probe_frame),
    .prefetch_tag_unpin      (prefetch_tag_unpin),
    .probe_push              (probe_push),
    .probe_push_ready        (probe_push_ready),
    .look_offer              (look_offer),
    .flip_offer              (flip_offer),
    .look_grant              (look_grant),
    .flip_grant              (flip_grant),
    .probe_flip_last_q       (probe_flip_last_q),
    .look_want               (look_want),
    .flip_want               (flip_want),
    .look_take               (look_take),
    .flip_take               (flip_take),
    .enter_flip_last_q       (enter_flip_last_q),
    .s1_valid_q              (s1_valid_q),
    .s1_flip_q               (s1_flip_q),
    .s2_valid_q              (s2_valid_q),
    .s2_leave                (s2_leave),
    .walk_active             (walk_active),
    .walk_load               (walk_load),
    .walk_step               (walk_step),
    .walk_cancel             (walk_cancel),
    .walk_chan_active        (walk_chan_active),
    .walk_cursor             (walk_cursor),
    .walk_box                (walk_box)
);
