// =============================================================================
// vgm_cache_due.sv : due probe lines waiting for their writes
// =============================================================================
module vgm_cache_due
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter int unsigned POS_NUM = NUM_CHANNELS * BANK_NUM
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // probe line leaving the probe write queue
    input  logic                                data_due_push,
    input  logic [     QSEQ_W-1:0]              data_due_push_mark,
    input  logic [     BANK_W-1:0]              data_due_push_bank,
    input  logic [    DATA_AW-1:0]              data_due_push_addr,
    input  logic [     SLOT_W-1:0]              data_due_push_slot,
    output logic [DUE_COUNT_W-1:0]              due_data_count,
    // queue position of the head entry
    input  logic [     QSEQ_W-1:0]              data_due_seq,
    // a due line whose fill is complete, written when the port is free
    input  logic [   SLOT_NUM-1:0]              rid_data_slot_complete,
    output logic                                due_data_valid,
    output logic [     BANK_W-1:0]              due_data_bank,
    output logic [    DATA_AW-1:0]              due_data_addr,
    output logic [     SLOT_W-1:0]              due_data_slot,
    input  logic                                data_due_pop,
    input  logic [   BANK_NUM-1:0]              data_due_bank_room,
    // head entry lines, position p in bank p mod 4
    input  logic [    POS_NUM-1:0]              data_due_head_need,
    input  logic [    POS_NUM-1:0][DATA_AW-1:0] data_due_head_addr,
    output logic [    POS_NUM-1:0]              due_data_head_hit
);

  localparam int unsigned INDEX_W = $clog2(DUE_NUM);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Lines enter as soon as there is room, usually ahead of their marks, and
  // count as due from the cycle in which the head reaches the mark. Lines are
  // kept in flops because every due line is compared with the head entry in
  // every cycle. A line at the place of an older one waits for it (wait_q,
  // pred_q), and tail_q marks the youngest line at each place.
  logic [    DUE_NUM-1:0]              valid_q;
  logic [    DUE_NUM-1:0]              due_q;
  logic [    DUE_NUM-1:0]              wait_q;
  logic [    DUE_NUM-1:0]              tail_q;
  logic [    DUE_NUM-1:0]              complete_q;
  logic [    DUE_NUM-1:0][INDEX_W-1:0] pred_q;
  logic [    DUE_NUM-1:0][ QSEQ_W-1:0] mark_q;
  logic [    DUE_NUM-1:0][ BANK_W-1:0] bank_q;
  logic [    DUE_NUM-1:0][DATA_AW-1:0] addr_q;
  logic [    DUE_NUM-1:0][ SLOT_W-1:0] slot_q;
  logic [DUE_COUNT_W-1:0]              count_q;

  logic [    DUE_NUM-1:0]              due;
  logic [    INDEX_W-1:0]              free_entry;

  always_comb begin
    for (int k = 0; k < DUE_NUM; k++) begin
      due[k] = valid_q[k] && (due_q[k] || (mark_q[k] == data_due_seq));
    end

    free_entry = '0;
    for (int k = DUE_NUM - 1; k >= 0; k--) begin
      if (!valid_q[k]) begin
        free_entry = INDEX_W'(k);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head lookup
  // ---------------------------------------------------------------------------
  // A head position compares only with the due lines of its own bank
  logic [POS_NUM-1:0][DUE_NUM-1:0] head_match;
  logic [DUE_NUM-1:0]              head_named;

  always_comb begin
    head_named = '0;
    for (int p = 0; p < POS_NUM; p++) begin
      for (int k = 0; k < DUE_NUM; k++) begin
        head_match[p][k] = data_due_head_need[p] && due[k] &&
                           (bank_q[k] == BANK_W'(p % BANK_NUM)) &&
                           (addr_q[k] == data_due_head_addr[p]);
      end
      due_data_head_hit[p] = (head_match[p] != '0);
      head_named = head_named | head_match[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Line to write
  // ---------------------------------------------------------------------------
  // The choice is registered and stays until the line is written, or until
  // its bank's write queue is full, so that a busy bank does not stall the
  // others. Lines that the head waits for go first.
  logic               cand_valid_q;
  logic [INDEX_W-1:0] cand_entry_q;
  logic [DUE_NUM-1:0] ready;
  logic [DUE_NUM-1:0] ready_room;
  logic [DUE_NUM-1:0] ready_named;
  logic [DUE_NUM-1:0] pick_from;
  logic               next_valid;
  logic [INDEX_W-1:0] next_entry;
  logic               cand_load;

  always_comb begin
    ready = due & ~wait_q & complete_q;
    if (cand_valid_q) begin
      ready[cand_entry_q] = 1'b0;
    end
    for (int k = 0; k < DUE_NUM; k++) begin
      ready_room[k] = ready[k] && data_due_bank_room[bank_q[k]];
    end
    ready_named = ready_room & head_named;
    pick_from   = (ready_named != '0) ? ready_named : ready_room;
    next_valid  = (ready_room != '0);
    next_entry  = '0;
    for (int k = DUE_NUM - 1; k >= 0; k--) begin
      if (pick_from[k]) begin
        next_entry = INDEX_W'(k);
      end
    end
    cand_load = !cand_valid_q || data_due_pop || !data_due_bank_room[bank_q[cand_entry_q]];
  end

  assign due_data_valid = cand_valid_q;
  assign due_data_bank  = bank_q[cand_entry_q];
  assign due_data_addr  = addr_q[cand_entry_q];
  assign due_data_slot  = slot_q[cand_entry_q];
  assign due_data_count = count_q;

  // ---------------------------------------------------------------------------
  // Place order
  // ---------------------------------------------------------------------------
  // The youngest line at the pushed line's place, unless it is written in
  // this cycle
  logic [DUE_NUM-1:0] push_same;
  logic               push_wait;
  logic [INDEX_W-1:0] push_pred;
  logic [DUE_NUM-1:0] released;
  logic               push_complete;

  assign push_complete = (data_due_push_slot < SLOT_W'(SLOT_NUM)) &&
                         rid_data_slot_complete[data_due_push_slot];

  always_comb begin
    push_wait = 1'b0;
    push_pred = '0;
    for (int k = 0; k < DUE_NUM; k++) begin
      push_same[k] = valid_q[k] && tail_q[k] && (bank_q[k] == data_due_push_bank) &&
                     (addr_q[k] == data_due_push_addr) &&
                     !(data_due_pop && (cand_entry_q == INDEX_W'(k)));
      if (push_same[k]) begin
        push_wait = 1'b1;
        push_pred = INDEX_W'(k);
      end
    end

    for (int k = 0; k < DUE_NUM; k++) begin
      released[k] = data_due_pop && wait_q[k] && (pred_q[k] == cand_entry_q);
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      due_q        <= '0;
      wait_q       <= '0;
      tail_q       <= '0;
      complete_q   <= '0;
      count_q      <= '0;
      cand_valid_q <= 1'b0;
    end else begin
      for (int k = 0; k < DUE_NUM; k++) begin
        due_q[k]      <= due[k];
        complete_q[k] <= (slot_q[k] < SLOT_W'(SLOT_NUM)) && rid_data_slot_complete[slot_q[k]];
        if (released[k]) begin
          wait_q[k] <= 1'b0;
        end
        if (push_same[k] && data_due_push) begin
          tail_q[k] <= 1'b0;
        end
      end
      if (data_due_pop) begin
        valid_q[cand_entry_q] <= 1'b0;
      end
      if (data_due_push) begin
        valid_q[free_entry]    <= 1'b1;
        due_q[free_entry]      <= (data_due_push_mark == data_due_seq);
        complete_q[free_entry] <= push_complete;
        wait_q[free_entry]     <= push_wait;
        tail_q[free_entry]     <= 1'b1;
      end
      count_q <= count_q + DUE_COUNT_W'(data_due_push) - DUE_COUNT_W'(data_due_pop);
      if (cand_load) begin
        cand_valid_q <= next_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_due_push) begin
      pred_q[free_entry] <= push_pred;
      mark_q[free_entry] <= data_due_push_mark;
      bank_q[free_entry] <= data_due_push_bank;
      addr_q[free_entry] <= data_due_push_addr;
      slot_q[free_entry] <= data_due_push_slot;
    end
    if (cand_load && next_valid) begin
      cand_entry_q <= next_entry;
    end
  end

endmodule
