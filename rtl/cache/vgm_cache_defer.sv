// =============================================================================
// vgm_cache_defer.sv : probe lines written after their marks
// =============================================================================
module vgm_cache_defer
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter int unsigned POS_NUM = NUM_CHANNELS * BANK_NUM
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // probe line leaving the probe write queue
    input  logic                             data_defer_push,
    input  logic [  BANK_W-1:0]              data_defer_push_bank,
    input  logic [ DATA_AW-1:0]              data_defer_push_addr,
    input  logic [  SLOT_W-1:0]              data_defer_push_slot,
    output logic [DCOUNT_W-1:0]              defer_data_count,
    // a line whose fill is complete, written when the port is free
    input  logic [SLOT_NUM-1:0]              rid_data_slot_complete,
    output logic                             defer_data_valid,
    output logic [  BANK_W-1:0]              defer_data_bank,
    output logic [ DATA_AW-1:0]              defer_data_addr,
    output logic [  SLOT_W-1:0]              defer_data_slot,
    input  logic                             data_defer_pop,
    // lines that must wait for a deferred line at the same place: the head
    // entry's, position p in bank p mod 4, and the probe line's
    input  logic [ POS_NUM-1:0][DATA_AW-1:0] data_defer_head_addr,
    output logic [ POS_NUM-1:0]              defer_data_head_hit,
    input  logic [  BANK_W-1:0]              data_defer_probe_bank,
    input  logic [ DATA_AW-1:0]              data_defer_probe_addr,
    output logic                             defer_data_probe_hit
);

  localparam int unsigned INDEX_W = $clog2(DEFER_NUM);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Lines are kept in flops, because each one is compared with the head
  // entry's lines in every cycle. A line is written as soon as its fill is
  // complete, in any order, since the data stage never holds two deferred
  // lines at one place. Its slot indexes a bit mask and an entry map, so the
  // completed lines are found without a lookup per entry.
  logic [DEFER_NUM-1:0] valid_q;
  logic [   BANK_W-1:0] bank_q      [DEFER_NUM];
  logic [  DATA_AW-1:0] addr_q      [DEFER_NUM];
  logic [ SLOT_NUM-1:0] slot_mask_q;
  logic [  INDEX_W-1:0] slot_entry_q[ SLOT_NUM];
  logic [ DCOUNT_W-1:0] count_q;
  logic [  INDEX_W-1:0] free_entry;

  always_comb begin
    free_entry = '0;
    for (int k = DEFER_NUM - 1; k >= 0; k--) begin
      if (!valid_q[k]) begin
        free_entry = INDEX_W'(k);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line to write
  // ---------------------------------------------------------------------------
  // The choice among the completed lines is registered. The chosen line stays
  // until it is written, and the next choice leaves it out.
  logic                cand_valid_q;
  logic [  SLOT_W-1:0] cand_slot_q;
  logic [ INDEX_W-1:0] cand_entry_q;
  logic [  BANK_W-1:0] cand_bank_q;
  logic [ DATA_AW-1:0] cand_addr_q;
  logic [SLOT_NUM-1:0] ready_mask;
  logic                next_valid;
  logic [  SLOT_W-1:0] next_slot;
  logic [ INDEX_W-1:0] next_entry;
  logic                cand_load;

  always_comb begin
    ready_mask = slot_mask_q & rid_data_slot_complete;
    if (cand_valid_q) begin
      ready_mask[cand_slot_q] = 1'b0;
    end
    next_valid = (ready_mask != '0);
    next_slot  = '0;
    for (int s = SLOT_NUM - 1; s >= 0; s--) begin
      if (ready_mask[s]) begin
        next_slot = SLOT_W'(s);
      end
    end
    next_entry = slot_entry_q[next_slot];
    cand_load  = !cand_valid_q || data_defer_pop;
  end

  assign defer_data_valid = cand_valid_q;
  assign defer_data_bank  = cand_bank_q;
  assign defer_data_addr  = cand_addr_q;
  assign defer_data_slot  = cand_slot_q;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      slot_mask_q  <= '0;
      count_q      <= '0;
      cand_valid_q <= 1'b0;
    end else begin
      if (data_defer_pop) begin
        valid_q[cand_entry_q]    <= 1'b0;
        slot_mask_q[cand_slot_q] <= 1'b0;
      end
      if (data_defer_push) begin
        valid_q[free_entry]               <= 1'b1;
        slot_mask_q[data_defer_push_slot] <= 1'b1;
      end
      count_q <= count_q + DCOUNT_W'(data_defer_push) - DCOUNT_W'(data_defer_pop);
      if (cand_load) begin
        cand_valid_q <= next_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_defer_push) begin
      bank_q[free_entry]                 <= data_defer_push_bank;
      addr_q[free_entry]                 <= data_defer_push_addr;
      slot_entry_q[data_defer_push_slot] <= free_entry;
    end
    if (cand_load && next_valid) begin
      cand_slot_q  <= next_slot;
      cand_entry_q <= next_entry;
      cand_bank_q  <= bank_q[next_entry];
      cand_addr_q  <= addr_q[next_entry];
    end
  end

  assign defer_data_count = count_q;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  // A head position compares addresses only with the lines of its own bank
  logic [DEFER_NUM-1:0][BANK_NUM-1:0] valid_bank;

  always_comb begin
    for (int k = 0; k < DEFER_NUM; k++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        valid_bank[k][b] = valid_q[k] && (bank_q[k] == BANK_W'(b));
      end
    end

    for (int p = 0; p < POS_NUM; p++) begin
      defer_data_head_hit[p] = 1'b0;
      for (int k = 0; k < DEFER_NUM; k++) begin
        if (valid_bank[k][p%BANK_NUM] && (addr_q[k] == data_defer_head_addr[p])) begin
          defer_data_head_hit[p] = 1'b1;
        end
      end
    end

    defer_data_probe_hit = 1'b0;
    for (int k = 0; k < DEFER_NUM; k++) begin
      if (valid_bank[k][data_defer_probe_bank] && (addr_q[k] == data_defer_probe_addr)) begin
        defer_data_probe_hit = 1'b1;
      end
    end
  end

endmodule
