// =============================================================================
// vgm_cache_tag.sv : pair and probe lookup ports, allocation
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
    input  logic         [  RCOUNT_W-1:0]             rid_tag_flip_rid_count,
    input  logic         [  SCOUNT_W-1:0]             rid_tag_flip_slot_count,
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
    output logic         [      BANK_W:0]             tag_stats_probe_fill,
    output logic                                      tag_stats_probe_busy,
    output logic                                      tag_stats_slot_wait,
    // flip prefetch statistics
    output logic         [      BANK_W:0]             tag_stats_flip_fill,
    output logic         [           3:0]             tag_stats_flip_drop
);

  // Pair lookup k = c * BANK_NUM + b is channel c in bank b, read through
  // copy c of bank b's tag RAM. The probe port reads through PROBE_COPY.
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
  logic      [  BANK_NUM-1:0][TAG_COPY_NUM-1:0] scrub_read;
  logic      [  BANK_NUM-1:0][       SET_W-1:0] scrub_read_set;
  logic      [  BANK_NUM-1:0]                   scrub_write;
  logic      [  BANK_NUM-1:0][       SET_W-1:0] scrub_write_set;
  tag_row_t  [  BANK_NUM-1:0]                   scrub_write_row;

  // ---------------------------------------------------------------------------
  // Pair in the pair port
  // ---------------------------------------------------------------------------
  logic                                         pair_valid_q;
  logic      [  BUFNUM_W-1:0]                   pair_num_q;
  win_meta_t                                    pair_meta_q;
  logic      [     SLOTS-1:0]                   slot_need_q;
  tile_t     [     SLOTS-1:0]                   slot_tile_q;
  logic      [     SLOTS-1:0][       SET_W-1:0] slot_set_q;
  logic      [     SLOTS-1:0][      LTAG_W-1:0] slot_ltag_q;
  logic      [     SLOTS-1:0]                   slot_merged_q;
  logic      [     SLOTS-1:0]                   slot_alloc_q;
  logic      [     SLOTS-1:0][      SLOT_W-1:0] slot_fill_q;
  logic                                         pair_done;
  logic                                         pair_free;

  assign pair_free = !pair_valid_q || pair_done;

  // ---------------------------------------------------------------------------
  // Pair accept
  // ---------------------------------------------------------------------------
  // A pair waits for room in the queue before it enters, so it never holds
  // the port while the queue is full.
  logic             queue_room;
  logic             win_accept;
  logic [SLOTS-1:0] load_merged;

  assign queue_room = ({1'b0, queue_tag_count} + (QCOUNT_W + 1)'(pair_valid_q)) <
                      (QCOUNT_W + 1)'(QUEUE_DEPTH);
  assign win_ready  = pair_free && !scrub_init && !scrub_hungry && !scrub_wait[win.num] && queue_room;
  assign win_accept = win_valid && win_ready;

  // Tiles equal to a lower channel's tile of the same bank are merged
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        load_merged[slot_of(c, b)] = 1'b0;
        for (int o = 0; o < c; o++) begin
          if (win.chan[o].need[b] && (win.chan[o].tile[b] == win.chan[c].tile[b])) begin
            load_merged[slot_of(c, b)] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag RAMs, four read copies per bank written together
  // ---------------------------------------------------------------------------
  logic     [BANK_NUM-1:0][TAG_COPY_NUM-1:0]            lookup_read;
  logic     [BANK_NUM-1:0][TAG_COPY_NUM-1:0][SET_W-1:0] lookup_set;
  logic     [BANK_NUM-1:0][TAG_COPY_NUM-1:0]            ram_read;
  logic     [BANK_NUM-1:0][TAG_COPY_NUM-1:0][SET_W-1:0] ram_read_set;
  tag_row_t [BANK_NUM-1:0][TAG_COPY_NUM-1:0]            ram_row;
  tag_row_t [BANK_NUM-1:0]                              probe_row;
  logic     [BANK_NUM-1:0]                              probe_read;
  logic     [BANK_NUM-1:0][       SET_W-1:0]            probe_read_set;
  logic     [BANK_NUM-1:0]                              pair_alloc;
  logic     [BANK_NUM-1:0][       SET_W-1:0]            pair_write_set;
  tag_row_t [BANK_NUM-1:0]                              pair_write_row;
  logic     [BANK_NUM-1:0]                              probe_alloc;
  logic     [BANK_NUM-1:0][       SET_W-1:0]            probe_write_set;
  tag_row_t [BANK_NUM-1:0]                              probe_write_row;
  logic     [BANK_NUM-1:0]                              bank_alloc;
  logic     [BANK_NUM-1:0]                              bank_we;
  logic     [BANK_NUM-1:0][       SET_W-1:0]            bank_waddr;
  tag_row_t [BANK_NUM-1:0]                              bank_wdata;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int c = 0; c < COPY_NUM; c++) begin
        if (win_accept) begin
          lookup_read[b][c] = win.chan[c].need[b];
          lookup_set[b][c]  = set_index(win.chan[c].tile[b]);
        end else begin
          lookup_read[b][c] = pair_valid_q && !pair_done && slot_need_q[slot_of(c, b)];
          lookup_set[b][c]  = slot_set_q[slot_of(c, b)];
        end
      end
      lookup_read[b][PROBE_COPY] = probe_read[b];
      lookup_set[b][PROBE_COPY]  = probe_read_set[b];
      probe_row[b]               = ram_row[b][PROBE_COPY];

      for (int c = 0; c < TAG_COPY_NUM; c++) begin
        ram_read[b][c]     = lookup_read[b][c] || scrub_read[b][c];
        ram_read_set[b][c] = lookup_read[b][c] ? lookup_set[b][c] : scrub_read_set[b];
      end

      // One allocation per bank and cycle, the pair port's first
      bank_alloc[b] = pair_alloc[b] || probe_alloc[b];
      bank_we[b]    = bank_alloc[b] || scrub_write[b];
      if (pair_alloc[b]) begin
        bank_waddr[b] = pair_write_set[b];
        bank_wdata[b] = pair_write_row[b];
      end else if (probe_alloc[b]) begin
        bank_waddr[b] = probe_write_set[b];
        bank_wdata[b] = probe_write_row[b];
      end else begin
        bank_waddr[b] = scrub_write_set[b];
        bank_wdata[b] = scrub_write_row[b];
      end
    end
  end

  vgm_cache_tag_ram u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .ram_read     (ram_read),
      .ram_read_set (ram_read_set),
      .ram_row      (ram_row),
      .ram_write    (bank_we),
      .ram_write_set(bank_waddr),
      .ram_write_row(bank_wdata)
  );

  // Numbers that lines were allocated under in this cycle
  logic                  probe_valid;
  logic                  probe_flip;
  logic [  BUFNUM_W-1:0] probe_num;
  logic [BUFNUM_NUM-1:0] alloc_num;

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      alloc_num[n] = ((pair_alloc != '0) && (pair_num_q == BUFNUM_W'(n))) ||
                     ((probe_alloc != '0) && (probe_num == BUFNUM_W'(n)));
    end
  end

  vgm_cache_tag_scrub u_scrub (
      .clk                 (clk),
      .rst_n               (rst_n),
      .window_tag_num_claim(window_tag_num_claim),
      .window_tag_claim_num(window_tag_claim_num),
      .tag_scrub_alloc_num (alloc_num),
      .scrub_tag_init      (scrub_init),
      .scrub_tag_wait      (scrub_wait),
      .scrub_tag_hungry    (scrub_hungry),
      .tag_scrub_copy_busy (lookup_read),
      .tag_scrub_bank_write(bank_alloc),
      .tag_scrub_rdata     (ram_row),
      .scrub_tag_read      (scrub_read),
      .scrub_tag_read_set  (scrub_read_set),
      .scrub_tag_write     (scrub_write),
      .scrub_tag_write_set (scrub_write_set),
      .scrub_tag_write_row (scrub_write_row)
  );

  // ---------------------------------------------------------------------------
  // Pair registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
      pair_num_q   <= '0;
    end else if (win_accept) begin
      pair_valid_q <= 1'b1;
      pair_num_q   <= win.num;
    end else if (pair_done) begin
      pair_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (win_accept) begin
      pair_meta_q <= win.meta;
    end
  end

  // Allocation state of each lookup is control state of the pair
  logic [BANK_NUM-1:0][SLOT_W-1:0] alloc_slot;
  logic [BANK_NUM-1:0][       1:0] bank_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_need_q   <= '0;
      slot_merged_q <= '0;
      slot_alloc_q  <= '0;
      slot_fill_q   <= '0;
    end else if (win_accept) begin
      slot_merged_q <= load_merged;
      slot_alloc_q  <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < BANK_NUM; b++) begin
          slot_need_q[slot_of(c, b)] <= win.chan[c].need[b];
        end
      end
    end else begin
      for (int b = 0; b < BANK_NUM; b++) begin
        if (pair_alloc[b]) begin
          slot_alloc_q[slot_of(int'(bank_channel[b]), b)] <= 1'b1;
          slot_fill_q[slot_of(int'(bank_channel[b]), b)]  <= alloc_slot[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_accept) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < BANK_NUM; b++) begin
          slot_tile_q[slot_of(c, b)] <= win.chan[c].tile[b];
          slot_set_q[slot_of(c, b)]  <= set_index(win.chan[c].tile[b]);
          slot_ltag_q[slot_of(c, b)] <= line_tag(win.chan[c].tile[b]);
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
  // Pair compare and victims per bank
  // ---------------------------------------------------------------------------
  tag_row_t [   SLOTS-1:0]                                row;
  logic     [   SLOTS-1:0]                                hit;
  logic     [   SLOTS-1:0][       WAY_W-1:0]              hit_way;
  logic     [BANK_NUM-1:0][NUM_CHANNELS-1:0]              pair_need;
  logic     [BANK_NUM-1:0][NUM_CHANNELS-1:0][  SET_W-1:0] pair_set;
  logic     [BANK_NUM-1:0][NUM_CHANNELS-1:0][WAY_NUM-1:0] pair_hit_vec;
  logic     [BANK_NUM-1:0]                                bank_want;
  logic     [BANK_NUM-1:0]                                bank_more;
  logic     [BANK_NUM-1:0][       WAY_W-1:0]              bank_victim;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        row[slot_of(c, b)] = ram_row[b][c];
      end
    end
  end

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_lookup
    tag_row_t [NUM_CHANNELS-1:0]             bank_row;
    logic     [NUM_CHANNELS-1:0]             bank_merged;
    logic     [NUM_CHANNELS-1:0][LTAG_W-1:0] bank_ltag;
    logic     [NUM_CHANNELS-1:0]             bank_hit;
    logic     [NUM_CHANNELS-1:0][ WAY_W-1:0] bank_hit_way;
    /* verilator lint_off UNUSEDSIGNAL */
    // A pair is never a flip probe, so nothing is dropped at the pin limit
    logic     [NUM_CHANNELS-1:0]             bank_limit_drop;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bank_row[c]            = row[slot_of(c, b)];
        pair_need[b][c]        = slot_need_q[slot_of(c, b)];
        bank_merged[c]         = slot_merged_q[slot_of(c, b)];
        bank_ltag[c]           = slot_ltag_q[slot_of(c, b)];
        pair_set[b][c]         = slot_set_q[slot_of(c, b)];
        hit[slot_of(c, b)]     = bank_hit[c];
        hit_way[slot_of(c, b)] = bank_hit_way[c];
      end
    end

    vgm_cache_tag_bank u_bank (
        .lookup_valid   (pair_valid_q),
        .lookup_num     (pair_num_q),
        .lookup_flip    (1'b0),
        .lookup_row     (bank_row),
        .lookup_need    (pair_need[b]),
        .lookup_merged  (bank_merged),
        .lookup_dropped ('0),
        .lookup_ltag    (bank_ltag),
        .lookup_set     (pair_set[b]),
        .lookup_skip    ('0),
        .pin_active     (pin_active_q),
        .pin_num        (pin_num_q),
        .bank_hit_vec   (pair_hit_vec[b]),
        .bank_hit       (bank_hit),
        .bank_hit_way   (bank_hit_way),
        .bank_limit_drop(bank_limit_drop),
        .bank_want      (bank_want[b]),
        .bank_more      (bank_more[b]),
        .bank_channel   (bank_channel[b]),
        .bank_victim    (bank_victim[b]),
        .bank_write_set (pair_write_set[b]),
        .bank_write_row (pair_write_row[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Probe port
  // ---------------------------------------------------------------------------
  tile_t [BANK_NUM-1:0]            probe_alloc_tile;
  logic  [BANK_NUM-1:0][WAY_W-1:0] probe_victim;
  logic                            probe_slot_wait;
  logic  [BANK_NUM-1:0]            probe_first_drop;

  vgm_cache_tag_probe u_probe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .prefetch_tag_probe_valid(prefetch_tag_probe_valid),
      .tag_prefetch_probe_ready(tag_prefetch_probe_ready),
      .prefetch_tag_probe      (prefetch_tag_probe),
      .window_tag_newest_valid (window_tag_newest_valid),
      .window_tag_newest_num   (window_tag_newest_num),
      .window_tag_flip_valid   (window_tag_flip_valid),
      .window_tag_flip_num     (window_tag_flip_num),
      .window_tag_num_claim    (window_tag_num_claim),
      .window_tag_claim_num    (window_tag_claim_num),
      .scrub_probe_init        (scrub_init),
      .scrub_probe_hungry      (scrub_hungry),
      .scrub_probe_wait        (scrub_wait),
      .probe_ram_read          (probe_read),
      .probe_ram_read_set      (probe_read_set),
      .ram_probe_row           (probe_row),
      .pin_active              (pin_active_q),
      .pin_num                 (pin_num_q),
      .pair_probe_valid        (pair_valid_q),
      .pair_probe_need         (pair_need),
      .pair_probe_set          (pair_set),
      .pair_probe_hit_vec      (pair_hit_vec),
      .pair_probe_want         (bank_want),
      .rid_tag_rid_count       (rid_tag_rid_count),
      .rid_tag_slot_count      (rid_tag_slot_count),
      .rid_tag_flip_rid_count  (rid_tag_flip_rid_count),
      .rid_tag_flip_slot_count (rid_tag_flip_slot_count),
      .pwq_tag_ready           (pwq_tag_ready),
      .probe_alloc             (probe_alloc),
      .probe_alloc_tile        (probe_alloc_tile),
      .probe_victim            (probe_victim),
      .probe_write_set         (probe_write_set),
      .probe_write_row         (probe_write_row),
      .probe_valid             (probe_valid),
      .probe_flip              (probe_flip),
      .probe_num               (probe_num),
      .probe_slot_wait         (probe_slot_wait),
      .probe_first_drop        (probe_first_drop)
  );

  // ---------------------------------------------------------------------------
  // Pair allocation
  // ---------------------------------------------------------------------------
  // The pair allocates in every bank with a miss while read IDs and fill slots
  // last, in bank order. Slots are handed out in bank order over both ports.
  logic [BANK_NUM-1:0][1:0] want_rank;
  logic [BANK_NUM-1:0][1:0] alloc_rank;
  logic [BANK_NUM-1:0]      bank_done;
  logic                     all_done;

  always_comb begin
    logic [1:0] wants;
    logic [1:0] allocs;
    wants  = '0;
    allocs = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      want_rank[b] = wants;
      wants = wants + 2'(bank_want[b]);
      pair_alloc[b] = bank_want[b] && (RCOUNT_W'(want_rank[b]) < rid_tag_rid_count) &&
                      (SCOUNT_W'(want_rank[b]) < rid_tag_slot_count);
      alloc_rank[b] = allocs;
      allocs = allocs + 2'(bank_alloc[b]);
      alloc_slot[b] = rid_tag_free_slot[alloc_rank[b]];
      bank_done[b] = !bank_want[b] || (pair_alloc[b] && !bank_more[b]);
    end
  end

  assign all_done  = bank_done == '1;
  assign pair_done = pair_valid_q && all_done && queue_tag_ready;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      tag_rid_alloc[b] = bank_alloc[b];
      tag_rid_alloc_info[b].tile = pair_alloc[b] ? slot_tile_q[slot_of(int'(bank_channel[b]), b)] :
          probe_alloc_tile[b];
      tag_rid_alloc_info[b].num = pair_alloc[b] ? pair_num_q : probe_num;
      tag_rid_alloc_info[b].slot = alloc_slot[b];
      tag_rid_alloc_info[b].probe = !pair_alloc[b];
      tag_rid_alloc_info[b].flip = !pair_alloc[b] && probe_flip;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue entry and probe write queue entries
  // ---------------------------------------------------------------------------
  always_comb begin
    tag_queue_entry.meta = pair_meta_q;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        int unsigned k;
        logic        alloc_now;
        k                          = slot_of(c, b);
        alloc_now                  = pair_alloc[b] && (bank_channel[b] == 2'(c));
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

  assign tag_queue_valid = pair_done;

  // A probe line allocated in the cycle a pair is pushed goes behind that
  // pair, because the pair was looked up against the old row.
  logic [QSEQ_W-1:0] probe_mark;

  assign probe_mark = queue_tag_tail_seq + QSEQ_W'(tag_queue_valid);

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      tag_pwq_valid[b]      = probe_alloc[b];
      tag_pwq_entry[b].mark = probe_mark;
      tag_pwq_entry[b].bank = BANK_W'(b);
      tag_pwq_entry[b].set  = probe_write_set[b];
      tag_pwq_entry[b].way  = probe_victim[b];
      tag_pwq_entry[b].slot = alloc_slot[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer numbers still in use
  // ---------------------------------------------------------------------------
  // A number is busy while requests carrying it are between the window stage
  // and the queue, while the queue still holds the last entry that used it,
  // while a probe holds it in the probe port and while a fill slot allocated
  // under it is held.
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
      num_retire[n] = tag_queue_valid && (pair_num_q == BUFNUM_W'(n));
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
                               (pair_valid_q && (pair_num_q == BUFNUM_W'(n))) ||
                               (probe_valid && (probe_num == BUFNUM_W'(n)));
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  // A pair cycle counts as a slot wait only if no bank short of a slot is
  // also short of a read ID
  logic pair_slot_short;
  logic pair_rid_short;

  always_comb begin
    pair_slot_short = 1'b0;
    pair_rid_short  = 1'b0;
    for (int b = 0; b < BANK_NUM; b++) begin
      if (bank_want[b] && (SCOUNT_W'(want_rank[b]) >= rid_tag_slot_count)) begin
        pair_slot_short = 1'b1;
        if (RCOUNT_W'(want_rank[b]) >= rid_tag_rid_count) begin
          pair_rid_short = 1'b1;
        end
      end
    end
  end

  assign tag_stats_probe_fill = (BANK_W + 1)'($countones(probe_alloc));
  assign tag_stats_probe_busy = probe_valid;
  assign tag_stats_slot_wait  = (pair_slot_short && !pair_rid_short) || probe_slot_wait;

  // A tile dropped at the pin limit stays dropped while its probe stays, so
  // only the first cycle of each drop is counted.
  assign tag_stats_flip_fill  = probe_flip ? (BANK_W + 1)'($countones(probe_alloc)) : '0;
  assign tag_stats_flip_drop  = 4'($countones(probe_first_drop));

endmodule
