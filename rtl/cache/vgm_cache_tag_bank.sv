// =============================================================================
// vgm_cache_tag_bank.sv : way compare and victim choice of one bank
// =============================================================================
module vgm_cache_tag_bank
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter int unsigned LOOKUP_NUM = NUM_CHANNELS
) (
    // request in the port
    input  logic                                   lookup_valid,
    input  logic     [  BUFNUM_W-1:0]              lookup_num,
    input  logic                                   lookup_flip,
    input  tag_row_t [LOOKUP_NUM-1:0]              lookup_row,
    input  logic     [LOOKUP_NUM-1:0]              lookup_need,
    input  logic     [LOOKUP_NUM-1:0]              lookup_merged,
    input  logic     [LOOKUP_NUM-1:0]              lookup_dropped,
    input  logic     [LOOKUP_NUM-1:0][ LTAG_W-1:0] lookup_ltag,
    input  logic     [LOOKUP_NUM-1:0][  SET_W-1:0] lookup_set,
    input  logic     [   WAY_NUM-1:0]              lookup_skip,
    // pins
    input  logic                                   pin_active,
    input  logic     [  BUFNUM_W-1:0]              pin_num,
    // results
    output logic     [LOOKUP_NUM-1:0][WAY_NUM-1:0] bank_hit_vec,
    output logic     [LOOKUP_NUM-1:0]              bank_hit,
    output logic     [LOOKUP_NUM-1:0][  WAY_W-1:0] bank_hit_way,
    output logic     [LOOKUP_NUM-1:0]              bank_limit_drop,
    output logic                                   bank_want,
    output logic                                   bank_more,
    output logic     [           1:0]              bank_channel,
    output logic     [     WAY_W-1:0]              bank_victim,
    output logic     [     SET_W-1:0]              bank_write_set,
    output tag_row_t                               bank_write_row
);

  // ---------------------------------------------------------------------------
  // Way compare
  // ---------------------------------------------------------------------------
  logic [LOOKUP_NUM-1:0][WAY_NUM-1:0] hit_vec;
  logic [LOOKUP_NUM-1:0][WAY_NUM-1:0] pinned;
  logic [LOOKUP_NUM-1:0]              at_limit;
  logic [LOOKUP_NUM-1:0]              missing;
  logic [LOOKUP_NUM-1:0]              live;

  always_comb begin
    for (int c = 0; c < LOOKUP_NUM; c++) begin
      logic [WAY_W:0] armed;
      armed           = '0;
      bank_hit_way[c] = '0;
      for (int w = 0; w < WAY_NUM; w++) begin
        hit_vec[c][w] = lookup_row[c].way[w].valid && (lookup_row[c].way[w].num == lookup_num) &&
                        (lookup_row[c].way[w].ltag == lookup_ltag[c]);
        pinned[c][w] = pin_active && lookup_row[c].way[w].valid &&
                       (lookup_row[c].way[w].num == pin_num);
        armed = armed + (WAY_W + 1)'(pinned[c][w]);
        if (hit_vec[c][w]) begin
          bank_hit_way[c] = WAY_W'(w);
        end
      end
      bank_hit[c] = hit_vec[c] != '0;
      at_limit[c] = lookup_flip && (armed >= (WAY_W + 1)'(PIN_MAX));

      // A merged position follows the lowest channel with the same tile
      missing[c] = lookup_valid && lookup_need[c] && !lookup_merged[c] && !lookup_dropped[c] &&
                   !bank_hit[c];
      bank_limit_drop[c] = missing[c] && at_limit[c];
      live[c] = missing[c] && !at_limit[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Victims
  // ---------------------------------------------------------------------------
  // Ways hit by the request in the same set are kept, and so are the skipped
  // ways. Pinned ways are skipped where another way is left, so a pin never
  // stalls the stage.
  logic [LOOKUP_NUM-1:0][WAY_NUM-1:0] exclude;
  logic [LOOKUP_NUM-1:0][WAY_NUM-1:0] candidate;
  logic [LOOKUP_NUM-1:0][  WAY_W-1:0] victim;

  function automatic logic [WAY_W-1:0] round_robin(input logic [WAY_NUM-1:0] legal,
                                                   input logic [WAY_W-1:0] start);
    logic [WAY_W-1:0] pick;
    pick = start;
    for (int step = WAY_NUM - 1; step >= 0; step--) begin
      if (legal[WAY_W'(start+WAY_W'(step))]) begin
        pick = WAY_W'(start + WAY_W'(step));
      end
    end
    return pick;
  endfunction

  always_comb begin
    for (int c = 0; c < LOOKUP_NUM; c++) begin
      exclude[c] = lookup_skip;
      for (int o = 0; o < LOOKUP_NUM; o++) begin
        if (lookup_need[o] && (lookup_set[o] == lookup_set[c])) begin
          exclude[c] = exclude[c] | hit_vec[o];
        end
      end
      candidate[c] = ~exclude[c] & ~pinned[c];
      if (candidate[c] == '0) begin
        candidate[c] = ~exclude[c];
      end
      victim[c] = round_robin(candidate[c], lookup_row[c].pointer);
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation of this cycle
  // ---------------------------------------------------------------------------
  // The lowest channel's miss goes first, and the row it writes returns
  // through the bypass as a hit for the next cycle.
  logic [1:0] live_count;

  always_comb begin
    bank_channel = '0;
    live_count   = '0;
    for (int c = LOOKUP_NUM - 1; c >= 0; c--) begin
      if (live[c]) begin
        bank_channel = 2'(c);
      end
    end
    for (int c = 0; c < LOOKUP_NUM; c++) begin
      live_count = live_count + 2'(live[c]);
    end
    bank_hit_vec                          = hit_vec;
    bank_want                             = live != '0;
    bank_more                             = live_count > 2'd1;
    bank_victim                           = victim[bank_channel];

    bank_write_set                        = lookup_set[bank_channel];
    bank_write_row                        = lookup_row[bank_channel];
    bank_write_row.way[bank_victim].valid = 1'b1;
    bank_write_row.way[bank_victim].num   = lookup_num;
    bank_write_row.way[bank_victim].ltag  = lookup_ltag[bank_channel];
    bank_write_row.pointer                = bank_victim + 1'b1;
  end

endmodule
