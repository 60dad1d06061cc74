// =============================================================================
// vgm_cache_tag_state_checker.sv : tag-stage line state against a sequential model
// =============================================================================
module vgm_cache_tag_state_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    localparam int unsigned DSLOTS = NUM_CHANNELS * BANK_NUM,
    localparam int unsigned SLOTS  = DSLOTS + 1
) (
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    window_tag_num_claim,
    input logic       [BUFNUM_W-1:0]               window_tag_claim_num,
    input logic                                    gen_advance,
    input logic       [   GEN_W-1:0]               next_gen,
    input logic       [   GEN_W-1:0]               tail_gen,
    input logic                                    prefetch_tag_unpin,
    input logic                                    data_tag_filled,
    input logic       [  BANK_W-1:0]               data_tag_filled_bank,
    input logic       [   SET_W-1:0]               data_tag_filled_set,
    input logic       [   WAY_W-1:0]               data_tag_filled_way,
    input logic       [BANK_NUM-1:0]               bank_write,
    input logic       [BANK_NUM-1:0][   SET_W-1:0] bank_write_set,
    input logic       [BANK_NUM-1:0][   WAY_W-1:0] bank_write_way,
    input logic       [BANK_NUM-1:0][BUFNUM_W-1:0] bank_write_num,
    input logic       [BANK_NUM-1:0]               bank_write_pin,
    input logic       [BANK_NUM-1:0]               bank_probe_touch,
    input logic       [  DSLOTS-1:0]               push_touch,
    input logic       [  DSLOTS-1:0][   WAY_W-1:0] use_way,
    input logic       [   SLOTS-1:0][   SET_W-1:0] slot_set_q,
    input logic       [   SLOTS-1:0]               slot_need_q,
    input set_state_t [   SLOTS-1:0]               slot_state_q,
    input logic                                    t1_valid_q,
    input logic                                    p1_valid_q,
    input logic       [  BANK_W-1:0]               p1_bank_q,
    input set_state_t [BANK_NUM-1:0][ SET_NUM-1:0] line_state
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Model: the writes of a cycle applied to a set one after another
  // ---------------------------------------------------------------------------
  set_state_t [BANK_NUM-1:0][SET_NUM-1:0] model_q;

  function automatic set_state_t model_update(input set_state_t state, input int unsigned bank,
                                              input logic [SET_W-1:0] set);
    set_state_t next;
    next = state;

    // Clears, read from the state at the start of the cycle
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

    // Tag write, then queue-push touches in channel order, then the probe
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

  // Every set a write names is updated from its state at the start of the
  // cycle, so a set named twice gets the same value twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        for (int s = 0; s < SET_NUM; s++) begin
          model_q[b][s] <= '0;
        end
      end
    end else if (window_tag_num_claim || gen_advance || prefetch_tag_unpin) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        for (int s = 0; s < SET_NUM; s++) begin
          model_q[b][s] <= model_update(model_q[b][s], b, SET_W'(s));
        end
      end
    end else begin
      for (int b = 0; b < BANK_NUM; b++) begin
        if (bank_write[b]) begin
          model_q[b][bank_write_set[b]] <=
              model_update(model_q[b][bank_write_set[b]], b, bank_write_set[b]);
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (push_touch[c*BANK_NUM+b]) begin
            model_q[b][slot_set_q[c*BANK_NUM+b]] <=
                model_update(model_q[b][slot_set_q[c*BANK_NUM+b]], b, slot_set_q[c*BANK_NUM+b]);
          end
        end
      end
      if (data_tag_filled) begin
        model_q[data_tag_filled_bank][data_tag_filled_set] <= model_update(
            model_q[data_tag_filled_bank][data_tag_filled_set],
            int'(data_tag_filled_bank),
            data_tag_filled_set
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flops and slot snapshots
  // ---------------------------------------------------------------------------
  a_line_state_model :
  assert property (@(posedge clk) disable iff (!rst_n) line_state == model_q);

  for (genvar k = 0; k < DSLOTS; k++) begin : g_slot
    a_slot_state_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      (t1_valid_q && slot_need_q[k]) |->
        (slot_state_q[k] == model_q[k%BANK_NUM][slot_set_q[k]]));
  end

  a_probe_state_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    p1_valid_q |-> (slot_state_q[SLOTS-1] == model_q[p1_bank_q][slot_set_q[SLOTS-1]]));

endmodule

bind vgm_cache_tag vgm_cache_tag_state_checker u_state_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .window_tag_num_claim(window_tag_num_claim),
    .window_tag_claim_num(window_tag_claim_num),
    .gen_advance         (gen_advance),
    .next_gen            (next_gen),
    .tail_gen            (tail_gen),
    .prefetch_tag_unpin  (prefetch_tag_unpin),
    .data_tag_filled     (data_tag_filled),
    .data_tag_filled_bank(data_tag_filled_bank),
    .data_tag_filled_set (data_tag_filled_set),
    .data_tag_filled_way (data_tag_filled_way),
    .bank_write          (bank_write),
    .bank_write_set      (bank_write_set),
    .bank_write_way      (bank_write_way),
    .bank_write_num      (bank_write_num),
    .bank_write_pin      (bank_write_pin),
    .bank_probe_touch    (bank_probe_touch),
    .push_touch          (push_touch),
    .use_way             (use_way),
    .slot_set_q          (slot_set_q),
    .slot_need_q         (slot_need_q),
    .slot_state_q        (slot_state_q),
    .t1_valid_q          (t1_valid_q),
    .p1_valid_q          (p1_valid_q),
    .p1_bank_q           (p1_bank_q),
    .line_state          (line_state)
);
