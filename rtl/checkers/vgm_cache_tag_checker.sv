// =============================================================================
// vgm_cache_tag_checker.sv : tag rows, victims, pins, scrub and pushes
// =============================================================================
module vgm_cache_tag_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      load,
    input logic                                      win_accept,
    input logic         [  BUFNUM_W-1:0]             load_num,
    input logic                                      scrub_init,
    input logic         [BUFNUM_NUM-1:0]             scrub_wait,
    input logic                                      scrub_pass_done,
    input logic                                      t1_valid_q,
    input logic                                      t1_probe_q,
    input logic                                      t1_flip_q,
    input logic                                      t1_done,
    input logic         [  BUFNUM_W-1:0]             t1_num_q,
    input logic         [   LOOKUPS-1:0]             slot_need_q,
    input logic         [   LOOKUPS-1:0]             slot_merged_q,
    input logic         [   LOOKUPS-1:0][ SET_W-1:0] slot_set_q,
    input logic         [   LOOKUPS-1:0][LTAG_W-1:0] slot_ltag_q,
    input tag_row_t     [   LOOKUPS-1:0]             row,
    input logic         [  BANK_NUM-1:0]             bank_alloc,
    input logic         [  BANK_NUM-1:0][       1:0] bank_channel,
    input logic         [  BANK_NUM-1:0][ WAY_W-1:0] bank_victim,
    input logic         [  BANK_NUM-1:0]             bank_we,
    input logic         [  BANK_NUM-1:0][ SET_W-1:0] bank_waddr,
    input tag_row_t     [  BANK_NUM-1:0]             bank_wdata,
    input logic                                      pin_active_q,
    input logic         [  BUFNUM_W-1:0]             pin_num_q,
    input logic                                      tag_queue_valid,
    input queue_entry_t                              tag_queue_entry,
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
  assert property (@(posedge clk) disable iff (!rst_n) !(load && scrub_init));

  a_no_lookup_under_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && scrub_wait[load_num]));

  a_no_request_under_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) !(t1_valid_q && scrub_wait[t1_num_q]));

  a_init_writes_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_init |-> (bank_we == '1) && (bank_wdata == '0));

  for (genvar k = 0; k < LOOKUPS; k++) begin : g_slot
    localparam int unsigned B = k % BANK_NUM;

    // Copies written together, and the bypass closes the one-cycle gap
    a_row_matches_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (t1_valid_q && slot_need_q[k]) |-> (row[k] == shadow_q[B][slot_set_q[k]]));
  end

  // ---------------------------------------------------------------------------
  // Allocations
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    logic     [WAY_NUM-1:0] used;
    logic     [WAY_NUM-1:0] pinned;
    logic     [    WAY_W:0] armed;
    logic                   tile_present;
    logic     [  SET_W-1:0] set;
    logic     [ LTAG_W-1:0] ltag;
    tag_row_t               old_row;

    always_comb begin
      set          = slot_set_q[int'(bank_channel[b])*BANK_NUM+b];
      ltag         = slot_ltag_q[int'(bank_channel[b])*BANK_NUM+b];
      old_row      = shadow_q[b][set];
      used         = '0;
      pinned       = '0;
      armed        = '0;
      tile_present = 1'b0;
      for (int w = 0; w < WAY_NUM; w++) begin
        pinned[w] = pin_active_q && old_row.way[w].valid && (old_row.way[w].num == pin_num_q);
        armed = armed + (WAY_W + 1)'(pinned[w]);
        if (old_row.way[w].valid && (old_row.way[w].num == t1_num_q) &&
            (old_row.way[w].ltag == ltag)) begin
          tile_present = 1'b1;
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (slot_need_q[c*BANK_NUM+b] && (slot_set_q[c*BANK_NUM+b] == set) &&
              old_row.way[w].valid && (old_row.way[w].num == t1_num_q) &&
              (old_row.way[w].ltag == slot_ltag_q[c*BANK_NUM+b])) begin
            used[w] = 1'b1;
          end
        end
      end
    end

    // No tile is allocated twice, and a merged position never allocates
    a_alloc_absent :
    assert property (@(posedge clk) disable iff (!rst_n) bank_alloc[b] |-> !tile_present);

    a_alloc_unmerged :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_alloc[b] |-> (t1_valid_q && slot_need_q[int'(bank_channel[b])*BANK_NUM+b] &&
                         !slot_merged_q[int'(bank_channel[b])*BANK_NUM+b]));

    // The victim is never a way the request itself uses
    a_victim_unused :
    assert property (@(posedge clk) disable iff (!rst_n) bank_alloc[b] |-> !used[bank_victim[b]]);

    // A pinned victim only where every other way is used or pinned
    a_pinned_last_resort :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_alloc[b] && pinned[bank_victim[b]]) |-> ((~used & ~pinned) == '0));

    // The pointer's way, or the next one the request may take
    a_victim_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_alloc[b] && !used[old_row.pointer] && !pinned[old_row.pointer]) |->
        (bank_victim[b] == old_row.pointer));

    a_pointer_advances :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_alloc[b] |-> (bank_wdata[b].pointer == WAY_W'(bank_victim[b] + 1'b1)) &&
                        (bank_waddr[b] == set) && bank_we[b]);

    // Flip probes stop at the limit of armed lines per set
    a_pin_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_alloc[b] && t1_flip_q) |-> (armed < (WAY_W + 1)'(PIN_MAX)));

    a_alloc_writes_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_alloc[b] |-> bank_wdata[b].way[bank_victim[b]].valid &&
                        (bank_wdata[b].way[bank_victim[b]].num == t1_num_q) &&
                        (bank_wdata[b].way[bank_victim[b]].ltag == ltag));
  end

  // One request at a time: a probe enters only an empty or finishing stage,
  // so no probe is looked up or allocates while a pair waits in the stage and
  // the ways such a pair hits or has chosen are never a probe's victims.
  a_probe_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load && !win_accept) |-> (!t1_valid_q || t1_done));

  // Every line a probe allocates goes into the probe write queue lane of its
  // bank, naming the place it was allocated at
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_probe_push
    a_probe_pushes_pwq :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_pwq_valid[b] == (t1_valid_q && t1_probe_q && bank_alloc[b]));

    a_probe_push_place :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_pwq_valid[b] |-> ((tag_pwq_entry[b].bank == BANK_W'(b)) &&
                            (tag_pwq_entry[b].set == bank_waddr[b]) &&
                            (tag_pwq_entry[b].way == bank_victim[b])));
  end

  a_alloc_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_alloc != '0) |-> t1_valid_q);

  // ---------------------------------------------------------------------------
  // Queue entries
  // ---------------------------------------------------------------------------
  // An entry carries exactly the allocations its request made, and every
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
    end else if (t1_done) begin
      request_allocs_q <= '0;
    end else begin
      request_allocs_q <= request_allocs_q + 5'($countones(bank_alloc));
    end
  end

  a_push_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_queue_valid |-> (entry_allocs == request_allocs_q + 5'($countones(
      bank_alloc
  ))));

  a_push_is_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_queue_valid |-> (t1_done && !t1_probe_q));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_entry_channel
    for (genvar b = 0; b < BANK_NUM; b++) begin : g_entry_bank
      /* verilator lint_off UNUSEDSIGNAL */
      line_ref_t line;
      tag_row_t  line_row;
      /* verilator lint_on UNUSEDSIGNAL */
      logic      fresh;

      assign line = tag_queue_entry.line[c][b];
      assign line_row = shadow_q[b][line.set];
      assign fresh    = bank_alloc[b] && (line.way == bank_victim[b]) &&
                        (line.set == slot_set_q[int'(bank_channel[b])*BANK_NUM+b]);

      a_entry_need :
      assert property (@(posedge clk) disable iff (!rst_n)
        tag_queue_valid |-> (line.need == slot_need_q[c*BANK_NUM+b]));

      a_entry_names_tile :
      assert property (@(posedge clk) disable iff (!rst_n)
        (tag_queue_valid && line.need && !fresh) |->
          (line_row.way[line.way].valid && (line_row.way[line.way].num == t1_num_q) &&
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
    .clk            (clk),
    .rst_n          (rst_n),
    .load           (load),
    .win_accept     (win_accept),
    .load_num       (load_num),
    .scrub_init     (scrub_init),
    .scrub_wait     (scrub_wait),
    .scrub_pass_done(u_scrub.pass_done),
    .t1_valid_q     (t1_valid_q),
    .t1_probe_q     (t1_probe_q),
    .t1_flip_q      (t1_flip_q),
    .t1_done        (t1_done),
    .t1_num_q       (t1_num_q),
    .slot_need_q    (slot_need_q),
    .slot_merged_q  (slot_merged_q),
    .slot_set_q     (slot_set_q),
    .slot_ltag_q    (slot_ltag_q),
    .row            (row),
    .bank_alloc     (bank_alloc),
    .bank_channel   (bank_channel),
    .bank_victim    (bank_victim),
    .bank_we        (bank_we),
    .bank_waddr     (bank_waddr),
    .bank_wdata     (bank_wdata),
    .pin_active_q   (pin_active_q),
    .pin_num_q      (pin_num_q),
    .tag_queue_valid(tag_queue_valid),
    .tag_queue_entry(tag_queue_entry),
    .tag_pwq_valid  (tag_pwq_valid),
    .tag_pwq_entry  (tag_pwq_entry)
);
