// =============================================================================
// vgm_cache_tag_checker.sv : tag rows, both ports, pins, scrub and pushes
// =============================================================================
module vgm_cache_tag_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      win_accept,
    input logic         [  BUFNUM_W-1:0]             win_num,
    input logic                                      scrub_init,
    input logic         [BUFNUM_NUM-1:0]             scrub_wait,
    input logic                                      scrub_pass_done,
    // pair port
    input logic                                      pair_valid_q,
    input logic                                      pair_done,
    input logic         [  BUFNUM_W-1:0]             pair_num_q,
    input logic         [   LOOKUPS-1:0]             slot_need_q,
    input logic         [   LOOKUPS-1:0]             slot_merged_q,
    input logic         [   LOOKUPS-1:0][ SET_W-1:0] slot_set_q,
    input logic         [   LOOKUPS-1:0][LTAG_W-1:0] slot_ltag_q,
    input tag_row_t     [   LOOKUPS-1:0]             row,
    input logic         [  BANK_NUM-1:0]             pair_alloc,
    input logic         [  BANK_NUM-1:0][       1:0] bank_channel,
    input logic         [  BANK_NUM-1:0][ WAY_W-1:0] bank_victim,
    // probe port
    input logic                                      probe_load,
    input logic         [  BUFNUM_W-1:0]             probe_load_num,
    input logic                                      probe_valid_q,
    input logic                                      probe_flip_q,
    input logic         [  BUFNUM_W-1:0]             probe_num_q,
    input logic                                      probe_done,
    input logic         [  BANK_NUM-1:0]             probe_need_q,
    input logic         [  BANK_NUM-1:0]             probe_taken_q,
    input logic         [  BANK_NUM-1:0]             probe_drop_q,
    input logic         [  BANK_NUM-1:0][ SET_W-1:0] probe_set_q,
    input logic         [  BANK_NUM-1:0][LTAG_W-1:0] probe_ltag_q,
    input logic         [  BANK_NUM-1:0]             probe_open,
    input tag_row_t     [  BANK_NUM-1:0]             probe_row,
    input logic         [  BANK_NUM-1:0]             probe_alloc,
    input logic         [  BANK_NUM-1:0]             probe_first_drop,
    input logic         [  BANK_NUM-1:0][ WAY_W-1:0] probe_victim,
    input logic         [  RCOUNT_W-1:0]             flip_rid_count,
    input logic         [  SCOUNT_W-1:0]             flip_slot_count,
    // writes
    input logic         [  BANK_NUM-1:0]             bank_we,
    input logic         [  BANK_NUM-1:0][ SET_W-1:0] bank_waddr,
    input tag_row_t     [  BANK_NUM-1:0]             bank_wdata,
    input logic                                      pin_active_q,
    input logic         [  BUFNUM_W-1:0]             pin_num_q,
    // pushes
    input logic                                      tag_queue_valid,
    input queue_entry_t                              tag_queue_entry,
    input logic         [    QSEQ_W-1:0]             queue_tag_tail_seq,
    input logic         [  BANK_NUM-1:0]             tag_pwq_valid,
    input pwq_entry_t   [  BANK_NUM-1:0]             tag_pwq_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Shadow of the tag rows
  // ---------------------------------------------------------------------------
  // Every write of a bank goes into the shadow, so a row read through any copy
  // and the last-write bypass must equal it.
  tag_row_t [  BANK_NUM-1:0][SET_NUM-1:0] shadow_q;
  logic     [BUFNUM_NUM-1:0][       15:0] valid_count_q;
  logic                                   init_seen_q;

  function automatic logic [15:0] number_lines(input tag_way_t [WAY_NUM-1:0] ways,
                                               input logic [BUFNUM_W-1:0] n);
    logic [15:0] count;
    count = '0;
    for (int w = 0; w < WAY_NUM; w++) begin
      count = count + 16'(ways[w].valid && (ways[w].num == n));
    end
    return count;
  endfunction

  // Ways of a row holding a tile under a number
  function automatic logic [WAY_NUM-1:0] holding(input tag_way_t [WAY_NUM-1:0] ways,
                                                 input logic [BUFNUM_W-1:0] n,
                                                 input logic [LTAG_W-1:0] ltag);
    logic [WAY_NUM-1:0] match;
    for (int w = 0; w < WAY_NUM; w++) begin
      match[w] = ways[w].valid && (ways[w].num == n) && (ways[w].ltag == ltag);
    end
    return match;
  endfunction

  // Ways of a row pinned under the armed number
  function automatic logic [WAY_NUM-1:0] pinned_ways(
      input tag_way_t [WAY_NUM-1:0] ways, input logic active, input logic [BUFNUM_W-1:0] n);
    logic [WAY_NUM-1:0] match;
    for (int w = 0; w < WAY_NUM; w++) begin
      match[w] = active && ways[w].valid && (ways[w].num == n);
    end
    return match;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_count_q <= '0;
      init_seen_q   <= 1'b0;
    end else begin
      if (!scrub_init) begin
        init_seen_q <= 1'b1;
      end
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        logic [15:0] count;
        count = valid_count_q[n];
        for (int b = 0; b < BANK_NUM; b++) begin
          if (bank_we[b] && !scrub_init) begin
            count = count - number_lines(shadow_q[b][bank_waddr[b]].way, BUFNUM_W'(n)) +
                number_lines(bank_wdata[b].way, BUFNUM_W'(n));
          end
        end
        valid_count_q[n] <= count;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      if (bank_we[b]) begin
        shadow_q[b][bank_waddr[b]] <= bank_wdata[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !((win_accept || probe_load) && scrub_init));

  a_no_pair_under_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) !(win_accept && scrub_wait[win_num]));

  a_no_probe_under_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) !(probe_load && scrub_wait[probe_load_num]));

  a_no_request_under_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pair_valid_q && scrub_wait[pair_num_q]) && !(probe_valid_q && scrub_wait[probe_num_q]));

  a_init_writes_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_init |-> (bank_we == '1) && (bank_wdata == '0));

  // Copies written together, and the bypass closes the one-cycle gap
  for (genvar k = 0; k < LOOKUPS; k++) begin : g_slot
    localparam int unsigned B = k % BANK_NUM;

    a_row_matches_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pair_valid_q && slot_need_q[k]) |-> (row[k] == shadow_q[B][slot_set_q[k]]));
  end

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_probe_row
    a_probe_row_matches_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
      probe_open[b] |-> (probe_row[b] == shadow_q[b][probe_set_q[b]]));
  end

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  // No tile is ever valid in two ways of a set under one number
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_row
    logic twice;

    always_comb begin
      twice = 1'b0;
      for (int v = 0; v < WAY_NUM; v++) begin
        for (int w = v + 1; w < WAY_NUM; w++) begin
          if (bank_wdata[b].way[v].valid && bank_wdata[b].way[w].valid &&
              (bank_wdata[b].way[v].num == bank_wdata[b].way[w].num) &&
              (bank_wdata[b].way[v].ltag == bank_wdata[b].way[w].ltag)) begin
            twice = 1'b1;
          end
        end
      end
    end

    a_tile_once :
    assert property (@(posedge clk) disable iff (!rst_n) bank_we[b] |-> !twice);

    // One allocation per bank and cycle
    a_one_alloc_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !(pair_alloc[b] && probe_alloc[b]));
  end

  // ---------------------------------------------------------------------------
  // Pair allocations
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    logic     [WAY_NUM-1:0] used;
    logic     [WAY_NUM-1:0] pinned;
    logic     [  SET_W-1:0] set;
    logic     [ LTAG_W-1:0] ltag;
    tag_row_t               old_row;

    always_comb begin
      set     = slot_set_q[int'(bank_channel[b])*BANK_NUM+b];
      ltag    = slot_ltag_q[int'(bank_channel[b])*BANK_NUM+b];
      old_row = shadow_q[b][set];
      pinned  = pinned_ways(old_row.way, pin_active_q, pin_num_q);
      used    = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (slot_need_q[c*BANK_NUM+b] && (slot_set_q[c*BANK_NUM+b] == set)) begin
          used = used | holding(old_row.way, pair_num_q, slot_ltag_q[c*BANK_NUM+b]);
        end
      end
    end

    // No tile is allocated twice, and a merged position never allocates
    a_alloc_absent :
    assert property (@(posedge clk) disable iff (!rst_n) pair_alloc[b] |-> (holding(
        old_row.way, pair_num_q, ltag
    ) == '0));

    a_alloc_unmerged :
    assert property (@(posedge clk) disable iff (!rst_n)
      pair_alloc[b] |-> (pair_valid_q && slot_need_q[int'(bank_channel[b])*BANK_NUM+b] &&
                         !slot_merged_q[int'(bank_channel[b])*BANK_NUM+b]));

    // The victim is never a way the pair itself uses
    a_victim_unused :
    assert property (@(posedge clk) disable iff (!rst_n) pair_alloc[b] |-> !used[bank_victim[b]]);

    // A pinned victim only where every other way is used or pinned
    a_pinned_last_resort :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pair_alloc[b] && pinned[bank_victim[b]]) |-> ((~used & ~pinned) == '0));

    // The pointer's way, or the next one the pair may take
    a_victim_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pair_alloc[b] && !used[old_row.pointer] && !pinned[old_row.pointer]) |->
        (bank_victim[b] == old_row.pointer));

    a_pointer_advances :
    assert property (@(posedge clk) disable iff (!rst_n)
      pair_alloc[b] |-> (bank_wdata[b].pointer == WAY_W'(bank_victim[b] + 1'b1)) &&
                        (bank_waddr[b] == set) && bank_we[b]);

    a_alloc_writes_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      pair_alloc[b] |-> bank_wdata[b].way[bank_victim[b]].valid &&
                        (bank_wdata[b].way[bank_victim[b]].num == pair_num_q) &&
                        (bank_wdata[b].way[bank_victim[b]].ltag == ltag));
  end

  a_pair_alloc_needs_pair :
  assert property (@(posedge clk) disable iff (!rst_n) (pair_alloc != '0) |-> pair_valid_q);

  // ---------------------------------------------------------------------------
  // Ways a waiting pair has chosen
  // ---------------------------------------------------------------------------
  // Each allocation of the pair is recorded, and the way must keep the pair's
  // tile for as long as the pair stays in its port.
  logic [BANK_NUM-1:0][NUM_CHANNELS-1:0]             chosen_q;
  logic [BANK_NUM-1:0][NUM_CHANNELS-1:0][ SET_W-1:0] chosen_set_q;
  logic [BANK_NUM-1:0][NUM_CHANNELS-1:0][ WAY_W-1:0] chosen_way_q;
  logic [BANK_NUM-1:0][NUM_CHANNELS-1:0][LTAG_W-1:0] chosen_ltag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_q <= '0;
    end else if (win_accept || !pair_valid_q) begin
      chosen_q <= '0;
    end else begin
      for (int b = 0; b < BANK_NUM; b++) begin
        if (pair_alloc[b]) begin
          chosen_q[b][bank_channel[b]]      <= 1'b1;
          chosen_set_q[b][bank_channel[b]]  <= bank_waddr[b];
          chosen_way_q[b][bank_channel[b]]  <= bank_victim[b];
          chosen_ltag_q[b][bank_channel[b]] <= slot_ltag_q[int'(bank_channel[b])*BANK_NUM+b];
        end
      end
    end
  end

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_chosen
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      tag_way_t kept;

      assign kept = shadow_q[b][chosen_set_q[b][c]].way[chosen_way_q[b][c]];

      a_chosen_way_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        (pair_valid_q && chosen_q[b][c]) |->
          (kept.valid && (kept.num == pair_num_q) && (kept.ltag == chosen_ltag_q[b][c])));
    end
  end

  // ---------------------------------------------------------------------------
  // Probe allocations
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_probe
    tag_row_t               old_row;
    logic     [WAY_NUM-1:0] pinned;
    logic     [WAY_NUM-1:0] pair_used;
    logic     [    WAY_W:0] armed;
    logic                   present;
    logic                   chosen_here;

    always_comb begin
      old_row     = shadow_q[b][probe_set_q[b]];
      pinned      = pinned_ways(old_row.way, pin_active_q, pin_num_q);
      armed       = (WAY_W + 1)'($countones(pinned));
      present     = holding(old_row.way, probe_num_q, probe_ltag_q[b]) != '0;
      pair_used   = '0;
      chosen_here = 1'b0;
      if (pair_valid_q) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (slot_need_q[c*BANK_NUM+b] && (slot_set_q[c*BANK_NUM+b] == probe_set_q[b])) begin
            pair_used = pair_used | holding(old_row.way, pair_num_q, slot_ltag_q[c*BANK_NUM+b]);
          end
          if (chosen_q[b][c] && (chosen_set_q[b][c] == probe_set_q[b]) &&
              (chosen_way_q[b][c] == probe_victim[b])) begin
            chosen_here = 1'b1;
          end
        end
      end
    end

    a_probe_alloc_absent :
    assert property (@(posedge clk) disable iff (!rst_n)
      probe_alloc[b] |-> (probe_valid_q && probe_need_q[b] && !probe_taken_q[b] && !probe_drop_q[b] &&
                          !present));

    // The probe port never takes a way that the pair in the pair port hits or
    // has chosen
    a_probe_skips_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
      probe_alloc[b] |-> (!pair_used[probe_victim[b]] && !chosen_here));

    a_probe_pinned_last_resort :
    assert property (@(posedge clk) disable iff (!rst_n)
      (probe_alloc[b] && pinned[probe_victim[b]]) |-> ((~pair_used & ~pinned) == '0));

    a_probe_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n)
      (probe_alloc[b] && !pair_used[old_row.pointer] && !pinned[old_row.pointer]) |->
        (probe_victim[b] == old_row.pointer));

    a_probe_writes_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      probe_alloc[b] |-> bank_we[b] && (bank_waddr[b] == probe_set_q[b]) &&
                         (bank_wdata[b].pointer == WAY_W'(probe_victim[b] + 1'b1)) &&
                         bank_wdata[b].way[probe_victim[b]].valid &&
                         (bank_wdata[b].way[probe_victim[b]].num == probe_num_q) &&
                         (bank_wdata[b].way[probe_victim[b]].ltag == probe_ltag_q[b]));

    // Flip probes stop at the limit of armed lines per set, and that is the
    // only drop there is
    a_probe_pin_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      (probe_alloc[b] && probe_flip_q) |-> (armed < (WAY_W + 1)'(PIN_MAX)));

    a_probe_drop_at_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      probe_first_drop[b] |-> (probe_open[b] && probe_flip_q && !present &&
                               (armed >= (WAY_W + 1)'(PIN_MAX))));

    // A probe leaves only when each of its tiles is present, allocated or
    // dropped at the pin limit, so nothing is dropped for want of a resource
    a_probe_leaves_finished :
    assert property (@(posedge clk) disable iff (!rst_n)
      (probe_done && probe_need_q[b]) |->
        (probe_taken_q[b] || probe_drop_q[b] || probe_alloc[b] || probe_first_drop[b] || present));

    // Every line a probe allocates goes into the probe write queue lane of its
    // bank, behind a pair pushed in the same cycle
    a_probe_pushes_pwq :
    assert property (@(posedge clk) disable iff (!rst_n) tag_pwq_valid[b] == probe_alloc[b]);

    a_probe_push_place :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_pwq_valid[b] |-> ((tag_pwq_entry[b].bank == BANK_W'(b)) &&
                            (tag_pwq_entry[b].set == probe_set_q[b]) &&
                            (tag_pwq_entry[b].way == probe_victim[b]) &&
                            (tag_pwq_entry[b].mark ==
                             QSEQ_W'(queue_tag_tail_seq + QSEQ_W'(tag_queue_valid)))));
  end

  // Flip quota of read IDs and fill slots
  logic [BANK_W:0] flip_allocs;

  assign flip_allocs = probe_flip_q ? (BANK_W + 1)'($countones(probe_alloc)) : '0;

  a_flip_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flip_allocs != '0) |->
      ((RCOUNT_W + 1)'(flip_rid_count) + (RCOUNT_W + 1)'(flip_allocs) <= (RCOUNT_W + 1)'(FLIP_RID_MAX)) &&
      ((SCOUNT_W + 1)'(flip_slot_count) + (SCOUNT_W + 1)'(flip_allocs) <= (SCOUNT_W + 1)'(FLIP_SLOT_MAX)));

  // ---------------------------------------------------------------------------
  // Queue entries
  // ---------------------------------------------------------------------------
  // An entry carries exactly the allocations its pair made, and every
  // position that did not allocate names a line holding its tile.
  logic [4:0] request_allocs_q;
  logic [4:0] entry_allocs;

  always_comb begin
    entry_allocs = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        entry_allocs = entry_allocs + 5'(tag_queue_entry.line[c][b].alloc);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_allocs_q <= '0;
    end else if (pair_done) begin
      request_allocs_q <= '0;
    end else begin
      request_allocs_q <= request_allocs_q + 5'($countones(pair_alloc));
    end
  end

  a_push_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_queue_valid |-> (entry_allocs == request_allocs_q + 5'($countones(
      pair_alloc
  ))));

  a_push_is_done :
  assert property (@(posedge clk) disable iff (!rst_n) tag_queue_valid |-> pair_done);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_entry_channel
    for (genvar b = 0; b < BANK_NUM; b++) begin : g_entry_bank
      /* verilator lint_off UNUSEDSIGNAL */
      line_ref_t line;
      tag_row_t  line_row;
      /* verilator lint_on UNUSEDSIGNAL */
      logic      fresh;

      assign line = tag_queue_entry.line[c][b];
      assign line_row = shadow_q[b][line.set];
      assign fresh    = pair_alloc[b] && (line.way == bank_victim[b]) &&
                        (line.set == slot_set_q[int'(bank_channel[b])*BANK_NUM+b]);

      a_entry_need :
      assert property (@(posedge clk) disable iff (!rst_n)
        tag_queue_valid |-> (line.need == slot_need_q[c*BANK_NUM+b]));

      a_entry_names_tile :
      assert property (@(posedge clk) disable iff (!rst_n)
        (tag_queue_valid && line.need && !fresh) |->
          (line_row.way[line.way].valid && (line_row.way[line.way].num == pair_num_q) &&
           (line_row.way[line.way].ltag == slot_ltag_q[c*BANK_NUM+b])));
    end
  end

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------
  // A finished pass has left no valid line under any number it cleared
  logic [BUFNUM_NUM-1:0] scrub_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= '0;
    end else begin
      scrub_wait_q <= scrub_wait;
    end
  end

  for (genvar n = 0; n < BUFNUM_NUM; n++) begin : g_number
    a_scrub_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      (init_seen_q && scrub_wait_q[n] && !scrub_wait[n]) |-> (valid_count_q[n] == '0));
  end

  a_scrub_pass_done :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_pass_done |-> (scrub_wait != '0));

endmodule

bind vgm_cache_tag vgm_cache_tag_checker u_tag_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .win_accept        (win_accept),
    .win_num           (win.num),
    .scrub_init        (scrub_init),
    .scrub_wait        (scrub_wait),
    .scrub_pass_done   (u_scrub.pass_done),
    .pair_valid_q      (pair_valid_q),
    .pair_done         (pair_done),
    .pair_num_q        (pair_num_q),
    .slot_need_q       (slot_need_q),
    .slot_merged_q     (slot_merged_q),
    .slot_set_q        (slot_set_q),
    .slot_ltag_q       (slot_ltag_q),
    .row               (row),
    .pair_alloc        (pair_alloc),
    .bank_channel      (bank_channel),
    .bank_victim       (bank_victim),
    .probe_load        (u_probe.load),
    .probe_load_num    (u_probe.load_num),
    .probe_valid_q     (u_probe.valid_q),
    .probe_flip_q      (u_probe.flip_q),
    .probe_num_q       (u_probe.num_q),
    .probe_done        (u_probe.done),
    .probe_need_q      (u_probe.need_q),
    .probe_taken_q     (u_probe.taken_q),
    .probe_drop_q      (u_probe.drop_q),
    .probe_set_q       (u_probe.set_q),
    .probe_ltag_q      (u_probe.ltag_q),
    .probe_open        (u_probe.open),
    .probe_row         (u_probe.ram_probe_row),
    .probe_alloc       (probe_alloc),
    .probe_first_drop  (probe_first_drop),
    .probe_victim      (probe_victim),
    .flip_rid_count    (rid_tag_flip_rid_count),
    .flip_slot_count   (rid_tag_flip_slot_count),
    .bank_we           (bank_we),
    .bank_waddr        (bank_waddr),
    .bank_wdata        (bank_wdata),
    .pin_active_q      (pin_active_q),
    .pin_num_q         (pin_num_q),
    .tag_queue_valid   (tag_queue_valid),
    .tag_queue_entry   (tag_queue_entry),
    .queue_tag_tail_seq(queue_tag_tail_seq),
    .tag_pwq_valid     (tag_pwq_valid),
    .tag_pwq_entry     (tag_pwq_entry)
);
