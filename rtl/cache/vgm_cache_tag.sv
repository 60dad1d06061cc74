// =============================================================================
// vgm_cache_tag.sv : channel-window and probe lookup, victims, allocation
// =============================================================================
module vgm_cache_tag
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // window requests
    input  logic                                      win_valid,
    output logic                                      win_ready,
    input  win_req_t                                  win,
    input  logic                                      window_tag_issue,
    input  logic         [  BUFNUM_W-1:0]             window_tag_issue_num,
    // buffer numbers
    input  logic                                      window_tag_num_claim,
    input  logic         [  BUFNUM_W-1:0]             window_tag_claim_num,
    output logic         [BUFNUM_NUM-1:0]             tag_window_num_busy,
    input  logic                                      window_tag_newest_valid,
    input  logic         [  BUFNUM_W-1:0]             window_tag_newest_num,
    input  logic                                      window_tag_flip_valid,
    input  logic         [  BUFNUM_W-1:0]             window_tag_flip_num,
    // prefetch probes
    input  logic                                      prefetch_tag_probe_valid,
    output logic                                      tag_prefetch_probe_ready,
    input  probe_t                                    prefetch_tag_probe,
    input  logic                                      prefetch_tag_unpin,
    // read IDs and fill slots
    input  logic         [  RCOUNT_W-1:0]             rid_tag_rid_count,
    input  logic         [  SCOUNT_W-1:0]             rid_tag_slot_count,
    input  logic         [  BANK_NUM-1:0][SLOT_W-1:0] rid_tag_free_slot,
    input  logic         [BUFNUM_NUM-1:0]             rid_tag_num_held,
    output logic         [  BANK_NUM-1:0]             tag_rid_alloc,
    output alloc_t       [  BANK_NUM-1:0]             tag_rid_alloc_info,
    // request queue
    output logic                                      tag_queue_valid,
    input  logic                                      queue_tag_ready,
    output queue_entry_t                              tag_queue_entry,
    input  logic         [    QSEQ_W-1:0]             queue_tag_tail_seq,
    input  logic         [    QSEQ_W-1:0]             queue_tag_head_seq,
    input  logic         [  QCOUNT_W-1:0]             queue_tag_count,
    // probe write queue
    output logic         [  BANK_NUM-1:0]             tag_pwq_valid,
    input  logic                                      pwq_tag_ready,
    output pwq_entry_t   [  BANK_NUM-1:0]             tag_pwq_entry,
    // statistics
    output logic         [    BANK_W:0]               tag_stats_probe_fill,
    output logic                                      tag_stats_slot_wait,
    // flip prefetch statistics
    output logic         [    BANK_W:0]               tag_stats_flip_fill,
    output logic         [           3:0]             tag_stats_flip_drop,
    output logic                                      tag_stats_flip_abandon
);

  // Lookup slot k = c * BANK_NUM + b is channel c in bank b, read through
  // copy c of bank b's tag RAM.
  localparam int unsigned SLOTS = LOOKUPS;

  function automatic int unsigned slot_of(input int unsigned c, input int unsigned b);
    return c * BANK_NUM + b;
  endfunction

  // ---------------------------------------------------------------------------
  // Scrub
  // ---------------------------------------------------------------------------
  logic                                         scrub_init;
  logic      [BUFNUM_NUM-1:0]                   scrub_wait;
  logic                                         scrub_hungry;
  logic      [  BANK_NUM-1:0][NUM_CHANNELS-1:0] scrub_read;
  logic      [  BANK_NUM-1:0][       SET_W-1:0] scrub_read_set;
  logic      [  BANK_NUM-1:0]                   scrub_write;
  logic      [  BANK_NUM-1:0][       SET_W-1:0] scrub_write_set;
  tag_row_t  [  BANK_NUM-1:0]                   scrub_write_row;
  logic      [  BANK_NUM-1:0][NUM_CHANNELS-1:0] copy_busy;
  tag_row_t  [  BANK_NUM-1:0][NUM_CHANNELS-1:0] copy_rdata;

  // ---------------------------------------------------------------------------
  // Request in the tag stage
  // ---------------------------------------------------------------------------
  logic                                         t1_valid_q;
  logic                                         t1_probe_q;
  logic                                         t1_flip_q;
  logic      [  BUFNUM_W-1:0]                   t1_num_q;
  win_meta_t                                    t1_meta_q;
  logic      [     SLOTS-1:0]                   slot_need_q;
  tile_t     [     SLOTS-1:0]                   slot_tile_q;
  logic      [     SLOTS-1:0][       SET_W-1:0] slot_set_q;
  logic      [     SLOTS-1:0][      LTAG_W-1:0] slot_ltag_q;
  logic      [     SLOTS-1:0]                   slot_merged_q;
  logic      [     SLOTS-1:0]                   slot_alloc_q;
  logic      [     SLOTS-1:0][      SLOT_W-1:0] slot_fill_q;
  logic      [     SLOTS-1:0]                   slot_drop_q;
  logic                                         t1_done;
  logic                                         t1_free;

  assign t1_free = !t1_valid_q || t1_done;

  // ---------------------------------------------------------------------------
  // Accept
  // ---------------------------------------------------------------------------
  // A demand request waits for room in the queue before it enters, so it never
  // holds the stage while the queue is full and probes keep running.
  logic                           queue_room;
  logic                           probe_turn;
  logic                           demand_open;
  logic                           demand_ready;
  logic                           win_accept;
  logic                           probe_keep;
  logic        [    BUFNUM_W-1:0] probe_num;
  logic                           load;
  chan_tiles_t [NUM_CHANNELS-1:0] load_chan;
  logic        [    BUFNUM_W-1:0] load_num;

  assign queue_room = ({1'b0, queue_tag_count} + (QCOUNT_W + 1)'(t1_valid_q && !t1_probe_q)) <
                      (QCOUNT_W + 1)'(QUEUE_DEPTH);
  assign demand_open  = !scrub_init && !scrub_hungry && !scrub_wait[win.num] && queue_room;
  assign demand_ready = demand_open && !probe_turn;
  assign win_ready = demand_ready && t1_free;
  assign win_accept = win_valid && win_ready;

  vgm_cache_prefetch_if u_probe_if (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tag_probe_slot_free     (t1_free && !scrub_init && !scrub_hungry && !win_accept),
      .window_tag_newest_valid (window_tag_newest_valid),
      .window_tag_newest_num   (window_tag_newest_num),
      .window_tag_flip_valid   (window_tag_flip_valid),
      .window_tag_flip_num     (window_tag_flip_num),
      .window_tag_num_claim    (window_tag_num_claim),
      .window_tag_claim_num    (window_tag_claim_num),
      .scrub_tag_wait          (scrub_wait),
      .prefetch_tag_probe_valid(prefetch_tag_probe_valid),
      .tag_prefetch_probe_ready(tag_prefetch_probe_ready),
      .prefetch_tag_probe_next (prefetch_tag_probe.next_buffer),
      .tag_probe_keep          (probe_keep),
      .tag_probe_num           (probe_num)
  );

  // Probe turns
  // When every pair hits, the input offers a pair in every cycle and probes
  // would run only in the gap between lines, where the read IDs run out long
  // before a new tile row is fetched. A waiting probe therefore takes one cycle
  // after every PROBE_PAIRS accepted pairs while enough read IDs and fill
  // slots are free.
  logic [$clog2(PROBE_PAIRS+1)-1:0] turn_pairs_q;

  assign probe_turn = (turn_pairs_q == $bits(turn_pairs_q)'(PROBE_PAIRS)) &&
                      prefetch_tag_probe_valid && t1_free &&
                      (rid_tag_rid_count >= RCOUNT_W'(PROBE_RIDS)) &&
                      (rid_tag_slot_count >= SCOUNT_W'(PROBE_SLOTS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_pairs_q <= '0;
    end else if (probe_turn) begin
      turn_pairs_q <= '0;
    end else if (win_accept && (turn_pairs_q != $bits(turn_pairs_q)'(PROBE_PAIRS))) begin
      turn_pairs_q <= turn_pairs_q + 1'b1;
    end
  end

  assign load      = win_accept || probe_keep;
  assign load_chan = win_accept ? win.chan : prefetch_tag_probe.chan;
  assign load_num  = win_accept ? win.num : probe_num;

  // Tiles equal to a lower channel's tile of the same bank are merged
  logic [SLOTS-1:0] load_merged;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        load_merged[slot_of(c, b)] = 1'b0;
        for (int o = 0; o < c; o++) begin
          if (load_chan[o].need[b] && (load_chan[o].tile[b] == load_chan[c].tile[b])) begin
            load_merged[slot_of(c, b)] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag RAMs, three read copies per bank written together
  // ---------------------------------------------------------------------------
  // A request re-reads its rows in every cycle it stays, so the stage holds
  // no row. Only the write of the previous cycle is missing from a read, and
  // it is taken from the last-write register.
  logic     [   SLOTS-1:0]            lookup_read;
  logic     [   SLOTS-1:0][SET_W-1:0] lookup_set;
  tag_row_t [   SLOTS-1:0]            ram_row;
  logic     [BANK_NUM-1:0]            bank_alloc;
  logic     [BANK_NUM-1:0][SET_W-1:0] alloc_set;
  tag_row_t [BANK_NUM-1:0]            alloc_row;
  logic     [BANK_NUM-1:0]            bank_we;
  logic     [BANK_NUM-1:0][SET_W-1:0] bank_waddr;
  tag_row_t [BANK_NUM-1:0]            bank_wdata;
  logic     [BANK_NUM-1:0]            last_write_q;
  logic     [BANK_NUM-1:0][SET_W-1:0] last_set_q;
  tag_row_t [BANK_NUM-1:0]            last_row_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        int unsigned k;
        k = slot_of(c, b);
        if (load) begin
          lookup_read[k] = load_chan[c].need[b];
          lookup_set[k]  = set_index(load_chan[c].tile[b]);
        end else begin
          lookup_read[k] = t1_valid_q && !t1_done && slot_need_q[k];
          lookup_set[k]  = slot_set_q[k];
        end
        copy_busy[b][c]  = lookup_read[k];
        copy_rdata[b][c] = ram_row[k];
      end
    end
    for (int b = 0; b < BANK_NUM; b++) begin
      bank_we[b]    = bank_alloc[b] || scrub_write[b];
      bank_waddr[b] = bank_alloc[b] ? alloc_set[b] : scrub_write_set[b];
      bank_wdata[b] = bank_alloc[b] ? alloc_row[b] : scrub_write_row[b];
    end
  end

  for (genvar c = 0; c < COPY_NUM; c++) begin : g_copy
    for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
      localparam int unsigned K = c * BANK_NUM + b;

      vgm_ram_1r1w #(
          .DEPTH(SET_NUM),
          .WIDTH($bits(tag_row_t)),
          .HOLD (1'b0)
      ) u_tag_ram (
          .clk      (clk),
          .rst_n    (rst_n),
          .ram_we   (bank_we[b]),
          .ram_waddr(bank_waddr[b]),
          .ram_wdata(bank_wdata[b]),
          .ram_re   (lookup_read[K] || scrub_read[b][c]),
          .ram_raddr(lookup_read[K] ? lookup_set[K] : scrub_read_set[b]),
          .ram_rdata(ram_row[K])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q <= '0;
    end else begin
      last_write_q <= bank_we;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      if (bank_we[b]) begin
        last_set_q[b] <= bank_waddr[b];
        last_row_q[b] <= bank_wdata[b];
      end
    end
  end

  vgm_cache_tag_scrub u_scrub (
      .clk                 (clk),
      .rst_n               (rst_n),
      .window_tag_num_claim(window_tag_num_claim),
      .window_tag_claim_num(window_tag_claim_num),
      .tag_scrub_alloc     (bank_alloc != '0),
      .tag_scrub_alloc_num (t1_num_q),
      .scrub_tag_init      (scrub_init),
      .scrub_tag_wait      (scrub_wait),
      .scrub_tag_hungry    (scrub_hungry),
      .tag_scrub_copy_busy (copy_busy),
      .tag_scrub_bank_write(bank_alloc),
      .tag_scrub_rdata     (copy_rdata),
      .tag_scrub_last_write(last_write_q),
      .tag_scrub_last_set  (last_set_q),
      .tag_scrub_last_row  (last_row_q),
      .scrub_tag_read      (scrub_read),
      .scrub_tag_read_set  (scrub_read_set),
      .scrub_tag_write     (scrub_write),
      .scrub_tag_write_set (scrub_write_set),
      .scrub_tag_write_row (scrub_write_row)
  );

  // ---------------------------------------------------------------------------
  // Request registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t1_probe_q <= 1'b0;
      t1_flip_q  <= 1'b0;
      t1_num_q   <= '0;
    end else if (load) begin
      t1_valid_q <= 1'b1;
      t1_probe_q <= !win_accept;
      t1_flip_q  <= !win_accept && prefetch_tag_probe.pin;
      t1_num_q   <= load_num;
    end else if (t1_done) begin
      t1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (win_accept) begin
      t1_meta_q <= win.meta;
    end
  end

  // Per-slot allocation and drop state is control state of the request
  logic [BANK_NUM-1:0][SLOT_W-1:0] alloc_slot;
  logic [   SLOTS-1:0]             limit_drop;
  logic [BANK_NUM-1:0][       1:0] bank_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_need_q   <= '0;
      slot_merged_q <= '0;
      slot_alloc_q  <= '0;
      slot_drop_q   <= '0;
      slot_fill_q   <= '0;
    end else if (load) begin
      slot_merged_q <= load_merged;
      slot_alloc_q  <= '0;
      slot_drop_q   <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < BANK_NUM; b++) begin
          slot_need_q[slot_of(c, b)] <= load_chan[c].need[b];
        end
      end
    end else begin
      slot_drop_q <= slot_drop_q | limit_drop;
      for (int b = 0; b < BANK_NUM; b++) begin
        if (bank_alloc[b]) begin
          slot_alloc_q[slot_of(int'(bank_channel[b]), b)] <= 1'b1;
          slot_fill_q[slot_of(int'(bank_channel[b]), b)]  <= alloc_slot[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < BANK_NUM; b++) begin
          slot_tile_q[slot_of(c, b)] <= load_chan[c].tile[b];
          slot_set_q[slot_of(c, b)]  <= set_index(load_chan[c].tile[b]);
          slot_ltag_q[slot_of(c, b)] <= line_tag(load_chan[c].tile[b]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  // Lines of the armed number are pinned while the flip is armed and until
  // the unpin pulse after its band's first line.
  logic                pin_active_q;
  logic [BUFNUM_W-1:0] pin_num_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_active_q <= 1'b0;
      pin_num_q    <= '0;
    end else if (window_tag_flip_valid) begin
      pin_active_q <= 1'b1;
      pin_num_q    <= window_tag_flip_num;
    end else if (prefetch_tag_unpin) begin
      pin_active_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Compare and victims per bank
  // ---------------------------------------------------------------------------
  tag_row_t [   SLOTS-1:0]            row;
  logic     [   SLOTS-1:0]            hit;
  logic     [   SLOTS-1:0][WAY_W-1:0] hit_way;
  logic     [BANK_NUM-1:0]            bank_want;
  logic     [BANK_NUM-1:0]            bank_more;
  logic     [BANK_NUM-1:0][WAY_W-1:0] bank_victim;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      int unsigned b;
      b      = k % BANK_NUM;
      row[k] = ram_row[k];
      if (last_write_q[b] && (last_set_q[b] == slot_set_q[k])) begin
        row[k] = last_row_q[b];
      end
    end
  end

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_lookup
    tag_row_t [NUM_CHANNELS-1:0]             bank_row;
    logic     [NUM_CHANNELS-1:0]             bank_need;
    logic     [NUM_CHANNELS-1:0]             bank_merged;
    logic     [NUM_CHANNELS-1:0]             bank_dropped;
    logic     [NUM_CHANNELS-1:0][LTAG_W-1:0] bank_ltag;
    logic     [NUM_CHANNELS-1:0][ SET_W-1:0] bank_set;
    logic     [NUM_CHANNELS-1:0]             bank_hit;
    logic     [NUM_CHANNELS-1:0][ WAY_W-1:0] bank_hit_way;
    logic     [NUM_CHANNELS-1:0]             bank_limit_drop;

    always_comb begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bank_row[c]               = row[slot_of(c, b)];
        bank_need[c]              = slot_need_q[slot_of(c, b)];
        bank_merged[c]            = slot_merged_q[slot_of(c, b)];
        bank_dropped[c]           = slot_drop_q[slot_of(c, b)];
        bank_ltag[c]              = slot_ltag_q[slot_of(c, b)];
        bank_set[c]               = slot_set_q[slot_of(c, b)];
        hit[slot_of(c, b)]        = bank_hit[c];
        hit_way[slot_of(c, b)]    = bank_hit_way[c];
        limit_drop[slot_of(c, b)] = bank_limit_drop[c];
      end
    end

    vgm_cache_tag_bank u_bank (
        .lookup_valid   (t1_valid_q),
        .lookup_num     (t1_num_q),
        .lookup_flip    (t1_flip_q),
        .lookup_row     (bank_row),
        .lookup_need    (bank_need),
        .lookup_merged  (bank_merged),
        .lookup_dropped (bank_dropped),
        .lookup_ltag    (bank_ltag),
        .lookup_set     (bank_set),
        .pin_active     (pin_active_q),
        .pin_num        (pin_num_q),
        .bank_hit       (bank_hit),
        .bank_hit_way   (bank_hit_way),
        .bank_limit_drop(bank_limit_drop),
        .bank_want      (bank_want[b]),
        .bank_more      (bank_more[b]),
        .bank_channel   (bank_channel[b]),
        .bank_victim    (bank_victim[b]),
        .bank_write_set (alloc_set[b]),
        .bank_write_row (alloc_row[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Allocation, one per bank and cycle
  // ---------------------------------------------------------------------------
  // A request allocates in every bank with a miss while read IDs and fill
  // slots last, in bank order. A probe leaves the reserve free and allocates
  // only while the probe write queue has room for a whole row.
  logic [BANK_NUM-1:0][1:0] want_rank;
  logic [BANK_NUM-1:0][1:0] alloc_rank;
  logic [BANK_NUM-1:0]      bank_done;
  logic                     probe_abandon;
  logic                     demand_waiting;
  logic                     all_done;

  always_comb begin
    logic [1:0] wants;
    logic [1:0] allocs;
    wants  = '0;
    allocs = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      want_rank[b] = wants;
      wants        = wants + 2'(bank_want[b]);
      if (t1_probe_q) begin
        bank_alloc[b] = bank_want[b] && pwq_tag_ready &&
                        (RCOUNT_W'(want_rank[b]) + RCOUNT_W'(RID_RESERVE) < rid_tag_rid_count) &&
                        (SCOUNT_W'(want_rank[b]) + SCOUNT_W'(SLOT_RESERVE) < rid_tag_slot_count);
      end else begin
        bank_alloc[b] = bank_want[b] && (RCOUNT_W'(want_rank[b]) < rid_tag_rid_count) &&
                        (SCOUNT_W'(want_rank[b]) < rid_tag_slot_count);
      end
      alloc_rank[b] = allocs;
      allocs        = allocs + 2'(bank_alloc[b]);
      alloc_slot[b] = rid_tag_free_slot[alloc_rank[b]];
      bank_done[b]  = !bank_want[b] || (bank_alloc[b] && !bank_more[b]);
    end
  end

  // A probe that cannot allocate gives way to a waiting demand request and
  // drops the tiles it has left. The probe turn is left out of this test
  // because it depends on the stage finishing.
  assign demand_waiting = win_valid && demand_open;
  assign probe_abandon  = t1_valid_q && t1_probe_q && (bank_want != '0) && (bank_alloc == '0) &&
                          demand_waiting;
  assign all_done = bank_done == '1;
  assign t1_done = t1_valid_q && ((all_done && (t1_probe_q || queue_tag_ready)) || probe_abandon);

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      tag_rid_alloc[b]            = bank_alloc[b];
      tag_rid_alloc_info[b].tile  = slot_tile_q[slot_of(int'(bank_channel[b]), b)];
      tag_rid_alloc_info[b].num   = t1_num_q;
      tag_rid_alloc_info[b].slot  = alloc_slot[b];
      tag_rid_alloc_info[b].probe = t1_probe_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue entry and probe write queue entry
  // ---------------------------------------------------------------------------
  always_comb begin
    tag_queue_entry.meta = t1_meta_q;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        int unsigned k;
        logic        alloc_now;
        k                          = slot_of(c, b);
        alloc_now                  = bank_alloc[b] && (bank_channel[b] == 2'(c));
        tag_queue_entry.line[c][b] = '0;
        if (slot_need_q[k]) begin
          tag_queue_entry.line[c][b].need  = 1'b1;
          tag_queue_entry.line[c][b].set   = slot_set_q[k];
          tag_queue_entry.line[c][b].way   = hit[k] ? hit_way[k] : bank_victim[b];
          tag_queue_entry.line[c][b].alloc = !slot_merged_q[k] && (slot_alloc_q[k] || alloc_now);
          tag_queue_entry.line[c][b].slot  = slot_alloc_q[k] ? slot_fill_q[k] : alloc_slot[b];
        end
      end
    end
  end

  assign tag_queue_valid = t1_valid_q && !t1_probe_q && all_done && queue_tag_ready;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      tag_pwq_valid[b]      = t1_probe_q && bank_alloc[b];
      tag_pwq_entry[b].mark = queue_tag_tail_seq;
      tag_pwq_entry[b].bank = BANK_W'(b);
      tag_pwq_entry[b].set  = alloc_set[b];
      tag_pwq_entry[b].way  = bank_victim[b];
      tag_pwq_entry[b].slot = alloc_slot[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer numbers still in use
  // ---------------------------------------------------------------------------
  // A number is busy while requests carrying it are between the window stage
  // and the queue, while the queue still holds the last entry that used it,
  // and while a fill slot allocated under it is held.
  logic [BUFNUM_NUM-1:0][       2:0] num_inflight_q;
  logic [BUFNUM_NUM-1:0]             num_seen_q;
  logic [BUFNUM_NUM-1:0][QSEQ_W-1:0] num_last_seq_q;
  logic [BUFNUM_NUM-1:0]             num_issue;
  logic [BUFNUM_NUM-1:0]             num_retire;
  logic [BUFNUM_NUM-1:0]             num_live;

  function automatic logic seq_live(input logic [QSEQ_W-1:0] seq, input logic [QSEQ_W-1:0] head,
                                    input logic [QCOUNT_W-1:0] count);
    logic [QSEQ_W-1:0] distance;
    distance = seq - head;
    return ({1'b0, distance} < {1'b0, count});
  endfunction

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      num_issue[n] = window_tag_issue && (window_tag_issue_num == BUFNUM_W'(n));
      num_retire[n] = tag_queue_valid && (t1_num_q == BUFNUM_W'(n));
      num_live[n] = num_seen_q[n] &&
          seq_live(num_last_seq_q[n], queue_tag_head_seq, queue_tag_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      num_inflight_q <= '0;
      num_seen_q     <= '0;
      num_last_seq_q <= '0;
    end else begin
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        if (num_issue[n] && !num_retire[n]) begin
          num_inflight_q[n] <= num_inflight_q[n] + 1'b1;
        end else if (num_retire[n] && !num_issue[n]) begin
          num_inflight_q[n] <= num_inflight_q[n] - 1'b1;
        end
        if (num_retire[n]) begin
          num_seen_q[n]     <= 1'b1;
          num_last_seq_q[n] <= queue_tag_tail_seq;
        end else begin
          num_seen_q[n] <= num_live[n];
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      tag_window_num_busy[n] = (num_inflight_q[n] != '0) || num_live[n] || rid_tag_num_held[n] ||
                               (t1_valid_q && (t1_num_q == BUFNUM_W'(n)));
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  logic slot_short;
  logic rid_short;

  always_comb begin
    slot_short = 1'b0;
    rid_short  = 1'b0;
    if (t1_valid_q && t1_probe_q) begin
      slot_short = (bank_want != '0) && (rid_tag_slot_count <= SCOUNT_W'(SLOT_RESERVE));
      rid_short  = rid_tag_rid_count <= RCOUNT_W'(RID_RESERVE);
    end else if (t1_valid_q) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        if (bank_want[b] && (SCOUNT_W'(want_rank[b]) >= rid_tag_slot_count)) begin
          slot_short = 1'b1;
          if (RCOUNT_W'(want_rank[b]) >= rid_tag_rid_count) begin
            rid_short = 1'b1;
          end
        end
      end
    end
  end

  assign tag_stats_probe_fill = t1_probe_q ? (BANK_W + 1)'($countones(bank_alloc)) : '0;
  assign tag_stats_slot_wait  = slot_short && !rid_short;

  // ---------------------------------------------------------------------------
  // Flip prefetch statistics
  // ---------------------------------------------------------------------------
  // A tile dropped at the pin limit stays dropped while its probe stays, so
  // only the first cycle of each drop is counted.
  assign tag_stats_flip_fill    = t1_flip_q ? (BANK_W + 1)'($countones(bank_alloc)) : '0;
  assign tag_stats_flip_drop    = 4'($countones(limit_drop & ~slot_drop_q));
  assign tag_stats_flip_abandon = probe_abandon && t1_flip_q;

endmodule
