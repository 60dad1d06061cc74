// =============================================================================
// vgm_cache_tag.sv : tag lookup, victim choice and allocation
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
    // MSHR allocation
    input  logic         [  MCOUNT_W-1:0]             mshr_tag_free_count,
    input  logic         [  BANK_NUM-1:0][MSHR_W-1:0] mshr_tag_free_id,
    output logic         [  BANK_NUM-1:0]             tag_mshr_alloc,
    output logic         [  BANK_NUM-1:0][MSHR_W-1:0] tag_mshr_alloc_id,
    output mshr_info_t   [  BANK_NUM-1:0]             tag_mshr_alloc_info,
    // request queue
    output logic                                      tag_queue_valid,
    input  logic                                      queue_tag_ready,
    output queue_entry_t                              tag_queue_entry,
    input  logic         [    QSEQ_W-1:0]             queue_tag_tail_seq,
    input  logic         [    QSEQ_W-1:0]             queue_tag_head_seq,
    input  logic         [  QCOUNT_W-1:0]             queue_tag_count,
    // line state for the data stage
    input  logic         [  BANK_NUM-1:0][ SET_W-1:0] data_tag_query_set,
    input  logic         [  BANK_NUM-1:0][ WAY_W-1:0] data_tag_query_way,
    output logic         [  BANK_NUM-1:0]             tag_data_query_busy,
    input  logic                                      data_tag_filled,
    input  logic         [    BANK_W-1:0]             data_tag_filled_bank,
    input  logic         [     SET_W-1:0]             data_tag_filled_set,
    input  logic         [     WAY_W-1:0]             data_tag_filled_way
);

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------
  // Valid, buffer number and fill-outstanding bits sit in flops because a
  // buffer-number claim clears every line of that number in one cycle.
  logic     [BANK_NUM-1:0][SET_NUM-1:0][WAY_NUM-1:0]               line_valid_q;
  logic     [BANK_NUM-1:0][SET_NUM-1:0][WAY_NUM-1:0]               line_busy_q;
  logic     [BANK_NUM-1:0][SET_NUM-1:0][WAY_NUM-1:0][BUFNUM_W-1:0] line_num_q;

  // ---------------------------------------------------------------------------
  // Tag RAMs, read on accept and written when the lookup stage retires
  // ---------------------------------------------------------------------------
  logic                                                            t1_valid_q;
  win_req_t                                                        t1_win_q;
  logic                                                            t1_advance;
  logic     [BANK_NUM-1:0]                                         t1_write;
  tag_row_t [BANK_NUM-1:0]                                         t1_row_new;
  logic     [BANK_NUM-1:0][  SET_W-1:0]                            t1_set;
  logic     [BANK_NUM-1:0][  SET_W-1:0]                            t1_set_q;
  logic     [BANK_NUM-1:0][ LTAG_W-1:0]                            t1_ltag;
  logic     [BANK_NUM-1:0][ LTAG_W-1:0]                            t1_ltag_q;
  logic     [BANK_NUM-1:0][  WAY_W-1:0]                            victim_way;
  tag_row_t [BANK_NUM-1:0]                                         ram_row;
  logic     [BANK_NUM-1:0]                                         bypass_q;
  tag_row_t [BANK_NUM-1:0]                                         bypass_row_q;
  logic                                                            win_accept;

  assign win_ready  = !t1_valid_q || t1_advance;
  assign win_accept = win_valid && win_ready;

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_tag_ram
    vgm_ram_1r1w #(
        .DEPTH(SET_NUM),
        .WIDTH($bits(tag_row_t))
    ) u_tag_ram (
        .clk      (clk),
        .ram_we   (t1_write[b]),
        .ram_waddr(t1_set[b]),
        .ram_wdata(t1_row_new[b]),
        .ram_re   (win_accept),
        .ram_raddr(set_index(win.tile[b])),
        .ram_rdata(ram_row[b])
    );
  end

  // Lookup register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      bypass_q   <= '0;
    end else begin
      if (win_accept) begin
        t1_valid_q <= 1'b1;
      end else if (t1_advance) begin
        t1_valid_q <= 1'b0;
      end
      // The RAM returns the old row when the retiring lookup writes the set
      // being read, so that row is taken from the write instead.
      if (win_accept) begin
        for (int b = 0; b < BANK_NUM; b++) begin
          bypass_q[b] <= t1_write[b] && (t1_set[b] == set_index(win.tile[b]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_accept) begin
      t1_win_q     <= win;
      bypass_row_q <= t1_row_new;
      for (int b = 0; b < BANK_NUM; b++) begin
        t1_set_q[b]  <= set_index(win.tile[b]);
        t1_ltag_q[b] <= line_tag(win.tile[b]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line state of the looked-up sets
  // ---------------------------------------------------------------------------
  // The line state of each set is read from the flops when a window is
  // accepted and then kept up to date with the same writes as the flops, so
  // the lookup cycle does not carry the 256-way set multiplexer.
  typedef struct packed {
    logic [WAY_NUM-1:0]               valid;
    logic [WAY_NUM-1:0]               busy;
    logic [WAY_NUM-1:0][BUFNUM_W-1:0] num;
  } set_state_t;

  set_state_t [BANK_NUM-1:0] t1_state_q;
  set_state_t [BANK_NUM-1:0] accept_state;
  set_state_t [BANK_NUM-1:0] state_next;

  function automatic set_state_t state_update(
      input set_state_t state, input logic [BANK_W-1:0] bank, input logic [SET_W-1:0] set);
    set_state_t next;
    next = state;
    for (int w = 0; w < WAY_NUM; w++) begin
      if (window_tag_num_claim && (state.num[w] == window_tag_claim_num)) begin
        next.valid[w] = 1'b0;
      end
    end
    if (data_tag_filled && (data_tag_filled_bank == bank) && (data_tag_filled_set == set)) begin
      next.busy[data_tag_filled_way] = 1'b0;
    end
    if (tag_mshr_alloc[bank] && (t1_set[bank] == set)) begin
      next.valid[victim_way[bank]] = 1'b1;
      next.busy[victim_way[bank]]  = 1'b1;
      next.num[victim_way[bank]]   = t1_win_q.num;
    end
    return next;
  endfunction

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      logic [SET_W-1:0] set;
      set                   = set_index(win.tile[b]);
      accept_state[b].valid = line_valid_q[b][set];
      accept_state[b].busy  = line_busy_q[b][set];
      accept_state[b].num   = line_num_q[b][set];
      if (win_accept) begin
        state_next[b] = state_update(accept_state[b], BANK_W'(b), set);
      end else begin
        state_next[b] = state_update(t1_state_q[b], BANK_W'(b), t1_set[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    t1_state_q <= state_next;
  end

  // ---------------------------------------------------------------------------
  // Hit, legality and victim per bank
  // ---------------------------------------------------------------------------
  tag_row_t [BANK_NUM-1:0]              row;
  logic     [BANK_NUM-1:0][WAY_NUM-1:0] way_hit;
  logic     [BANK_NUM-1:0][WAY_NUM-1:0] way_legal;
  logic     [BANK_NUM-1:0][WAY_NUM-1:0] way_valid;
  logic     [BANK_NUM-1:0]              bank_hit;
  logic     [BANK_NUM-1:0]              bank_miss;
  logic     [BANK_NUM-1:0]              bank_stall;
  logic     [BANK_NUM-1:0][  WAY_W-1:0] hit_way;
  logic     [BANK_NUM-1:0][  WAY_W-1:0] use_way;

  function automatic logic ref_live(input logic [QSEQ_W-1:0] seq, input logic [QSEQ_W-1:0] head,
                                    input logic [QCOUNT_W-1:0] count);
    logic [QSEQ_W-1:0] distance;
    distance = seq - head;
    return ({1'b0, distance} < {1'b0, count});
  endfunction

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

  function automatic logic [2:0] plru_touch(input logic [2:0] plru, input logic [WAY_W-1:0] way);
    logic [2:0] next;
    next = plru;
    if (way[1]) begin
      next[0] = 1'b0;
      next[2] = ~way[0];
    end else begin
      next[0] = 1'b1;
      next[1] = ~way[0];
    end
    return next;
  endfunction

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      t1_set[b]  = t1_set_q[b];
      t1_ltag[b] = t1_ltag_q[b];
      row[b]     = bypass_q[b] ? bypass_row_q[b] : ram_row[b];
      hit_way[b] = '0;
      for (int w = 0; w < WAY_NUM; w++) begin
        way_valid[b][w] = t1_state_q[b].valid[w];
        way_hit[b][w]   = t1_state_q[b].valid[w] && (t1_state_q[b].num[w] == t1_win_q.num) &&
                          (row[b].ltag[w] == t1_ltag[b]);
        way_legal[b][w] = !t1_state_q[b].busy[w] &&
            !ref_live(row[b].lastref[w], queue_tag_head_seq, queue_tag_count);
        if (way_hit[b][w]) begin
          hit_way[b] = WAY_W'(w);
        end
      end
      bank_hit[b]   = |way_hit[b];
      bank_miss[b]  = t1_win_q.need[b] && !bank_hit[b];
      bank_stall[b] = bank_miss[b] && (way_legal[b] == '0);
      victim_way[b] = plru_pick(way_legal[b], ~way_valid[b], row[b].plru);
      use_way[b]    = bank_hit[b] ? hit_way[b] : victim_way[b];
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR allocation and retire
  // ---------------------------------------------------------------------------
  logic [BANK_NUM-1:0][2:0] miss_rank;
  logic [         2:0]      miss_count;

  always_comb begin
    miss_count = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      miss_rank[b] = miss_count;
      miss_count   = miss_count + 3'(bank_miss[b]);
    end
  end

  assign t1_advance = t1_valid_q && (bank_stall == '0) && queue_tag_ready &&
                      (MCOUNT_W'(miss_count) <= mshr_tag_free_count);

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      tag_mshr_alloc[b]                 = t1_advance && bank_miss[b];
      tag_mshr_alloc_id[b]              = mshr_tag_free_id[miss_rank[b][1:0]];
      tag_mshr_alloc_info[b].bank       = BANK_W'(b);
      tag_mshr_alloc_info[b].set        = t1_set[b];
      tag_mshr_alloc_info[b].way        = victim_way[b];
      tag_mshr_alloc_info[b].tile       = t1_win_q.tile[b];
      tag_mshr_alloc_info[b].num        = t1_win_q.num;

      t1_write[b]                       = t1_advance && t1_win_q.need[b];
      t1_row_new[b]                     = row[b];
      t1_row_new[b].lastref[use_way[b]] = queue_tag_tail_seq;
      t1_row_new[b].plru                = plru_touch(row[b].plru, use_way[b]);
      if (bank_miss[b]) begin
        t1_row_new[b].ltag[victim_way[b]] = t1_ltag[b];
        t1_row_new[b].mshr[victim_way[b]] = tag_mshr_alloc_id[b];
      end

      tag_queue_entry.need[b]      = t1_win_q.need[b];
      tag_queue_entry.line[b].set  = t1_set[b];
      tag_queue_entry.line[b].way  = use_way[b];
      tag_queue_entry.line[b].mshr = bank_miss[b] ? tag_mshr_alloc_id[b] : row[b].mshr[hit_way[b]];
    end
    tag_queue_entry.meta = t1_win_q.meta;
  end

  assign tag_queue_valid = t1_advance;

  // Line state update
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_line_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid_q[b] <= '0;
        line_busy_q[b]  <= '0;
        line_num_q[b]   <= '0;
      end else begin
        if (window_tag_num_claim) begin
          for (int s = 0; s < SET_NUM; s++) begin
            for (int w = 0; w < WAY_NUM; w++) begin
              if (line_num_q[b][s][w] == window_tag_claim_num) begin
                line_valid_q[b][s][w] <= 1'b0;
              end
            end
          end
        end
        if (data_tag_filled && (data_tag_filled_bank == BANK_W'(b))) begin
          line_busy_q[b][data_tag_filled_set][data_tag_filled_way] <= 1'b0;
        end
        if (tag_mshr_alloc[b]) begin
          line_valid_q[b][t1_set[b]][victim_way[b]] <= 1'b1;
          line_busy_q[b][t1_set[b]][victim_way[b]]  <= 1'b1;
          line_num_q[b][t1_set[b]][victim_way[b]]   <= t1_win_q.num;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      tag_data_query_busy[b] = line_busy_q[b][data_tag_query_set[b]][data_tag_query_way[b]];
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer numbers still in use
  // ---------------------------------------------------------------------------
  // A number is busy while windows carrying it are between the window stage
  // and the queue, or while the queue still holds the last entry that used it.
  logic [BUFNUM_NUM-1:0][       2:0] num_inflight_q;
  logic [BUFNUM_NUM-1:0]             num_seen_q;
  logic [BUFNUM_NUM-1:0][QSEQ_W-1:0] num_last_seq_q;

  logic [BUFNUM_NUM-1:0]             num_issue;
  logic [BUFNUM_NUM-1:0]             num_retire;

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      num_issue[n]  = window_tag_issue && (window_tag_issue_num == BUFNUM_W'(n));
      num_retire[n] = t1_advance && (t1_win_q.num == BUFNUM_W'(n));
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
