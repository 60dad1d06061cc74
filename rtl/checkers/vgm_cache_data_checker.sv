// =============================================================================
// vgm_cache_data_checker.sv : request order, slot release and array contents
// =============================================================================
module vgm_cache_data_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter  int unsigned POS_NUM   = NUM_CHANNELS * BANK_NUM,
    localparam int unsigned ARRAY_NUM = NUM_CHANNELS * BANK_NUM
) (
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           queue_data_valid,
    input logic                                                           data_queue_pop,
    input queue_entry_t                                                   queue_data_entry,
    input logic          [      QSEQ_W-1:0]                               queue_data_seq,
    input logic                                                           pwq_data_valid,
    input logic                                                           data_pwq_pop,
    input pwq_entry_t                                                     pwq_data_entry,
    input logic          [    SLOT_NUM-1:0]                               rid_data_slot_complete,
    input logic                                                           data_rid_slot_free,
    input logic          [      SLOT_W-1:0]                               data_rid_slot_free_id,
    input logic                                                           data_fill_re,
    input logic          [      SLOT_W-1:0]                               data_fill_slot,
    input logic                                                           fill_probe,
    input logic                                                           rd_valid_q,
    input logic          [      BANK_W-1:0]                               rd_bank_q,
    input logic          [     DATA_AW-1:0]                               rd_addr_q,
    input chan_line_t    [NUM_CHANNELS-1:0]                               fill_line,
    input logic          [     POS_NUM-1:0]                               array_read,
    input logic          [     POS_NUM-1:0]                               from_fill,
    input logic          [    BANK_NUM-1:0][NUM_CHANNELS-1:0]             array_we,
    input logic          [    BANK_NUM-1:0][NUM_CHANNELS-1:0][SLOT_W-1:0] array_slot,
    input logic                                                           d1_valid_q,
    input chan_line_t    [NUM_CHANNELS-1:0][    BANK_NUM-1:0]             d1_line,
    input logic                                                           out_push_ready,
    input logic                                                           cache_filter_valid,
    input logic                                                           filter_cache_ready,
    input cache_window_t                                                  cache_filter_window,
    input logic          [             1:0]                               cache_regs_poisoned_pixels
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Probe lines against their marks
  // ---------------------------------------------------------------------------
  logic [QSEQ_W-1:0] mark_ahead;
  logic              probe_at_head;

  assign mark_ahead    = pwq_data_entry.mark - queue_data_seq;
  assign probe_at_head = pwq_data_valid && (mark_ahead == '0);

  // A probe line never falls behind the data stage, and the pair at its mark
  // waits for it
  a_probe_mark_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    pwq_data_valid |-> (32'(mark_ahead) <= QUEUE_DEPTH));

  a_probe_before_mark :
  assert property (@(posedge clk) disable iff (!rst_n) data_queue_pop |-> !probe_at_head);

  a_probe_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) data_pwq_pop |-> pwq_data_valid);

  // ---------------------------------------------------------------------------
  // Due probe lines, written in order at each place
  // ---------------------------------------------------------------------------
  // The model keeps every probe line that has left the probe write queue and
  // is not yet written, with its mark and age. A line is due from the cycle
  // in which the head reaches its mark. Lines at different places may be
  // written in any order.
  localparam int unsigned MODEL_NUM = 2 * DUE_NUM;
  localparam int unsigned MODEL_W = $clog2(MODEL_NUM);

  logic                      model_valid_q    [MODEL_NUM];
  logic                      model_due_q      [MODEL_NUM];
  logic        [ QSEQ_W-1:0] model_mark_q     [MODEL_NUM];
  logic        [ BANK_W-1:0] model_bank_q     [MODEL_NUM];
  logic        [DATA_AW-1:0] model_addr_q     [MODEL_NUM];
  logic        [ SLOT_W-1:0] model_slot_q     [MODEL_NUM];
  logic        [       31:0] model_age_q      [MODEL_NUM];
  logic                      model_due        [MODEL_NUM];
  logic        [       31:0] age_q;
  logic                      model_write;
  logic                      model_found;
  logic                      model_older;
  logic                      model_free_found;
  logic        [MODEL_W-1:0] model_hit;
  logic        [MODEL_W-1:0] model_free;
  int unsigned               model_count;
  logic                      model_push;

  always_comb begin
    model_found      = 1'b0;
    model_hit        = '0;
    model_free_found = 1'b0;
    model_free       = '0;
    model_count      = 0;
    for (int k = 0; k < MODEL_NUM; k++) begin
      model_due[k] = model_valid_q[k] && (model_due_q[k] || (model_mark_q[k] == queue_data_seq));
      if (model_valid_q[k]) begin
        model_count++;
        if (fill_probe && (model_slot_q[k] == data_fill_slot)) begin
          model_found = 1'b1;
          model_hit   = MODEL_W'(k);
        end
      end else if (!model_free_found) begin
        model_free_found = 1'b1;
        model_free       = MODEL_W'(k);
      end
    end

    // An older line at the written line's place still waiting
    model_older = 1'b0;
    for (int k = 0; k < MODEL_NUM; k++) begin
      if (model_found && model_valid_q[k] && (MODEL_W'(k) != model_hit) &&
          (model_bank_q[k] == model_bank_q[model_hit]) &&
          (model_addr_q[k] == model_addr_q[model_hit]) &&
          (model_age_q[k] < model_age_q[model_hit])) begin
        model_older = 1'b1;
      end
    end

    model_write = fill_probe && model_found;
    model_push  = data_pwq_pop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
      for (int k = 0; k < MODEL_NUM; k++) begin
        model_valid_q[k] <= 1'b0;
        model_due_q[k]   <= 1'b0;
      end
    end else begin
      for (int k = 0; k < MODEL_NUM; k++) begin
        model_due_q[k] <= model_due[k];
      end
      if (model_write) begin
        model_valid_q[model_hit] <= 1'b0;
      end
      if (model_push) begin
        model_valid_q[model_free] <= 1'b1;
        model_due_q[model_free]   <= (pwq_data_entry.mark == queue_data_seq);
        age_q                     <= age_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (model_push) begin
      model_mark_q[model_free] <= pwq_data_entry.mark;
      model_bank_q[model_free] <= pwq_data_entry.bank;
      model_addr_q[model_free] <= data_addr(pwq_data_entry.set, pwq_data_entry.way);
      model_slot_q[model_free] <= pwq_data_entry.slot;
      model_age_q[model_free]  <= age_q;
    end
  end

  // A probe line is written only once it is due, and never before an older
  // line at its place
  a_probe_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n) fill_probe |-> model_found);

  a_probe_write_due :
  assert property (@(posedge clk) disable iff (!rst_n) model_write |-> model_due[model_hit]);

  a_probe_write_place_order :
  assert property (@(posedge clk) disable iff (!rst_n) model_write |-> !model_older);

  // Lines not yet due share the due table's 64 entries
  a_due_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (model_count <= DUE_NUM) && (!model_push || model_free_found));

  // ---------------------------------------------------------------------------
  // Fill-buffer reads at their point of allocation
  // ---------------------------------------------------------------------------
  // Any read that is not a probe line is one of the head's own fills, once
  // the probe lines at the head's mark have been taken.
  logic [POS_NUM-1:0] head_need;
  logic [POS_NUM-1:0] head_alloc;
  logic [POS_NUM-1:0] head_due;
  logic [POS_NUM-1:0] read_match;
  logic [POS_NUM-1:0] taken_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        logic [DATA_AW-1:0] addr;
        addr = data_addr(queue_data_entry.line[c][b].set, queue_data_entry.line[c][b].way);
        head_need[c*BANK_NUM+b] = queue_data_entry.line[c][b].need;
        head_alloc[c*BANK_NUM+b] = queue_data_entry.line[c][b].need &&
                                   queue_data_entry.line[c][b].alloc;
        read_match[c*BANK_NUM+b] = data_fill_re && !fill_probe && head_alloc[c*BANK_NUM+b] &&
                                   (queue_data_entry.line[c][b].slot == data_fill_slot);
        head_due[c*BANK_NUM+b] = 1'b0;
        for (int k = 0; k < MODEL_NUM; k++) begin
          if (model_due[k] && (model_bank_q[k] == BANK_W'(b)) && (model_addr_q[k] == addr)) begin
            head_due[c*BANK_NUM+b] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (data_queue_pop) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q | read_match;
    end
  end

  a_fill_read_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    (data_fill_re && !fill_probe) |->
      (queue_data_valid && !probe_at_head && ((read_match & ~taken_q) != '0)));

  a_fill_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_fill_re |-> ((32'(data_fill_slot) < SLOT_NUM) && rid_data_slot_complete[data_fill_slot]));

  // Every fill of the head has reached the write path when it is served
  a_head_fills_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_queue_pop |-> ((head_alloc & ~(taken_q | read_match)) == '0));

  // An entry naming a due line not yet written neither reads nor replaces it
  a_serve_not_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_queue_pop |-> ((head_need & head_due) == '0));

  a_own_fill_not_due :
  assert property (@(posedge clk) disable iff (!rst_n) (read_match & head_due) == '0);

  // ---------------------------------------------------------------------------
  // Slot release after the three channel writes
  // ---------------------------------------------------------------------------
  logic [SLOT_NUM-1:0]                   slot_read_q;
  logic [SLOT_NUM-1:0][NUM_CHANNELS-1:0] slot_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_read_q    <= '0;
      slot_written_q <= '0;
    end else begin
      if (data_rid_slot_free && (32'(data_rid_slot_free_id) < SLOT_NUM)) begin
        slot_read_q[data_rid_slot_free_id]    <= 1'b0;
        slot_written_q[data_rid_slot_free_id] <= '0;
      end
      if (data_fill_re && (32'(data_fill_slot) < SLOT_NUM)) begin
        slot_read_q[data_fill_slot] <= 1'b1;
      end
      for (int b = 0; b < BANK_NUM; b++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (array_we[b][c] && (32'(array_slot[b][c]) < SLOT_NUM)) begin
            slot_written_q[array_slot[b][c]][c] <= 1'b1;
          end
        end
      end
    end
  end

  a_free_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_rid_slot_free |-> (slot_read_q[data_rid_slot_free_id] &&
                            (slot_written_q[data_rid_slot_free_id] == '1)));

  a_read_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) data_fill_re |-> !slot_read_q[data_fill_slot]);

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank_write
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_write
      a_write_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        array_we[b][c] |-> (slot_read_q[array_slot[b][c]] && !slot_written_q[array_slot[b][c]][c]));

      a_write_not_read :
      assert property (@(posedge clk) disable iff (!rst_n)
        array_we[b][c] |-> !array_read[c*BANK_NUM+b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Array contents against a shadow written in request order
  // ---------------------------------------------------------------------------
  // The shadow takes each line whole in the cycle it leaves the fill buffer,
  // which is its place in the request order. A read must return the shadow's
  // line as it stands in the serving cycle, whatever the write queues hold.
  chan_line_t                 shadow_q      [ ARRAY_NUM] [DATA_LINES];
  logic       [ARRAY_NUM-1:0] shadow_valid_q[DATA_LINES];
  chan_line_t [  POS_NUM-1:0] expect_q;
  logic       [  POS_NUM-1:0] check_q;
  logic       [  POS_NUM-1:0] expect_fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < DATA_LINES; a++) begin
        shadow_valid_q[a] <= '0;
      end
    end else if (rd_valid_q) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        shadow_valid_q[rd_addr_q][c*BANK_NUM+int'(rd_bank_q)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        shadow_q[c*BANK_NUM+int'(rd_bank_q)][rd_addr_q] <= fill_line[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q       <= '0;
      expect_fill_q <= '0;
    end else begin
      check_q       <= '0;
      expect_fill_q <= '0;
      if (data_queue_pop) begin
        check_q       <= array_read;
        expect_fill_q <= from_fill;
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
      localparam int unsigned P = c * BANK_NUM + b;
      logic [DATA_AW-1:0] read_addr;
      logic               push_here;

      assign read_addr = data_addr(
          queue_data_entry.line[c][b].set, queue_data_entry.line[c][b].way
      );
      assign push_here = rd_valid_q && (rd_bank_q == BANK_W'(b)) && (rd_addr_q == read_addr);

      always_ff @(posedge clk) begin
        if (data_queue_pop) begin
          expect_q[P] <= push_here ? fill_line[c] : shadow_q[P][read_addr];
        end
      end

      // A line is read only after it has been written
      a_read_written :
      assert property (@(posedge clk) disable iff (!rst_n)
        array_read[P] |-> (push_here || shadow_valid_q[read_addr][P]));

      a_read_shadow :
      assert property (@(posedge clk) disable iff (!rst_n)
        check_q[P] |-> (d1_line[c][b] == expect_q[P]));

      a_read_own_fill :
      assert property (@(posedge clk) disable iff (!rst_n)
        expect_fill_q[P] |-> (d1_line[c][b] == fill_line[c]));
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid_q |-> out_push_ready);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_filter_valid && !filter_cache_ready) |=>
      (cache_filter_valid && $stable(
      cache_filter_window
  )));

  a_poison_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) (cache_regs_poisoned_pixels != '0) |-> $past(
      cache_filter_valid && filter_cache_ready && cache_filter_window.last
  ));

  // A count of the two pixels of one pair
  a_poison_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) cache_regs_poisoned_pixels != 2'd3);

endmodule

bind vgm_cache_data vgm_cache_data_checker u_data_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .queue_data_valid          (queue_data_valid),
    .data_queue_pop            (data_queue_pop),
    .queue_data_entry          (queue_data_entry),
    .queue_data_seq            (queue_data_seq),
    .pwq_data_valid            (pwq_data_valid),
    .data_pwq_pop              (data_pwq_pop),
    .pwq_data_entry            (pwq_data_entry),
    .rid_data_slot_complete    (rid_data_slot_complete),
    .data_rid_slot_free        (data_rid_slot_free),
    .data_rid_slot_free_id     (data_rid_slot_free_id),
    .data_fill_re              (data_fill_re),
    .data_fill_slot            (data_fill_slot),
    .fill_probe                (fill_probe),
    .rd_valid_q                (rd_valid_q),
    .rd_bank_q                 (rd_bank_q),
    .rd_addr_q                 (rd_addr_q),
    .fill_line                 (fill_line),
    .array_read                (array_read),
    .from_fill                 (from_fill),
    .array_we                  (array_we),
    .array_slot                (array_slot),
    .d1_valid_q                (d1_valid_q),
    .d1_line                   (d1_line),
    .out_push_ready            (out_push_ready),
    .cache_filter_valid        (cache_filter_valid),
    .filter_cache_ready        (filter_cache_ready),
    .cache_filter_window       (cache_filter_window),
    .cache_regs_poisoned_pixels(cache_regs_poisoned_pixels)
);
