// =============================================================================
// vgm_cache_tag.sv : channel-window lookup, probes, victims and allocation
// =============================================================================
module vgm_cache_tag
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // window requests
    input  logic                                                     win_valid,
    output logic                                                     win_ready,
    input  win_req_t                                                 win,
    input  logic                                                     window_tag_issue,
    input  logic         [    BUFNUM_W-1:0]                          window_tag_issue_num,
    // buffer numbers
    input  logic                                                     window_tag_num_claim,
    input  logic         [    BUFNUM_W-1:0]                          window_tag_claim_num,
    output logic         [  BUFNUM_NUM-1:0]                          tag_window_num_busy,
    input  logic                                                     window_tag_newest_valid,
    input  logic         [    BUFNUM_W-1:0]                          window_tag_newest_num,
    input  logic                                                     window_tag_flip_valid,
    input  logic         [    BUFNUM_W-1:0]                          window_tag_flip_num,
    // prefetch probes
    input  logic                                                     prefetch_tag_probe_valid,
    output logic                                                     tag_prefetch_probe_ready,
    input  probe_t                                                   prefetch_tag_probe,
    input  logic                                                     prefetch_tag_unpin,
    output logic                                                     tag_stats_probe_fill,
    // MSHR allocation
    input  logic         [    MCOUNT_W-1:0]                          mshr_tag_free_count,
    input  logic         [    BANK_NUM-1:0][  MSHR_W-1:0]            mshr_tag_free_id,
    output logic         [    BANK_NUM-1:0]                          tag_mshr_alloc,
    output logic         [    BANK_NUM-1:0][  MSHR_W-1:0]            tag_mshr_alloc_id,
    output mshr_info_t   [    BANK_NUM-1:0]                          tag_mshr_alloc_info,
    // request queue
    output logic                                                     tag_queue_valid,
    input  logic                                                     queue_tag_ready,
    output queue_entry_t                                             tag_queue_entry,
    input  logic         [      QSEQ_W-1:0]                          queue_tag_tail_seq,
    input  logic         [      QSEQ_W-1:0]                          queue_tag_head_seq,
    input  logic         [    QCOUNT_W-1:0]                          queue_tag_count,
    // line state for the data stage
    input  logic         [NUM_CHANNELS-1:0][BANK_NUM-1:0][SET_W-1:0] data_tag_query_set,
    input  logic         [NUM_CHANNELS-1:0][BANK_NUM-1:0][WAY_W-1:0] data_tag_query_way,
    output logic         [NUM_CHANNELS-1:0][BANK_NUM-1:0]            tag_data_query_busy,
    input  logic                                                     data_tag_filled,
    input  logic         [      BANK_W-1:0]                          data_tag_filled_bank,
    input  logic         [       SET_W-1:0]                          data_tag_filled_set,
    input  logic         [       WAY_W-1:0]                          data_tag_filled_way
);

  // Lookup slots: slot c * BANK_NUM + b is channel c in bank b, the last
  // slot is the probe.
  localparam int unsigned DSLOTS = NUM_CHANNELS * BANK_NUM;
  localparam int unsigned SLOTS = DSLOTS + 1;
  localparam int unsigned PSLOT = DSLOTS;
  localparam int unsigned LGEN_W = QSEQ_W - GEN_W;

  // ---------------------------------------------------------------------------
  // Line state in flops
  // ---------------------------------------------------------------------------
  set_state_t [BANK_NUM-1:0][ SET_NUM-1:0] line_state;

  // ---------------------------------------------------------------------------
  // Lookup stage registers
  // ---------------------------------------------------------------------------
  logic                                    t1_valid_q;
  logic                                    t1_first_q;
  win_meta_t                               t1_meta_q;
  logic       [BUFNUM_W-1:0]               t1_num_q;
  logic                                    p1_valid_q;
  logic                                    p1_first_q;
  logic                                    p1_pin_q;
  logic       [BUFNUM_W-1:0]               p1_num_q;

  set_state_t [   SLOTS-1:0]               slot_state_next;
  set_state_t [   SLOTS-1:0]               slot_state_load;
  logic       [   SLOTS-1:0]               slot_need_q;
  tile_t      [   SLOTS-1:0]               slot_tile_q;
  logic       [   SLOTS-1:0][   SET_W-1:0] slot_set_q;
  logic       [   SLOTS-1:0][  LTAG_W-1:0] slot_ltag_q;
  set_state_t [   SLOTS-1:0]               slot_state_q;
  tag_row_t   [   SLOTS-1:0]               slot_row_q;
  logic       [   SLOTS-1:0]               slot_bypass_q;
  tag_row_t   [   SLOTS-1:0]               slot_bypass_row_q;
  logic       [  BANK_W-1:0]               p1_bank_q;

  logic                                    t1_advance;
  logic                                    win_accept;
  logic                                    probe_accept;
  logic                                    p1_done;

  // Bank write of this cycle, at most one per bank
  logic       [BANK_NUM-1:0]               bank_write;
  logic       [BANK_NUM-1:0][   SET_W-1:0] bank_write_set;
  logic       [BANK_NUM-1:0][   WAY_W-1:0] bank_write_way;
  tag_row_t   [BANK_NUM-1:0]               bank_write_row;
  logic       [BANK_NUM-1:0]               bank_write_pin;
  logic       [BANK_NUM-1:0][BUFNUM_W-1:0] bank_write_num;
  logic       [BANK_NUM-1:0]               bank_probe_touch;

  // Queue push of this cycle
  logic       [  DSLOTS-1:0]               push_touch;
  logic       [  DSLOTS-1:0][   WAY_W-1:0] use_way;
  logic       [   GEN_W-1:0]               tail_gen;
  logic       [   GEN_W-1:0]               head_gen;
  logic       [   GEN_W-1:0]               newest_gen;
  logic                                    gen_advance;
  logic       [   GEN_W-1:0]               next_gen;
  logic       [  QSEQ_W-1:0]               tail_next;
  logic       [   GEN_W-1:0]               tail_prev;

  function automatic int unsigned slot_bank(input int unsigned k);
    return k % BANK_NUM;
  endfunction

  // ---------------------------------------------------------------------------
  // Replacement helpers
  // ---------------------------------------------------------------------------
  function automatic logic [WAY_W-1:0] plru_pick(
      input logic [WAY_NUM-1:0] legal, input logic [WAY_NUM-1:0] invalid, input logic [2:0] plru);
    logic [WAY_NUM-1:0] empty;
    logic [  WAY_W-1:0] first_empty;
    logic               right;
    empty       = legal & invalid;
    first_empty = '0;
    for (int w = WAY_NUM - 1; w >= 0; w--) begin
      if (empty[w]) begin
        first_empty = WAY_W'(w);
      end
    end
    if (empty != '0) begin
      return first_empty;
    end
    if (plru[0]) begin
      right = (legal[3:2] != '0);
    end else begin
      right = (legal[1:0] == '0);
    end
    if (right) begin
      if (plru[2]) begin
        return legal[3] ? 2'd3 : 2'd2;
      end
      return legal[2] ? 2'd2 : 2'd3;
    end
    if (plru[1]) begin
      return legal[1] ? 2'd1 : 2'd0;
    end
    return legal[0] ? 2'd0 : 2'd1;
  endfunction

  // A line is referenced while its last-reference generation lies between
  // the generations of the queue head and the newest entry.
  function automatic logic gen_live(input logic refd, input logic [GEN_W-1:0] gen);
    logic [GEN_W-1:0] distance;
    logic [GEN_W-1:0] span;
    distance = gen - head_gen;
    span     = newest_gen - head_gen;
    return refd && (queue_tag_count != '0) && (distance <= span);
  endfunction

  // ---------------------------------------------------------------------------
  // Writes of this cycle applied to one set
  // ---------------------------------------------------------------------------
  // The snapshots held by the lookup slots go through the whole update, so a
  // lookup never misses a write still in flight. The flops below get the same
  // result field by field.
  function automatic set_state_t state_update(input set_state_t state, input int unsigned bank,
                                              input logic [SET_W-1:0] set);
    set_state_t next;
    next = state;
    for (int w = 0; w < WAY_NUM; w++) begin
      if (window_tag_num_claim && (state.num[w] == window_tag_claim_num)) begin
        next.valid[w] = 1'b0;
      end
      if (gen_advance && (state.lastgen[w] == next_gen)) begin
        next.refd[w] = 1'b0;
      end
    end
    if (prefetch_tag_unpin) begin
      next.pin = '0;
    end
    if (data_tag_filled && (data_tag_filled_bank == BANK_W'(bank)) &&
        (data_tag_filled_set == set)) begin
      next.busy[data_tag_filled_way] = 1'b0;
    end
    if (bank_write[bank] && (bank_write_set[bank] == set)) begin
      next.valid[bank_write_way[bank]] = 1'b1;
      next.busy[bank_write_way[bank]]  = 1'b1;
      next.num[bank_write_way[bank]]   = bank_write_num[bank];
      next.pin[bank_write_way[bank]]   = bank_write_pin[bank];
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int unsigned k;
      k = c * BANK_NUM + bank;
      if (push_touch[k] && (slot_set_q[k] == set)) begin
        next.refd[use_way[k]]    = 1'b1;
        next.lastgen[use_way[k]] = tail_gen;
        next.plru                = plru_touch(next.plru, use_way[k]);
      end
    end
    if (bank_probe_touch[bank] && (bank_write_set[bank] == set)) begin
      next.plru = plru_touch(next.plru, bank_write_way[bank]);
    end
    return next;
  endfunction

  function automatic tag_row_t row_update(input tag_row_t row, input int unsigned bank,
                                          input logic [SET_W-1:0] set);
    if (bank_write[bank] && (bank_write_set[bank] == set)) begin
      return bank_write_row[bank];
    end
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag RAMs, three read copies per bank written together
  // ---------------------------------------------------------------------------
  logic     [       SLOTS-1:0][SET_W-1:0] accept_set;
  tag_row_t [      DSLOTS-1:0]            ram_row;
  logic     [      BANK_W-1:0]            probe_bank;
  logic     [NUM_CHANNELS-1:0]            copy_free;
  logic     [             1:0]            probe_copy;
  logic                                   probe_port_free;
  logic     [      DSLOTS-1:0]            probe_read;
  logic     [      DSLOTS-1:0][SET_W-1:0] copy_read_set;
  logic     [             1:0]            p1_copy_q;

  // Probe read copy
  // A probe reads the lowest copy of its bank whose channel the entering
  // request does not need, so probes share demand cycles.
  always_comb begin
    probe_bank = tile_bank(prefetch_tag_probe.tile);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      copy_free[c] = !win_accept || !win.chan[c].need[probe_bank];
    end
    probe_copy = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (copy_free[c]) begin
        probe_copy = 2'(c);
      end
    end
    probe_port_free = copy_free != '0;
  end

  always_comb begin
    for (int k = 0; k < DSLOTS; k++) begin
      accept_set[k] = set_index(win.chan[k/BANK_NUM].tile[k%BANK_NUM]);
      probe_read[k] = probe_accept && (probe_bank == BANK_W'(k % BANK_NUM)) &&
                      (probe_copy == 2'(k / BANK_NUM));
      copy_read_set[k] = probe_read[k] ? set_index(prefetch_tag_probe.tile) : accept_set[k];
    end
    accept_set[PSLOT] = set_index(prefetch_tag_probe.tile);
  end

  for (genvar k = 0; k < DSLOTS; k++) begin : g_tag_ram
    localparam int unsigned B = k % BANK_NUM;
    logic read_enable;

    assign read_enable = win_accept || probe_read[k];

    vgm_ram_1r1w #(
        .DEPTH(SET_NUM),
        .WIDTH($bits(tag_row_t))
    ) u_tag_ram (
        .clk      (clk),
        .ram_we   (bank_write[B]),
        .ram_waddr(bank_write_set[B]),
        .ram_wdata(bank_write_row[B]),
        .ram_re   (read_enable),
        .ram_raddr(copy_read_set[k]),
        .ram_rdata(ram_row[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Accept and hold
  // ---------------------------------------------------------------------------
  logic                probe_num_ok;
  logic [BUFNUM_W-1:0] probe_num;

  assign win_ready  = !t1_valid_q || t1_advance;
  assign win_accept = win_valid && win_ready;

  always_comb begin
    if (prefetch_tag_probe.next_buffer) begin
      probe_num_ok = window_tag_flip_valid;
      probe_num    = window_tag_flip_num;
    end else begin
      probe_num_ok = window_tag_newest_valid;
      probe_num    = window_tag_newest_num;
    end
  end

  vgm_cache_prefetch_if u_probe_slot (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tag_probe_port_free     (probe_port_free),
      .tag_probe_slot_free     (!p1_valid_q || p1_done),
      .mshr_tag_free_count     (mshr_tag_free_count),
      .prefetch_tag_probe_valid(prefetch_tag_probe_valid),
      .tag_prefetch_probe_ready(tag_prefetch_probe_ready),
      .tag_probe_accept        (probe_accept)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t1_first_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p1_first_q <= 1'b0;
    end else begin
      t1_first_q <= win_accept;
      if (win_accept) begin
        t1_valid_q <= 1'b1;
      end else if (t1_advance) begin
        t1_valid_q <= 1'b0;
      end
      // A probe for a buffer without a number is dropped at once
      p1_first_q <= probe_accept;
      if (probe_accept) begin
        p1_valid_q <= probe_num_ok;
      end else if (p1_done) begin
        p1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_accept) begin
      t1_meta_q <= win.meta;
      t1_num_q  <= win.num;
    end
    if (probe_accept) begin
      p1_pin_q  <= prefetch_tag_probe.pin;
      p1_num_q  <= probe_num;
      p1_bank_q <= probe_bank;
      p1_copy_q <= probe_copy;
    end
  end

  // Line state read through the copy that also reads the tag row
  set_state_t [DSLOTS-1:0] copy_state;

  always_comb begin
    for (int k = 0; k < DSLOTS; k++) begin
      copy_state[k]      = line_state[k%BANK_NUM][copy_read_set[k]];
      slot_state_load[k] = state_update(copy_state[k], slot_bank(k), accept_set[k]);
    end
    slot_state_load[PSLOT] =
        state_update(copy_state[{probe_copy, probe_bank}], int'(probe_bank), accept_set[PSLOT]);
    for (int k = 0; k < SLOTS; k++) begin
      int unsigned held_bank;
      held_bank          = (k == PSLOT) ? int'(p1_bank_q) : slot_bank(k);
      slot_state_next[k] = state_update(slot_state_q[k], held_bank, slot_set_q[k]);
    end
  end

  // Slot registers: loaded at accept, else kept up to date with every write
  tag_row_t [SLOTS-1:0] row;

  always_comb begin
    for (int k = 0; k < DSLOTS; k++) begin
      row[k] = t1_first_q ? (slot_bypass_q[k] ? slot_bypass_row_q[k] : ram_row[k]) : slot_row_q[k];
    end
    row[PSLOT] = p1_first_q ? (slot_bypass_q[PSLOT] ? slot_bypass_row_q[PSLOT] :
                                                      ram_row[{p1_copy_q, p1_bank_q}]) : slot_row_q[PSLOT];
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      logic                    load;
      int unsigned             bank;
      logic        [SET_W-1:0] set;
      load = (k == PSLOT) ? probe_accept : win_accept;
      bank = (k == PSLOT) ? int'(probe_bank) : slot_bank(k);
      set  = accept_set[k];
      if (load) begin
        if (k == PSLOT) begin
          slot_need_q[k] <= 1'b1;
          slot_tile_q[k] <= prefetch_tag_probe.tile;
          slot_ltag_q[k] <= line_tag(prefetch_tag_probe.tile);
        end else begin
          slot_need_q[k] <= win.chan[k/BANK_NUM].need[k%BANK_NUM];
          slot_tile_q[k] <= win.chan[k/BANK_NUM].tile[k%BANK_NUM];
          slot_ltag_q[k] <= line_tag(win.chan[k/BANK_NUM].tile[k%BANK_NUM]);
        end
        slot_set_q[k]        <= set;
        slot_state_q[k]      <= slot_state_load[k];
        // The RAM returns the old row when this cycle writes the set being read
        slot_bypass_q[k]     <= bank_write[bank] && (bank_write_set[bank] == set);
        slot_bypass_row_q[k] <= bank_write_row[bank];
      end else begin
        int unsigned held_bank;
        held_bank = (k == PSLOT) ? int'(p1_bank_q) : slot_bank(k);
        slot_state_q[k] <= slot_state_next[k];
        slot_row_q[k]   <= row_update(row[k], held_bank, slot_set_q[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hits, merging and victims
  // ---------------------------------------------------------------------------
  logic [ SLOTS-1:0][WAY_NUM-1:0] hit_vec;
  logic [ SLOTS-1:0]              hit;
  logic [ SLOTS-1:0][  WAY_W-1:0] hit_way;
  logic [ SLOTS-1:0][WAY_NUM-1:0] legal;
  logic [ SLOTS-1:0][WAY_NUM-1:0] exclude;
  logic [ SLOTS-1:0][WAY_NUM-1:0] candidate;
  logic [ SLOTS-1:0][  WAY_W-1:0] victim;
  logic [DSLOTS-1:0]              duplicate;
  logic [DSLOTS-1:0]              miss;

  assign head_gen = queue_tag_head_seq[QSEQ_W-1-:GEN_W];
  assign tail_prev  = queue_tag_tail_seq[QSEQ_W-1-:GEN_W] - GEN_W'(queue_tag_tail_seq[LGEN_W-1:0] == '0);
  assign newest_gen = tail_prev;
  assign tail_gen = queue_tag_tail_seq[QSEQ_W-1-:GEN_W];

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      logic [BUFNUM_W-1:0] num;
      num        = (k == PSLOT) ? p1_num_q : t1_num_q;
      hit_way[k] = '0;
      for (int w = 0; w < WAY_NUM; w++) begin
        hit_vec[k][w] = slot_state_q[k].valid[w] && (slot_state_q[k].num[w] == num) &&
                        (row[k].ltag[w] == slot_ltag_q[k]);
        legal[k][w] = !slot_state_q[k].busy[w] &&
            !gen_live(slot_state_q[k].refd[w], slot_state_q[k].lastgen[w]);
        if (hit_vec[k][w]) begin
          hit_way[k] = WAY_W'(w);
        end
      end
      hit[k] = hit_vec[k] != '0;
    end

    // Ways hit by the request in the same set are never victims. The probe
    // also keeps clear of the demand request's ways.
    for (int k = 0; k < SLOTS; k++) begin
      int unsigned bank;
      bank       = (k == PSLOT) ? int'(p1_bank_q) : slot_bank(k);
      exclude[k] = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int unsigned other;
        other = c * BANK_NUM + bank;
        if (t1_valid_q && slot_need_q[other] && (slot_set_q[other] == slot_set_q[k])) begin
          exclude[k] = exclude[k] | hit_vec[other];
        end
      end
      candidate[k] = legal[k] & ~exclude[k] & ~slot_state_q[k].pin;
      // Demand takes a pinned way only when no other way is legal
      if ((k != PSLOT) && (candidate[k] == '0)) begin
        candidate[k] = legal[k] & ~exclude[k];
      end
      victim[k] = plru_pick(candidate[k], ~slot_state_q[k].valid, slot_state_q[k].plru);
    end

    // Equal tiles of one request merge onto the lowest channel
    for (int k = 0; k < DSLOTS; k++) begin
      duplicate[k] = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int unsigned other;
        other = c * BANK_NUM + slot_bank(k);
        if ((other < k) && slot_need_q[other] && (slot_tile_q[other] == slot_tile_q[k])) begin
          duplicate[k] = 1'b1;
        end
      end
      miss[k] = t1_valid_q && slot_need_q[k] && !hit[k] && !duplicate[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation, one per bank and cycle
  // ---------------------------------------------------------------------------
  // The lowest channel's miss of a bank allocates first. A request with
  // further misses in a bank stays and allocates them in later cycles, when
  // its own earlier allocations read as hits.
  logic [BANK_NUM-1:0]               demand_want;
  logic [BANK_NUM-1:0]               demand_alloc;
  logic [BANK_NUM-1:0]               bank_more;
  logic [BANK_NUM-1:0][         1:0] alloc_channel;
  logic [BANK_NUM-1:0][MCOUNT_W-1:0] demand_rank;
  logic [MCOUNT_W-1:0]               demand_count;
  logic                              probe_miss;
  logic                              probe_duplicate;
  logic                              probe_alloc;
  logic                              probe_wait;
  logic                              probe_pin;
  logic [BANK_NUM-1:0][MCOUNT_W-1:0] alloc_rank;

  always_comb begin
    demand_count = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      logic [1:0] misses;
      misses           = '0;
      alloc_channel[b] = '0;
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
        if (miss[c*BANK_NUM+b]) begin
          alloc_channel[b] = 2'(c);
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        misses = misses + 2'(miss[c*BANK_NUM+b]);
      end
      bank_more[b]    = misses > 2'd1;
      demand_want[b]  = (misses != '0) && (candidate[int'(alloc_channel[b])*BANK_NUM+b] != '0);
      demand_rank[b]  = demand_count;
      demand_alloc[b] = demand_want[b] && (demand_rank[b] < mshr_tag_free_count);
      demand_count    = demand_count + MCOUNT_W'(demand_alloc[b]);
    end

    // Probe: drop on a hit, on a tile the demand request also names, or with
    // no legal unpinned way. Wait while demand uses the bank's write port or
    // would leave no more than the reserve of MSHRs free.
    probe_duplicate = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int unsigned other;
      other = c * BANK_NUM + int'(p1_bank_q);
      if (t1_valid_q && slot_need_q[other] && (slot_tile_q[other] == slot_tile_q[PSLOT]) &&
          (t1_num_q == p1_num_q)) begin
        probe_duplicate = 1'b1;
      end
    end
    probe_miss = p1_valid_q && !hit[PSLOT] && !probe_duplicate && (candidate[PSLOT] != '0);
    probe_wait = probe_miss && (demand_alloc[p1_bank_q] ||
                                (mshr_tag_free_count <= MCOUNT_W'(MSHR_RESERVE) + demand_count));
    probe_alloc = probe_miss && !probe_wait;
    probe_pin = p1_pin_q && ($countones(slot_state_q[PSLOT].pin) < PIN_MAX);
  end

  assign p1_done = p1_valid_q && !probe_wait;

  always_comb begin
    logic [MCOUNT_W-1:0] rank;
    rank = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      tag_mshr_alloc[b]    = demand_alloc[b] || (probe_alloc && (p1_bank_q == BANK_W'(b)));
      alloc_rank[b]        = rank;
      rank                 = rank + MCOUNT_W'(tag_mshr_alloc[b]);
      tag_mshr_alloc_id[b] = mshr_tag_free_id[alloc_rank[b][1:0]];
    end
  end

  logic [BANK_NUM-1:0] miss_any;

  assign t1_advance = t1_valid_q && queue_tag_ready &&
                      ((bank_more | (miss_any & ~demand_alloc)) == '0);

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      miss_any[b] = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        miss_any[b] = miss_any[b] | miss[c*BANK_NUM+b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag writes and MSHR information
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      int unsigned k;
      k = demand_alloc[b] ? (int'(alloc_channel[b]) * BANK_NUM + b) : PSLOT;
      bank_write[b] = tag_mshr_alloc[b];
      bank_write_set[b] = slot_set_q[k];
      bank_write_way[b] = victim[k];
      bank_write_num[b] = demand_alloc[b] ? t1_num_q : p1_num_q;
      bank_write_pin[b] = !demand_alloc[b] && probe_pin;
      bank_probe_touch[b] = probe_alloc && (p1_bank_q == BANK_W'(b));
      bank_write_row[b] = row[k];
      bank_write_row[b].ltag[victim[k]] = slot_ltag_q[k];
      bank_write_row[b].mshr[victim[k]] = tag_mshr_alloc_id[b];

      tag_mshr_alloc_info[b].bank = BANK_W'(b);
      tag_mshr_alloc_info[b].set = slot_set_q[k];
      tag_mshr_alloc_info[b].way = victim[k];
      tag_mshr_alloc_info[b].tile = slot_tile_q[k];
      tag_mshr_alloc_info[b].num = bank_write_num[b];
    end
  end

  assign tag_stats_probe_fill = probe_alloc;

  // ---------------------------------------------------------------------------
  // Queue entry
  // ---------------------------------------------------------------------------
  always_comb begin
    tag_queue_entry.meta = t1_meta_q;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        int unsigned k;
        k = c * BANK_NUM + b;
        use_way[k] = hit[k] ? hit_way[k] : victim[int'(alloc_channel[b])*BANK_NUM+b];
        push_touch[k] = t1_advance && slot_need_q[k];
        tag_queue_entry.need[c][b] = slot_need_q[k];
        tag_queue_entry.line[c][b].set = slot_set_q[k];
        tag_queue_entry.line[c][b].way = use_way[k];
        tag_queue_entry.line[c][b].mshr = hit[k] ? row[k].mshr[hit_way[k]] : tag_mshr_alloc_id[b];
      end
    end
  end

  assign tag_queue_valid = t1_advance;

  // A generation number is reused only after every entry that carried it has
  // left the queue, so lines still marked with it are cleared as it restarts.
  assign tail_next   = queue_tag_tail_seq + 1'b1;
  assign gen_advance = t1_advance && (tail_next[LGEN_W-1:0] == '0);
  assign next_gen    = tail_next[QSEQ_W-1-:GEN_W];

  // ---------------------------------------------------------------------------
  // Line state flops
  // ---------------------------------------------------------------------------
  // Each field has its own load enable. Targeted writes are decoded from the
  // set and way, and the global clears compare one field against a broadcast
  // value. A set's PLRU takes the next state of a lookup slot that touches
  // it, which already holds every touch of the cycle in order.
  localparam int unsigned LOW_GEN_NUM = 1 << (GEN_W - 1);

  // Global clears
  logic [ BUFNUM_NUM-1:0] claim_select;
  logic [LOW_GEN_NUM-1:0] restart_low;
  logic                   restart_high;

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      claim_select[n] = window_tag_num_claim && (window_tag_claim_num == BUFNUM_W'(n));
    end
    for (int g = 0; g < LOW_GEN_NUM; g++) begin
      restart_low[g] = gen_advance && (next_gen[GEN_W-2:0] == (GEN_W - 1)'(g));
    end
    restart_high = next_gen[GEN_W-1];
  end

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_state_bank
    logic [     SET_NUM-1:0]              write_set;
    logic [     WAY_NUM-1:0]              write_way;
    logic [     SET_NUM-1:0]              fill_set;
    logic [     WAY_NUM-1:0]              fill_way;
    logic [NUM_CHANNELS-1:0][SET_NUM-1:0] push_set;
    logic [NUM_CHANNELS-1:0][WAY_NUM-1:0] push_way;
    logic [  NUM_CHANNELS:0][        2:0] plru_final;
    logic [     SET_NUM-1:0][WAY_NUM-1:0] busy_line;

    // Writers of the bank
    always_comb begin
      write_set = set_select(bank_write[b], bank_write_set[b]);
      write_way = WAY_NUM'(1) << bank_write_way[b];
      fill_set =
          set_select(data_tag_filled && (data_tag_filled_bank == BANK_W'(b)), data_tag_filled_set);
      fill_way = WAY_NUM'(1) << data_tag_filled_way;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        push_set[c]   = set_select(push_touch[c*BANK_NUM+b], slot_set_q[c*BANK_NUM+b]);
        push_way[c]   = WAY_NUM'(1) << use_way[c*BANK_NUM+b];
        plru_final[c] = slot_state_next[c*BANK_NUM+b].plru;
      end
      plru_final[NUM_CHANNELS] = slot_state_next[PSLOT].plru;
    end

    for (genvar s = 0; s < SET_NUM; s++) begin : g_state_set
      set_state_t               state_q;
      logic       [WAY_NUM-1:0] write;
      logic       [WAY_NUM-1:0] push;
      logic       [WAY_NUM-1:0] valid_load;
      logic       [WAY_NUM-1:0] busy_load;
      logic       [WAY_NUM-1:0] pin_load;
      logic       [WAY_NUM-1:0] refd_load;
      logic                     plru_load;
      logic       [        2:0] plru_next;

      always_comb begin
        for (int w = 0; w < WAY_NUM; w++) begin
          write[w] = write_set[s] && write_way[w];
          push[w]  = 1'b0;
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            push[w] = push[w] || (push_set[c][s] && push_way[c][w]);
          end
          valid_load[w] = write[w] || claim_select[state_q.num[w]];
          busy_load[w] = write[w] || (fill_set[s] && fill_way[w]);
          pin_load[w] = write[w] || prefetch_tag_unpin;
          refd_load[w] = push[w] || (restart_low[state_q.lastgen[w][GEN_W-2:0]] &&
                                     (state_q.lastgen[w][GEN_W-1] ~^ restart_high));
        end

        plru_load = write_set[s] && bank_probe_touch[b];
        plru_next = plru_final[NUM_CHANNELS];
        for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
          if (push_set[c][s]) begin
            plru_load = 1'b1;
            plru_next = plru_final[c];
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= '0;
        end else begin
          for (int w = 0; w < WAY_NUM; w++) begin
            if (valid_load[w]) begin
              state_q.valid[w] <= write[w];
            end
            if (busy_load[w]) begin
              state_q.busy[w] <= write[w];
            end
            if (pin_load[w]) begin
              state_q.pin[w] <= write[w] && bank_write_pin[b];
            end
            if (write[w]) begin
              state_q.num[w] <= bank_write_num[b];
            end
            if (refd_load[w]) begin
              state_q.refd[w] <= push[w];
            end
            if (push[w]) begin
              state_q.lastgen[w] <= tail_gen;
            end
          end
          if (plru_load) begin
            state_q.plru <= plru_next;
          end
        end
      end

      assign line_state[b][s] = state_q;
      assign busy_line[s]     = state_q.busy;
    end

    // Busy queries of the data stage
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_query
      assign tag_data_query_busy[c][b] = busy_line[data_tag_query_set[c][b]][data_tag_query_way[c][b]];
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer numbers still in use
  // ---------------------------------------------------------------------------
  // A number is busy while requests carrying it are between the window stage
  // and the queue, or while the queue still holds the last entry that used it.
  logic [BUFNUM_NUM-1:0][       2:0] num_inflight_q;
  logic [BUFNUM_NUM-1:0]             num_seen_q;
  logic [BUFNUM_NUM-1:0][QSEQ_W-1:0] num_last_seq_q;
  logic [BUFNUM_NUM-1:0]             num_issue;
  logic [BUFNUM_NUM-1:0]             num_retire;

  function automatic logic ref_live(input logic [QSEQ_W-1:0] seq, input logic [QSEQ_W-1:0] head,
                                    input logic [QCOUNT_W-1:0] count);
    logic [QSEQ_W-1:0] distance;
    distance = seq - head;
    return ({1'b0, distance} < {1'b0, count});
  endfunction

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      num_issue[n]  = window_tag_issue && (window_tag_issue_num == BUFNUM_W'(n));
      num_retire[n] = t1_advance && (t1_num_q == BUFNUM_W'(n));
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
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      tag_window_num_busy[n] = (num_inflight_q[n] != '0) ||
          (num_seen_q[n] && ref_live(num_last_seq_q[n], queue_tag_head_seq, queue_tag_count));
    end
  end

endmodule
