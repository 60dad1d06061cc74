// =============================================================================
// vgm_cache_data.sv : request-order fills, channel arrays and windows
// =============================================================================
module vgm_cache_data
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // queue head
    input  logic                            queue_data_valid,
    output logic                            data_queue_pop,
    input  queue_entry_t                    queue_data_entry,
    input  logic          [     QSEQ_W-1:0] queue_data_seq,
    // probe write queue head
    input  logic                            pwq_data_valid,
    output logic                            data_pwq_pop,
    input  pwq_entry_t                      pwq_data_entry,
    output logic          [DUE_COUNT_W-1:0] data_pwq_held,
    // fill slots
    input  logic          [   SLOT_NUM-1:0] rid_data_slot_complete,
    input  logic          [   SLOT_NUM-1:0] rid_data_slot_error,
    output logic                            data_rid_slot_free,
    output logic          [     SLOT_W-1:0] data_rid_slot_free_id,
    output logic                            data_fill_re,
    output logic          [     SLOT_W-1:0] data_fill_slot,
    input  logic          [  LINE_BITS-1:0] fill_data_rdata,
    // windows to the filter
    output logic                            cache_filter_valid,
    input  logic                            filter_cache_ready,
    output cache_window_t                   cache_filter_window,
    output logic          [            1:0] cache_regs_poisoned_pixels,
    output logic                            data_prefetch_pair_valid,
    output pair_tag_t                       data_prefetch_pair_tag,
    output logic                            data_stats_cycle
);

  localparam int unsigned POS_NUM = NUM_CHANNELS * BANK_NUM;
  localparam int unsigned WQ_DEPTH = 2;
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned WQ_INDEX_W = $clog2(WQ_DEPTH);

  // ---------------------------------------------------------------------------
  // Head entry
  // ---------------------------------------------------------------------------
  // Position p = c * BANK_NUM + b names the line of channel c in bank b.
  // Channels naming the same line share its set and way, and only the
  // position that allocated it carries the fill slot.
  queue_entry_t                            head;
  logic         [POS_NUM-1:0]              head_need;
  logic         [POS_NUM-1:0]              head_alloc;
  logic         [POS_NUM-1:0][DATA_AW-1:0] head_addr;
  logic         [POS_NUM-1:0][ SLOT_W-1:0] head_slot;
  logic         [POS_NUM-1:0][ BANK_W-1:0] head_bank;
  logic         [POS_NUM-1:0][POS_NUM-1:0] same_line;

  assign head = queue_data_entry;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        head_need[c*BANK_NUM+b]  = head.line[c][b].need;
        head_alloc[c*BANK_NUM+b] = head.line[c][b].need && head.line[c][b].alloc;
        head_addr[c*BANK_NUM+b]  = data_addr(head.line[c][b].set, head.line[c][b].way);
        head_slot[c*BANK_NUM+b]  = head.line[c][b].slot;
        head_bank[c*BANK_NUM+b]  = BANK_W'(b);
      end
    end

    // same_line[p][q]: position p reads the line that position q allocates
    same_line = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int q = 0; q < NUM_CHANNELS; q++) begin
        for (int b = 0; b < BANK_NUM; b++) begin
          same_line[c*BANK_NUM+b][q*BANK_NUM+b] = head_need[c*BANK_NUM+b] &&
              head_alloc[q*BANK_NUM+b] && (head_addr[c*BANK_NUM+b] == head_addr[q*BANK_NUM+b]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Due probe lines
  // ---------------------------------------------------------------------------
  // Probe lines move from the probe write queue into the due table whenever
  // it has room. The head may pass a mark only once every line of that mark
  // is in the table, and it then waits only for due lines that it names.
  logic [DUE_COUNT_W-1:0] due_count;
  logic                   due_valid;
  logic [     BANK_W-1:0] due_bank;
  logic [    DATA_AW-1:0] due_addr;
  logic [     SLOT_W-1:0] due_slot;
  logic                   due_room;
  logic                   due_push;
  logic                   due_pop;
  logic [    POS_NUM-1:0] due_hit;
  logic [    POS_NUM-1:0] head_blocked;
  logic                   probe_at_head;
  logic [   BANK_NUM-1:0] wq_room;

  vgm_cache_due #(
      .POS_NUM(POS_NUM)
  ) u_due (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .data_due_push         (due_push),
      .data_due_push_mark    (pwq_data_entry.mark),
      .data_due_push_bank    (pwq_data_entry.bank),
      .data_due_push_addr    (data_addr(pwq_data_entry.set, pwq_data_entry.way)),
      .data_due_push_slot    (pwq_data_entry.slot),
      .due_data_count        (due_count),
      .data_due_seq          (queue_data_seq),
      .rid_data_slot_complete(rid_data_slot_complete),
      .due_data_valid        (due_valid),
      .due_data_bank         (due_bank),
      .due_data_addr         (due_addr),
      .due_data_slot         (due_slot),
      .data_due_pop          (due_pop),
      .data_due_bank_room    (wq_room),
      .data_due_head_need    (head_need),
      .data_due_head_addr    (head_addr),
      .due_data_head_hit     (due_hit)
  );

  assign due_room      = (due_count != DUE_COUNT_W'(DUE_NUM));
  assign due_push      = pwq_data_valid && due_room;
  assign head_blocked  = head_need & due_hit;
  assign probe_at_head = pwq_data_valid && (pwq_data_entry.mark == queue_data_seq);

  // ---------------------------------------------------------------------------
  // Fill readiness
  // ---------------------------------------------------------------------------
  // A line may be read from the fill buffer once its fill is complete and its
  // bank's write queue has room for it behind the line still in flight.
  logic [BANK_NUM-1:0][WQ_COUNT_W-1:0] wq_count;
  logic                                rd_valid_q;
  logic [  BANK_W-1:0]                 rd_bank_q;
  logic [ DATA_AW-1:0]                 rd_addr_q;
  logic [  SLOT_W-1:0]                 rd_slot_q;
  logic                                rd_poison_q;
  logic [ POS_NUM-1:0]                 taken_q;
  logic [ POS_NUM-1:0]                 alloc_left;
  logic [ POS_NUM-1:0]                 alloc_ready;
  logic                                left_single;
  logic [ POS_NUM-1:0]                 first_ready;
  logic                                due_ready;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      wq_room[b] = ({1'b0, wq_count[b]} + (WQ_COUNT_W + 1)'(rd_valid_q && (rd_bank_q == BANK_W'(b))))
                   < (WQ_COUNT_W + 1)'(WQ_DEPTH);
    end

    // An own fill at a due line's place waits for that line
    alloc_left = head_alloc & ~taken_q;
    for (int p = 0; p < POS_NUM; p++) begin
      alloc_ready[p] = alloc_left[p] && !head_blocked[p] && (head_slot[p] < SLOT_W'(SLOT_NUM)) &&
                       rid_data_slot_complete[head_slot[p]] && wq_room[head_bank[p]];
    end
    left_single = (alloc_left & (alloc_left - POS_NUM'(1))) == '0;
    first_ready = alloc_ready & (~alloc_ready + POS_NUM'(1));
    due_ready   = due_valid && wq_room[due_bank];
  end

  // ---------------------------------------------------------------------------
  // Serve decision and fill-buffer port
  // ---------------------------------------------------------------------------
  // The head is served when at most one of its own fills is left and that one
  // can be read in the same cycle. Fills beyond the last are read ahead, one
  // per cycle, and reach the arrays before the head reads them back.
  logic               credit;
  logic               serve;
  logic               read_own;
  logic               read_ahead;
  logic               write_due;
  logic               head_held;
  logic [POS_NUM-1:0] read_pos;
  logic [POS_NUM-1:0] from_fill;
  logic [POS_NUM-1:0] array_read;
  logic               d1_valid_q;
  logic [        1:0] out_count;
  logic               out_pop;

  // Pairs of a raster line dropped after a deadline miss are served like any
  // other, because later entries rely on their writes. The line buffer
  // discards their windows by line number.

  // The output holds two windows, one of which may still be in the array read
  assign credit = ({1'b0, out_count} + 3'(d1_valid_q)) <= (3'd1 + 3'(out_pop));

  always_comb begin
    serve = queue_data_valid && !probe_at_head && credit && (head_blocked == '0) && left_single &&
            ((alloc_left == '0) || (alloc_ready != '0));
    read_own = serve && (alloc_left != '0);

    // Own fills read ahead only past the mark, because probe lines of the
    // head's mark were allocated before them
    read_ahead = queue_data_valid && !probe_at_head && !serve && (alloc_ready != '0);
    read_pos = (read_own || read_ahead) ? first_ready : '0;

    // A due line takes the port whenever the head reads no own fill
    write_due = due_ready && !read_own && !read_ahead;
    due_pop = write_due;
    head_held = queue_data_valid && credit && (probe_at_head || (head_blocked != '0));

    // Channels reading the line taken in the serving cycle use the fill-buffer
    // line and leave their arrays free
    from_fill = '0;
    for (int p = 0; p < POS_NUM; p++) begin
      from_fill[p] = read_own && ((same_line[p] & read_pos) != '0);
    end
    array_read = serve ? (head_need & ~from_fill) : '0;
  end

  assign data_queue_pop = serve;
  assign data_pwq_pop   = due_push;
  assign data_pwq_held  = due_count;

  // Fill-buffer read
  logic               fill_re;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic               fill_probe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ SLOT_W-1:0] fill_slot;
  logic [ BANK_W-1:0] fill_bank;
  logic [DATA_AW-1:0] fill_addr;

  always_comb begin
    fill_re    = write_due || read_own || read_ahead;
    fill_probe = write_due;
    if (write_due) begin
      fill_slot = due_slot;
      fill_bank = due_bank;
      fill_addr = due_addr;
    end else begin
      fill_slot = '0;
      fill_bank = '0;
      fill_addr = '0;
      for (int p = 0; p < POS_NUM; p++) begin
        if (read_pos[p]) begin
          fill_slot = fill_slot | head_slot[p];
          fill_bank = fill_bank | head_bank[p];
          fill_addr = fill_addr | head_addr[p];
        end
      end
    end
  end

  assign data_fill_re = fill_re;
  assign data_fill_slot = fill_slot;

  // Data-stage cycle: an entry served, an own fill read ahead, or a due line
  // written while the head waits for the due table. A due line written while
  // the output is full or the queue empty costs the head nothing and is not
  // counted.
  assign data_stats_cycle = serve || read_ahead || (write_due && head_held);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      taken_q    <= '0;
    end else begin
      rd_valid_q <= fill_re;
      if (serve) begin
        taken_q <= '0;
      end else if (read_ahead) begin
        taken_q <= taken_q | read_pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_re) begin
      rd_bank_q   <= fill_bank;
      rd_addr_q   <= fill_addr;
      rd_slot_q   <= fill_slot;
      rd_poison_q <= (fill_slot < SLOT_W'(SLOT_NUM)) && rid_data_slot_error[fill_slot];
    end
  end

  // The line read in the previous cycle, split into its channels
  chan_line_t [NUM_CHANNELS-1:0] fill_line;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fill_line[c].poison = rd_poison_q;
      for (int k = 0; k < WIN_TEXELS; k++) begin
        fill_line[c].texel[k] = fill_data_rdata[k*TEXEL_W+c*COMP_W+:COMP_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks: write queue and channel arrays
  // ---------------------------------------------------------------------------
  logic       [    BANK_NUM-1:0][NUM_CHANNELS-1:0]                 wq_hit;
  logic       [    BANK_NUM-1:0][NUM_CHANNELS-1:0][WQ_INDEX_W-1:0] wq_hit_index;
  logic       [    BANK_NUM-1:0][NUM_CHANNELS-1:0][WQ_INDEX_W-1:0] forward_index_q;
  chan_line_t [    BANK_NUM-1:0][NUM_CHANNELS-1:0]                 forward_line;
  logic       [    BANK_NUM-1:0][NUM_CHANNELS-1:0]                 array_we;
  logic       [    BANK_NUM-1:0]                                   wq_free_valid;
  logic       [    BANK_NUM-1:0][      SLOT_W-1:0]                 wq_free_slot;
  logic       [    BANK_NUM-1:0]                                   wq_free;
  chan_line_t [NUM_CHANNELS-1:0][    BANK_NUM-1:0]                 array_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic       [    BANK_NUM-1:0][NUM_CHANNELS-1:0][    SLOT_W-1:0] array_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    logic       [NUM_CHANNELS-1:0]              bank_read;
    logic       [NUM_CHANNELS-1:0][DATA_AW-1:0] bank_read_addr;
    logic       [NUM_CHANNELS-1:0][DATA_AW-1:0] write_addr;
    chan_line_t [NUM_CHANNELS-1:0]              write_line;

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_read
      assign bank_read[c]      = array_read[c*BANK_NUM+b];
      assign bank_read_addr[c] = head_addr[c*BANK_NUM+b];
    end

    vgm_cache_write_queue #(
        .DEPTH(WQ_DEPTH)
    ) u_write_queue (
        .clk                  (clk),
        .rst_n                (rst_n),
        .data_wq_push         (rd_valid_q && (rd_bank_q == BANK_W'(b))),
        .data_wq_push_addr    (rd_addr_q),
        .data_wq_push_slot    (rd_slot_q),
        .data_wq_push_line    (fill_line),
        .wq_data_count        (wq_count[b]),
        .data_wq_read         (bank_read),
        .data_wq_read_addr    (bank_read_addr),
        .wq_data_hit          (wq_hit[b]),
        .wq_data_hit_index    (wq_hit_index[b]),
        .data_wq_forward_index(forward_index_q[b]),
        .wq_data_forward_line (forward_line[b]),
        .wq_array_we          (array_we[b]),
        .wq_array_addr        (write_addr),
        .wq_array_line        (write_line),
        .wq_array_slot        (array_slot[b]),
        .wq_data_free_valid   (wq_free_valid[b]),
        .wq_data_free_slot    (wq_free_slot[b]),
        .data_wq_free         (wq_free[b])
    );

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      vgm_ram_1p #(
          .DEPTH(DATA_LINES),
          .WIDTH($bits(chan_line_t)),
          .HOLD (1'b0)
      ) u_chan_ram (
          .clk      (clk),
          .rst_n    (rst_n),
          .ram_en   (bank_read[c] || array_we[b][c]),
          .ram_we   (array_we[b][c]),
          .ram_addr (array_we[b][c] ? write_addr[c] : bank_read_addr[c]),
          .ram_wdata(write_line[c]),
          .ram_rdata(array_rdata[c][b])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Slot release
  // ---------------------------------------------------------------------------
  // One slot per cycle, the banks taking turns
  logic [BANK_W-1:0] free_turn_q;
  logic              free_any;
  logic [BANK_W-1:0] free_bank;

  always_comb begin
    free_any  = 1'b0;
    free_bank = '0;
    for (int k = BANK_NUM - 1; k >= 0; k--) begin
      logic [BANK_W-1:0] b;
      b = free_turn_q + BANK_W'(k);
      if (wq_free_valid[b]) begin
        free_any  = 1'b1;
        free_bank = b;
      end
    end
    wq_free = '0;
    wq_free[free_bank] = free_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_turn_q <= '0;
    end else if (free_any) begin
      free_turn_q <= free_bank + BANK_W'(1);
    end
  end

  assign data_rid_slot_free    = free_any;
  assign data_rid_slot_free_id = wq_free_slot[free_bank];

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  win_meta_t                                   d1_meta_q;
  logic       [     POS_NUM-1:0]               d1_need_q;
  logic       [     POS_NUM-1:0]               d1_fill_q;
  logic       [     POS_NUM-1:0]               d1_forward_q;
  chan_line_t [NUM_CHANNELS-1:0][BANK_NUM-1:0] d1_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= serve;
    end
  end

  always_ff @(posedge clk) begin
    if (serve) begin
      d1_meta_q <= head.meta;
      d1_need_q <= head_need;
      d1_fill_q <= from_fill;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < BANK_NUM; b++) begin
          d1_forward_q[c*BANK_NUM+b] <= wq_hit[b][c];
          forward_index_q[b][c]      <= wq_hit_index[b][c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        if (d1_fill_q[c*BANK_NUM+b]) begin
          d1_line[c][b] = fill_line[c];
        end else if (d1_forward_q[c*BANK_NUM+b]) begin
          d1_line[c][b] = forward_line[b][c];
        end else begin
          d1_line[c][b] = array_rdata[c][b];
        end
      end
    end
  end

  cache_window_t                              d1_window;
  logic          [NUM_CHANNELS-1:0][1:0][1:0] tile_poison;

  always_comb begin
    d1_window.tag          = d1_meta_q.tag;
    d1_window.last         = d1_meta_q.last;
    d1_window.chan_valid   = d1_meta_q.chan_valid;
    d1_window.border_color = d1_meta_q.border_color;
    d1_window.sel          = d1_meta_q.sel;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int j = 0; j < 2; j++) begin
        for (int i = 0; i < 2; i++) begin
          logic [BANK_W-1:0] bank;
          bank = {d1_meta_q.origin_y0[c] ^ j[0], d1_meta_q.origin_x0[c] ^ i[0]};
          if (d1_need_q[c*BANK_NUM+int'(bank)]) begin
            d1_window.window[c][j][i] = d1_line[c][bank].texel;
            tile_poison[c][j][i]      = d1_line[c][bank].poison;
          end else begin
            d1_window.window[c][j][i] = '0;
            tile_poison[c][j][i]      = 1'b0;
          end
        end
      end
    end

    // A footprint is poisoned when a texel it reads from the cache is
    for (int f = 0; f < FOOTPRINTS; f++) begin
      int unsigned c;
      c = f % NUM_CHANNELS;
      d1_window.poison[f] = 1'b0;
      for (int t = 0; t < 4; t++) begin
        logic tile_x;
        logic tile_y;
        tile_x = t[0] ? d1_meta_q.sel[f].x1[2] : d1_meta_q.sel[f].x0[2];
        tile_y = t[1] ? d1_meta_q.sel[f].y1[2] : d1_meta_q.sel[f].y0[2];
        if (d1_meta_q.sel[f].serve && d1_meta_q.chan_valid[f] && !d1_meta_q.sel[f].outside[t] &&
            tile_poison[c][tile_y][tile_x]) begin
          d1_window.poison[f] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  logic [1:0] fifo_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic       out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_fifo #(
      .WIDTH($bits(cache_window_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(d1_valid_q),
      .push_ready(out_push_ready),
      .push_data (d1_window),
      .pop_valid (cache_filter_valid),
      .pop_ready (filter_cache_ready),
      .pop_data  (cache_filter_window),
      .fifo_count(fifo_count)
  );

  assign out_count = fifo_count;
  assign out_pop   = cache_filter_valid && filter_cache_ready;

  // ---------------------------------------------------------------------------
  // Poisoned pixels of each pair, reported after its last window
  // ---------------------------------------------------------------------------
  logic [1:0] poison_acc_q;
  logic [1:0] poisoned_q;
  logic [1:0] out_poisoned;
  logic [1:0] pair_poisoned;
  logic [1:0] pair_poisoned_count;

  assign out_poisoned = {|cache_filter_window.poison[5:3], |cache_filter_window.poison[2:0]};
  assign pair_poisoned = poison_acc_q | out_poisoned;
  assign pair_poisoned_count = {
    pair_poisoned[1] & pair_poisoned[0], pair_poisoned[1] ^ pair_poisoned[0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_acc_q <= '0;
      poisoned_q   <= '0;
    end else begin
      poisoned_q <= '0;
      if (out_pop) begin
        if (cache_filter_window.last) begin
          poison_acc_q <= '0;
          poisoned_q   <= pair_poisoned_count;
        end else begin
          poison_acc_q <= poison_acc_q | out_poisoned;
        end
      end
    end
  end

  assign cache_regs_poisoned_pixels = poisoned_q;
  assign data_prefetch_pair_valid   = out_pop;
  assign data_prefetch_pair_tag     = cache_filter_window.tag;

endmodule
