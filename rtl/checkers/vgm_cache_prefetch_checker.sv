// =============================================================================
// vgm_cache_prefetch_checker.sv : prefetch engine handshake and sequencer assertions
// =============================================================================
module vgm_cache_prefetch_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        clk,
    input logic        rst_n,
    input logic        coord_cache_trace_valid,
    input logic        cache_coord_trace_ready,
    input trace_seg_t  coord_cache_trace,
    input logic        prefetch_tag_probe_valid,
    input logic        tag_prefetch_probe_ready,
    input probe_t      prefetch_tag_probe,
    input logic        prefetch_tag_unpin,
    input logic        probe_push,
    input logic        probe_push_ready,
    input logic        seq_active_q,
    input tile_t       seq_tile_q,
    input tile_range_t seq_box,
    input logic        seq_step,
    input logic        seq_cancel
    /* verilator lint_on UNUSEDSIGNAL */
);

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
  ));

  // Only flip probes pin, and every flip probe names the next buffer
  a_probe_pin_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_tag_probe_valid |-> prefetch_tag_probe.pin == prefetch_tag_probe.next_buffer);

  a_unpin_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_tag_unpin |=> !prefetch_tag_unpin);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) probe_push |-> probe_push_ready);

  a_cursor_in_rect :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_active_q |->
      seq_tile_q.tx >= seq_box.lo.tx && seq_tile_q.tx <= seq_box.hi.tx &&
      seq_tile_q.ty >= seq_box.lo.ty && seq_tile_q.ty <= seq_box.hi.ty);

  a_step_active :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step |-> seq_active_q && !seq_cancel);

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

  c_flip_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cancel);

  c_unpin :
  cover property (@(posedge clk) disable iff (!rst_n) prefetch_tag_unpin);

endmodule

bind vgm_cache_prefetch vgm_cache_prefetch_checker u_prefetch_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .coord_cache_trace_valid (coord_cache_trace_valid),
    .cache_coord_trace_ready (cache_coord_trace_ready),
    .coord_cache_trace       (coord_cache_trace),
    .prefetch_tag_probe_valid(prefetch_tag_probe_valid),
    .tag_prefetch_probe_ready(tag_prefetch_probe_ready),
    .prefetch_tag_probe      (prefetch_tag_probe),
    .prefetch_tag_unpin      (prefetch_tag_unpin),
    .probe_push              (probe_push),
    .probe_push_ready        (probe_push_ready),
    .seq_active_q            (seq_active_q),
    .seq_tile_q              (seq_tile_q),
    .seq_box                 (seq_box),
    .seq_step                (seq_step),
    .seq_cancel              (seq_cancel)
);
