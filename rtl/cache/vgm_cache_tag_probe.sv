// =============================================================================
// vgm_cache_tag_probe.sv : probe lookup port of the tag stage
// =============================================================================
module vgm_cache_tag_probe
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // probes
    input  logic                                                     prefetch_tag_probe_valid,
    output logic                                                     tag_prefetch_probe_ready,
    input  probe_t                                                   prefetch_tag_probe,
    // buffer numbers and scrub
    input  logic                                                     window_tag_newest_valid,
    input  logic     [  BUFNUM_W-1:0]                                window_tag_newest_num,
    input  logic                                                     window_tag_flip_valid,
    input  logic     [  BUFNUM_W-1:0]                                window_tag_flip_num,
    input  logic                                                     window_tag_num_claim,
    input  logic     [  BUFNUM_W-1:0]                                window_tag_claim_num,
    input  logic                                                     scrub_probe_init,
    input  logic                                                     scrub_probe_hungry,
    input  logic     [BUFNUM_NUM-1:0]                                scrub_probe_wait,
    // rows through the probe copy
    output logic     [  BANK_NUM-1:0]                                probe_ram_read,
    output logic     [  BANK_NUM-1:0][       SET_W-1:0]              probe_ram_read_set,
    input  tag_row_t [  BANK_NUM-1:0]                                ram_probe_row,
    // pins
    input  logic                                                     pin_active,
    input  logic     [  BUFNUM_W-1:0]                                pin_num,
    // pair port in the same cycle
    input  logic                                                     pair_probe_valid,
    input  logic     [  BANK_NUM-1:0][NUM_CHANNELS-1:0]              pair_probe_need,
    input  logic     [  BANK_NUM-1:0][NUM_CHANNELS-1:0][  SET_W-1:0] pair_probe_set,
    input  logic     [  BANK_NUM-1:0][NUM_CHANNELS-1:0][WAY_NUM-1:0] pair_probe_hit_vec,
    input  logic     [  BANK_NUM-1:0]                                pair_probe_want,
    // read IDs, fill slots and probe write queue
    input  logic     [  RCOUNT_W-1:0]                                rid_tag_rid_count,
    input  logic     [  SCOUNT_W-1:0]                                rid_tag_slot_count,
    input  logic     [  RCOUNT_W-1:0]                                rid_tag_flip_rid_count,
    input  logic     [  SCOUNT_W-1:0]                                rid_tag_flip_slot_count,
    input  logic                                                     pwq_tag_ready,
    // allocation, one per bank where the pair port makes none
    output logic     [  BANK_NUM-1:0]                                probe_alloc,
    output tile_t    [  BANK_NUM-1:0]                                probe_alloc_tile,
    output logic     [  BANK_NUM-1:0][       WAY_W-1:0]              probe_victim,
    output logic     [  BANK_NUM-1:0][       SET_W-1:0]              probe_write_set,
    output tag_row_t [  BANK_NUM-1:0]                                probe_write_row,
    // probe held
    output logic                                                     probe_valid,
    output logic                                                     probe_flip,
    output logic     [  BUFNUM_W-1:0]                                probe_num,
    // statistics
    output logic                                                     probe_slot_wait,
    output logic     [  BANK_NUM-1:0]                                probe_first_drop
);

  // ---------------------------------------------------------------------------
  // Probe registers
  // ---------------------------------------------------------------------------
  logic                             valid_q;
  logic                             flip_q;
  logic  [BUFNUM_W-1:0]             num_q;
  logic  [BANK_NUM-1:0]             need_q;
  logic  [BANK_NUM-1:0]             taken_q;
  logic  [BANK_NUM-1:0]             drop_q;
  tile_t [BANK_NUM-1:0]             tile_q;
  logic  [BANK_NUM-1:0][ SET_W-1:0] set_q;
  logic  [BANK_NUM-1:0][LTAG_W-1:0] ltag_q;
  logic                             done;
  logic                             port_free;
  logic                             load;
  logic  [BUFNUM_W-1:0]             load_num;

  assign port_free = !valid_q || done;

  vgm_cache_prefetch_if u_probe_if (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tag_probe_port_free     (port_free && !scrub_probe_init && !scrub_probe_hungry),
      .window_tag_newest_valid (window_tag_newest_valid),
      .window_tag_newest_num   (window_tag_newest_num),
      .window_tag_flip_valid   (window_tag_flip_valid),
      .window_tag_flip_num     (window_tag_flip_num),
      .window_tag_num_claim    (window_tag_num_claim),
      .window_tag_claim_num    (window_tag_claim_num),
      .scrub_tag_wait          (scrub_probe_wait),
      .prefetch_tag_probe_valid(prefetch_tag_probe_valid),
      .tag_prefetch_probe_ready(tag_prefetch_probe_ready),
      .prefetch_tag_probe_next (prefetch_tag_probe.next_buffer),
      .tag_probe_keep          (load),
      .tag_probe_num           (load_num)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      flip_q  <= 1'b0;
      num_q   <= '0;
      need_q  <= '0;
      taken_q <= '0;
      drop_q  <= '0;
    end else if (load) begin
      valid_q <= 1'b1;
      flip_q  <= prefetch_tag_probe.pin;
      num_q   <= load_num;
      need_q  <= prefetch_tag_probe.tiles.need;
      taken_q <= '0;
      drop_q  <= '0;
    end else if (done) begin
      valid_q <= 1'b0;
    end else begin
      taken_q <= taken_q | probe_alloc;
      drop_q  <= drop_q | probe_first_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        tile_q[b] <= prefetch_tag_probe.tiles.tile[b];
        set_q[b]  <= set_index(prefetch_tag_probe.tiles.tile[b]);
        ltag_q[b] <= line_tag(prefetch_tag_probe.tiles.tile[b]);
      end
    end
  end

  assign probe_valid      = valid_q;
  assign probe_flip       = flip_q;
  assign probe_num        = num_q;
  assign probe_alloc_tile = tile_q;

  // ---------------------------------------------------------------------------
  // Row reads
  // ---------------------------------------------------------------------------
  // A tile still open is read again in every cycle the probe stays, so its
  // row is never older than the last write of the bank.
  logic [BANK_NUM-1:0] open;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      open[b] = valid_q && need_q[b] && !taken_q[b] && !drop_q[b];
      if (load) begin
        probe_ram_read[b]     = prefetch_tag_probe.tiles.need[b];
        probe_ram_read_set[b] = set_index(prefetch_tag_probe.tiles.tile[b]);
      end else begin
        probe_ram_read[b]     = open[b] && !done;
        probe_ram_read_set[b] = set_q[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compare and victims
  // ---------------------------------------------------------------------------
  // Ways that a pair in the pair port hits in the probe's set are skipped,
  // because that pair may still be served after this probe's line is written.
  logic [BANK_NUM-1:0]              hit;
  logic [BANK_NUM-1:0]              limit_drop;
  logic [BANK_NUM-1:0]              want;
  logic [BANK_NUM-1:0][WAY_NUM-1:0] skip;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      skip[b] = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (pair_probe_valid && pair_probe_need[b][c] && (pair_probe_set[b][c] == set_q[b])) begin
          skip[b] = skip[b] | pair_probe_hit_vec[b][c];
        end
      end
    end
  end

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    /* verilator lint_off UNUSEDSIGNAL */
    // A single lookup neither merges nor has a second miss or a channel
    logic [WAY_NUM-1:0] hit_vec;
    logic [  WAY_W-1:0] hit_way;
    logic               more;
    logic [        1:0] channel;
    /* verilator lint_on UNUSEDSIGNAL */

    vgm_cache_tag_bank #(
        .LOOKUP_NUM(1)
    ) u_bank (
        .lookup_valid   (valid_q),
        .lookup_num     (num_q),
        .lookup_flip    (flip_q),
        .lookup_row     (ram_probe_row[b]),
        .lookup_need    (need_q[b] && !taken_q[b]),
        .lookup_merged  (1'b0),
        .lookup_dropped (drop_q[b]),
        .lookup_ltag    (ltag_q[b]),
        .lookup_set     (set_q[b]),
        .lookup_skip    (skip[b]),
        .pin_active     (pin_active),
        .pin_num        (pin_num),
        .bank_hit_vec   (hit_vec),
        .bank_hit       (hit[b]),
        .bank_hit_way   (hit_way),
        .bank_limit_drop(limit_drop[b]),
        .bank_want      (want[b]),
        .bank_more      (more),
        .bank_channel   (channel),
        .bank_victim    (probe_victim[b]),
        .bank_write_set (probe_write_set[b]),
        .bank_write_row (probe_write_row[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // The pair port goes first in every bank and in the count of read IDs and
  // slots, so a bank the pair wants is left to it and its wants are counted
  // as if all were granted. A probe leaves the reserve to demand, and a flip
  // probe stays within the flip quota. A probe short of any of them waits.
  logic [BANK_NUM-1:0]      eligible;
  logic [BANK_NUM-1:0][2:0] rank;
  logic [         2:0]      pair_wants;
  logic [         2:0]      ranked;
  logic [RCOUNT_W-1:0]      rid_base;
  logic [SCOUNT_W-1:0]      slot_base;

  always_comb begin
    pair_wants = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      pair_wants = pair_wants + 3'(pair_probe_want[b]);
    end
    rid_base  = RCOUNT_W'(pair_wants) + RCOUNT_W'(RID_RESERVE);
    slot_base = SCOUNT_W'(pair_wants) + SCOUNT_W'(SLOT_RESERVE);

    ranked    = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      eligible[b] = want[b] && !pair_probe_want[b];
      rank[b] = ranked;
      ranked = ranked + 3'(eligible[b]);
      probe_alloc[b] = eligible[b] && pwq_tag_ready &&
                       (rid_base + RCOUNT_W'(rank[b]) < rid_tag_rid_count) &&
                       (slot_base + SCOUNT_W'(rank[b]) < rid_tag_slot_count) &&
                       (!flip_q ||
                        ((rid_tag_flip_rid_count + RCOUNT_W'(rank[b]) < RCOUNT_W'(FLIP_RID_MAX)) &&
                         (rid_tag_flip_slot_count + SCOUNT_W'(rank[b]) < SCOUNT_W'(FLIP_SLOT_MAX))));
    end
  end

  // A tile is finished once it hits, is allocated or is dropped at the pin
  // limit, and the probe leaves when every tile is finished
  logic [BANK_NUM-1:0] finished;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      finished[b] = !open[b] || hit[b] || probe_alloc[b] || limit_drop[b];
    end
  end

  assign done = valid_q && (finished == '1);

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  // Only the first eligible bank is tested, so a cycle counts as a slot wait
  // when the probe could take a read ID but no slot beyond the reserve.
  assign probe_slot_wait  = (eligible != '0) && (slot_base >= rid_tag_slot_count) &&
                            (rid_base < rid_tag_rid_count);
  assign probe_first_drop = limit_drop & ~drop_q;

endmodule
