// =============================================================================
// vgm_cache_rid.sv : read IDs, fill slots, fill requests and beats
// =============================================================================
module vgm_cache_rid
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // allocation
    output logic       [  RCOUNT_W-1:0]                  rid_tag_rid_count,
    output logic       [  SCOUNT_W-1:0]                  rid_tag_slot_count,
    output logic       [  RCOUNT_W-1:0]                  rid_tag_flip_rid_count,
    output logic       [  SCOUNT_W-1:0]                  rid_tag_flip_slot_count,
    output logic       [  BANK_NUM-1:0][     SLOT_W-1:0] rid_tag_free_slot,
    output logic       [BUFNUM_NUM-1:0]                  rid_tag_num_held,
    input  logic       [  BANK_NUM-1:0]                  tag_rid_alloc,
    input  alloc_t     [  BANK_NUM-1:0]                  tag_rid_alloc_info,
    // buffer descriptors
    input  logic       [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] window_rid_num_base,
    input  logic       [BUFNUM_NUM-1:0][    PITCH_W-1:0] window_rid_num_pitch,
    // fill requests
    output logic                                         cache_axi_fill_valid,
    input  logic                                         axi_cache_fill_ready,
    output fill_req_t                                    cache_axi_fill,
    // fill beats, always taken
    input  logic                                         axi_cache_beat_valid,
    input  fill_beat_t                                   axi_cache_beat,
    output logic                                         cache_regs_fill_error,
    output logic                                         rid_fill_we,
    output logic                                         rid_fill_half,
    output logic       [    SLOT_W-1:0]                  rid_fill_slot,
    output logic       [ BEAT_BITS-1:0]                  rid_fill_wdata,
    // slots to the data stage
    output logic       [  SLOT_NUM-1:0]                  rid_data_slot_complete,
    output logic       [  SLOT_NUM-1:0]                  rid_data_slot_error,
    input  logic                                         data_rid_slot_free,
    input  logic       [    SLOT_W-1:0]                  data_rid_slot_free_id
);

  localparam int unsigned FCOUNT_W = $clog2(FLIP_RID_MAX + 1);

  // ---------------------------------------------------------------------------
  // Allocation order
  // ---------------------------------------------------------------------------
  // The r-th allocation of a cycle, in bank order, takes the r-th free read ID
  // and fill slot. Demand and flip allocations also count their own ranks for
  // their request queues.
  logic [BANK_NUM-1:0]             demand_alloc;
  logic [BANK_NUM-1:0]             flip_alloc;
  logic [BANK_NUM-1:0][BANK_W-1:0] alloc_rank;
  logic [BANK_NUM-1:0][BANK_W-1:0] demand_rank;
  logic [BANK_NUM-1:0][BANK_W-1:0] flip_rank;
  logic [         2:0]             alloc_count;
  logic [         2:0]             demand_count;
  logic [         2:0]             flip_count;

  always_comb begin
    alloc_count  = '0;
    demand_count = '0;
    flip_count   = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      flip_alloc[b]   = tag_rid_alloc[b] && tag_rid_alloc_info[b].flip;
      demand_alloc[b] = tag_rid_alloc[b] && !tag_rid_alloc_info[b].flip;
      alloc_rank[b]   = alloc_count[BANK_W-1:0];
      demand_rank[b]  = demand_count[BANK_W-1:0];
      flip_rank[b]    = flip_count[BANK_W-1:0];
      alloc_count     = alloc_count + 3'(tag_rid_alloc[b]);
      demand_count    = demand_count + 3'(demand_alloc[b]);
      flip_count      = flip_count + 3'(flip_alloc[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Free read IDs and fill slots
  // ---------------------------------------------------------------------------
  logic [BANK_NUM-1:0][READ_ID_W-1:0] rid_free;
  logic [BANK_NUM-1:0][READ_ID_W-1:0] alloc_rid;
  logic                               rid_release;
  logic [  READ_ID_W-1:0]             beat_rid;

  vgm_cache_free_ring #(
      .ENTRY_NUM(READ_ID_NUM),
      .FREE_NUM (READ_ID_NUM),
      .ID_W     (READ_ID_W),
      .COUNT_W  (RCOUNT_W)
  ) u_rid_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_take   (alloc_count),
      .ring_push   (rid_release),
      .ring_push_id(beat_rid),
      .ring_count  (rid_tag_rid_count),
      .ring_offer  (rid_free)
  );

  // The ring may be longer than the slot count, to a whole number of rows
  vgm_cache_free_ring #(
      .ENTRY_NUM(SLOT_RING),
      .FREE_NUM (SLOT_NUM),
      .ID_W     (SLOT_W),
      .COUNT_W  (SCOUNT_W)
  ) u_slot_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_take   (alloc_count),
      .ring_push   (data_rid_slot_free),
      .ring_push_id(data_rid_slot_free_id),
      .ring_count  (rid_tag_slot_count),
      .ring_offer  (rid_tag_free_slot)
  );

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      alloc_rid[b] = rid_free[alloc_rank[b]];
    end
  end

  // ---------------------------------------------------------------------------
  // Read ID and slot state
  // ---------------------------------------------------------------------------
  logic [READ_ID_NUM-1:0][  SLOT_W-1:0] rid_slot_q;
  logic [READ_ID_NUM-1:0]               rid_flip_q;
  logic [READ_ID_NUM-1:0]               rid_error_q;
  logic [   SLOT_NUM-1:0][BUFNUM_W-1:0] slot_num_q;
  logic [   SLOT_NUM-1:0]               slot_flip_q;
  logic [   SLOT_NUM-1:0]               slot_complete_q;
  logic [   SLOT_NUM-1:0]               slot_error_q;
  logic                                 fill_error_q;
  logic [     SLOT_W-1:0]               beat_slot;
  logic                                 beat_last;
  logic                                 beat_error;

  // The second beat of a burst carries RLAST and ends the fill. A free read
  // ID has its error flag clear from its last beat, and a free slot its
  // complete and error flags clear from its release, so allocation leaves them.
  assign beat_rid    = axi_cache_beat.rid;
  assign beat_slot   = rid_slot_q[beat_rid];
  assign beat_last   = axi_cache_beat.beat;
  assign beat_error  = rid_error_q[beat_rid] || axi_cache_beat.error;
  assign rid_release = axi_cache_beat_valid && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rid_error_q     <= '0;
      slot_complete_q <= '0;
      slot_error_q    <= '0;
      fill_error_q    <= 1'b0;
    end else begin
      fill_error_q <= rid_release && beat_error;
      if (axi_cache_beat_valid) begin
        rid_error_q[beat_rid] <= !beat_last && beat_error;
      end
      if (rid_release && (beat_slot < SLOT_W'(SLOT_NUM))) begin
        slot_complete_q[beat_slot] <= 1'b1;
        slot_error_q[beat_slot]    <= beat_error;
      end
      if (data_rid_slot_free && (data_rid_slot_free_id < SLOT_W'(SLOT_NUM))) begin
        slot_complete_q[data_rid_slot_free_id] <= 1'b0;
        slot_error_q[data_rid_slot_free_id]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rid_flip_q <= '0;
    end else begin
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_rid_alloc[b]) begin
          rid_flip_q[alloc_rid[b]] <= tag_rid_alloc_info[b].flip;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      if (tag_rid_alloc[b]) begin
        rid_slot_q[alloc_rid[b]]                <= tag_rid_alloc_info[b].slot;
        if (tag_rid_alloc_info[b].slot < SLOT_W'(SLOT_NUM)) begin
          slot_num_q[tag_rid_alloc_info[b].slot]  <= tag_rid_alloc_info[b].num;
          slot_flip_q[tag_rid_alloc_info[b].slot] <= tag_rid_alloc_info[b].flip;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held counts
  // ---------------------------------------------------------------------------
  // A number stays in use while a slot allocated under it is held, because
  // its fill address and its line write still follow.
  logic [BUFNUM_NUM-1:0][SCOUNT_W-1:0] num_slots_q;
  logic [  RCOUNT_W-1:0]               flip_rids_q;
  logic [  SCOUNT_W-1:0]               flip_slots_q;
  logic                                flip_rid_release;
  logic                                flip_slot_release;

  assign flip_rid_release  = rid_release && rid_flip_q[beat_rid];
  assign flip_slot_release = data_rid_slot_free && slot_flip_q[data_rid_slot_free_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      num_slots_q  <= '0;
      flip_rids_q  <= '0;
      flip_slots_q <= '0;
    end else begin
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        logic [SCOUNT_W-1:0] count;
        count = num_slots_q[n];
        for (int b = 0; b < BANK_NUM; b++) begin
          count = count + SCOUNT_W'(tag_rid_alloc[b] && (tag_rid_alloc_info[b].num == BUFNUM_W'(n)));
        end
        if (data_rid_slot_free && (data_rid_slot_free_id < SLOT_W'(SLOT_NUM)) &&
            (slot_num_q[data_rid_slot_free_id] == BUFNUM_W'(n))) begin
          count = count - 1'b1;
        end
        num_slots_q[n] <= count;
      end
      flip_rids_q  <= flip_rids_q + RCOUNT_W'(flip_count) - RCOUNT_W'(flip_rid_release);
      flip_slots_q <= flip_slots_q + SCOUNT_W'(flip_count) - SCOUNT_W'(flip_slot_release);
    end
  end

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      rid_tag_num_held[n] = num_slots_q[n] != '0;
    end
  end

  assign rid_tag_flip_rid_count  = flip_rids_q;
  assign rid_tag_flip_slot_count = flip_slots_q;
  assign rid_data_slot_complete  = slot_complete_q;
  assign rid_data_slot_error     = slot_error_q;
  assign cache_regs_fill_error   = fill_error_q;

  // Every beat has its slot, so it is written without any condition
  assign rid_fill_we    = axi_cache_beat_valid;
  assign rid_fill_half  = axi_cache_beat.beat;
  assign rid_fill_slot  = beat_slot;
  assign rid_fill_wdata = axi_cache_beat.data;

  // ---------------------------------------------------------------------------
  // Request queues
  // ---------------------------------------------------------------------------
  // Demand and flip allocations wait in separate queues, so that a flip read
  // held back by the read master never holds a demand read of this eye.
  typedef struct packed {
    tile_t               tile;
    logic [BUFNUM_W-1:0] num;
  } issue_t;

  issue_t [BANK_NUM-1:0]                issue_lane;
  issue_t                               demand_head;
  issue_t                               flip_head;
  logic   [READ_ID_W-1:0]               demand_head_rid;
  logic   [READ_ID_W-1:0]               flip_head_rid;
  logic   [ RCOUNT_W-1:0]               demand_queued;
  logic   [ FCOUNT_W-1:0]               flip_queued;
  logic                                 demand_pop;
  logic                                 flip_pop;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      issue_lane[b].tile = tag_rid_alloc_info[b].tile;
      issue_lane[b].num  = tag_rid_alloc_info[b].num;
    end
  end

  vgm_cache_issue_queue #(
      .data_t(issue_t),
      .DEPTH (READ_ID_NUM)
  ) u_demand_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_push     (demand_alloc),
      .queue_push_rank(demand_rank),
      .queue_push_rid (alloc_rid),
      .queue_push_data(issue_lane),
      .queue_pop      (demand_pop),
      .queue_head_rid (demand_head_rid),
      .queue_head_data(demand_head),
      .queue_count    (demand_queued)
  );

  // Flip probes hold at most FLIP_RID_MAX read IDs, so the queue never overflows
  vgm_cache_issue_queue #(
      .data_t(issue_t),
      .DEPTH (FLIP_RID_MAX)
  ) u_flip_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_push     (flip_alloc),
      .queue_push_rank(flip_rank),
      .queue_push_rid (alloc_rid),
      .queue_push_data(issue_lane),
      .queue_pop      (flip_pop),
      .queue_head_rid (flip_head_rid),
      .queue_head_data(flip_head),
      .queue_count    (flip_queued)
  );

  // ---------------------------------------------------------------------------
  // Fill address pipeline
  // ---------------------------------------------------------------------------
  // Tile row times pitch is registered before the add to stay inside the
  // cycle at the slow corner. Demand and flip requests leave through their own
  // output registers, and a waiting demand request is offered ahead of a flip
  // one. At most one flip request is in the pipeline, so a flip request in the
  // product stage always finds its output register free.
  logic                           addr_valid_q;
  logic                           addr_flip_q;
  logic      [     READ_ID_W-1:0] addr_rid_q;
  tile_t                          addr_tile_q;
  logic      [      BUFNUM_W-1:0] addr_num_q;
  logic                           prod_valid_q;
  logic                           prod_flip_q;
  logic      [     READ_ID_W-1:0] prod_rid_q;
  logic      [TILE_W+PITCH_W-1:0] prod_q;
  logic      [        TILE_W-1:0] prod_tx_q;
  logic      [   LINE_ADDR_W-1:0] prod_base_q;
  fill_req_t                      prod_fill;
  logic                           fill_valid_q;
  fill_req_t                      fill_q;
  logic                           flip_valid_q;
  fill_req_t                      flip_q;
  logic                           demand_take;
  logic                           flip_take;
  logic                           prod_move;
  logic                           pipe_advance;
  logic                           flip_busy;
  issue_t                         pop_entry;
  logic      [     READ_ID_W-1:0] pop_rid;

  assign demand_take  = fill_valid_q && axi_cache_fill_ready;
  assign flip_take    = !fill_valid_q && flip_valid_q && axi_cache_fill_ready;
  assign prod_move    = prod_valid_q && (prod_flip_q || !fill_valid_q || demand_take);
  assign pipe_advance = !prod_valid_q || prod_move;
  assign flip_busy    = (addr_valid_q && addr_flip_q) || (prod_valid_q && prod_flip_q) ||
                        (flip_valid_q && !flip_take);
  assign demand_pop   = pipe_advance && (demand_queued != '0);
  assign flip_pop     = pipe_advance && (demand_queued == '0) && (flip_queued != '0) && !flip_busy;
  assign pop_entry    = flip_pop ? flip_head : demand_head;
  assign pop_rid      = flip_pop ? flip_head_rid : demand_head_rid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_q <= 1'b0;
      addr_flip_q  <= 1'b0;
      prod_valid_q <= 1'b0;
      prod_flip_q  <= 1'b0;
      fill_valid_q <= 1'b0;
      flip_valid_q <= 1'b0;
    end else begin
      if (pipe_advance) begin
        addr_valid_q <= demand_pop || flip_pop;
        addr_flip_q  <= flip_pop;
        prod_valid_q <= addr_valid_q;
        prod_flip_q  <= addr_flip_q;
      end
      if (prod_move && !prod_flip_q) begin
        fill_valid_q <= 1'b1;
      end else if (demand_take) begin
        fill_valid_q <= 1'b0;
      end
      if (prod_move && prod_flip_q) begin
        flip_valid_q <= 1'b1;
      end else if (flip_take) begin
        flip_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      addr_rid_q  <= pop_rid;
      addr_tile_q <= pop_entry.tile;
      addr_num_q  <= pop_entry.num;
      prod_rid_q  <= addr_rid_q;
      prod_q      <= addr_tile_q.ty * window_rid_num_pitch[addr_num_q];
      prod_tx_q   <= addr_tile_q.tx;
      prod_base_q <= window_rid_num_base[addr_num_q];
    end
  end

  assign prod_fill.flip      = prod_flip_q;
  assign prod_fill.line_addr = prod_base_q + LINE_ADDR_W'(prod_q) + LINE_ADDR_W'(prod_tx_q);
  assign prod_fill.rid       = prod_rid_q;

  always_ff @(posedge clk) begin
    if (prod_move && !prod_flip_q) begin
      fill_q <= prod_fill;
    end
    if (prod_move && prod_flip_q) begin
      flip_q <= prod_fill;
    end
  end

  assign cache_axi_fill_valid = fill_valid_q || flip_valid_q;
  assign cache_axi_fill       = fill_valid_q ? fill_q : flip_q;

endmodule
