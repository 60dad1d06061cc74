// =============================================================================
// vgm_cache_pin_checker.sv : pins, probe victims and allocation order
// =============================================================================
module vgm_cache_pin_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter int unsigned SLOTS = 13
) (
    // Whole structures are ported in, and only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   clk,
    input logic                                   rst_n,
    input set_state_t [   SLOTS-1:0]              slot_state_q,
    input logic       [   SLOTS-1:0][WAY_NUM-1:0] legal,
    input logic       [   SLOTS-1:0][WAY_NUM-1:0] exclude,
    input logic       [   SLOTS-1:0][  WAY_W-1:0] victim,
    input logic       [BANK_NUM-1:0]              demand_alloc,
    input logic       [BANK_NUM-1:0][        1:0] alloc_channel,
    input logic       [BANK_NUM-1:0]              bank_write,
    input logic       [BANK_NUM-1:0]              bank_write_pin,
    input logic                                   probe_alloc,
    input logic                                   probe_wait,
    input logic                                   t1_advance,
    input logic                                   tag_queue_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PSLOT = SLOTS - 1;

  a_probe_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_alloc |-> !slot_state_q[PSLOT].pin[victim[PSLOT]]);

  a_probe_no_wait_and_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(probe_alloc && probe_wait));

  a_advance_pushes :
  assert property (@(posedge clk) disable iff (!rst_n) t1_advance == tag_queue_valid);

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    a_pin_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bank_write[b] && bank_write_pin[b]) |->
        ($countones(
        slot_state_q[PSLOT].pin
    ) < PIN_MAX));

    // Demand takes a pinned way only when no unpinned way is legal
    a_pinned_last_resort :
    assert property (@(posedge clk) disable iff (!rst_n)
      (demand_alloc[b] &&
       slot_state_q[int'(alloc_channel[b])*BANK_NUM+b].pin[victim[int'(alloc_channel[b])*BANK_NUM+b]]) |->
        ((legal[int'(alloc_channel[b])*BANK_NUM+b] & ~exclude[int'(alloc_channel[b])*BANK_NUM+b] &
          ~slot_state_q[int'(alloc_channel[b])*BANK_NUM+b].pin) == '0));

    // The victim is legal and never a way the request itself uses
    a_demand_victim_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      demand_alloc[b] |->
        (legal[int'(alloc_channel[b])*BANK_NUM+b][victim[int'(alloc_channel[b])*BANK_NUM+b]] &&
         !exclude[int'(alloc_channel[b])*BANK_NUM+b][victim[int'(alloc_channel[b])*BANK_NUM+b]]));
  end

endmodule

bind vgm_cache_tag vgm_cache_pin_checker #(
    .SLOTS(SLOTS)
) u_pin_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_state_q   (slot_state_q),
    .legal          (legal),
    .exclude        (exclude),
    .victim         (victim),
    .demand_alloc   (demand_alloc),
    .alloc_channel  (alloc_channel),
    .bank_write     (bank_write),
    .bank_write_pin (bank_write_pin),
    .probe_alloc    (probe_alloc),
    .probe_wait     (probe_wait),
    .t1_advance     (t1_advance),
    .tag_queue_valid(tag_queue_valid)
);
