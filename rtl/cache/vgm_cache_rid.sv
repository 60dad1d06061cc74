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

  // ---------------------------------------------------------------------------
  // Allocation order
  // ---------------------------------------------------------------------------
  // The r-th allocation of a cycle, in bank order, takes the r-th free read ID
  // and fill slot from the heads of the two free rings.
  logic [BANK_NUM-1:0][1:0] alloc_rank;
  logic [         2:0]      alloc_count;

  always_comb begin
    alloc_count = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      alloc_rank[b] = alloc_count[1:0];
      alloc_count   = alloc_count + 3'(tag_rid_alloc[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Free read IDs
  // ---------------------------------------------------------------------------
  logic [READ_ID_NUM-1:0][READ_ID_W-1:0] rid_ring_q;
  logic [  READ_ID_W-1:0]                rid_head_q;
  logic [   RCOUNT_W-1:0]                rid_count_q;
  logic [   BANK_NUM-1:0][READ_ID_W-1:0] rid_free;
  logic [   BANK_NUM-1:0][READ_ID_W-1:0] alloc_rid;
  logic                                  rid_release;
  logic [  READ_ID_W-1:0]                rid_release_id;

  // Ring position p lies in column p mod 4, and the four positions from the
  // head lie in four columns, so each column is read at one row only.
  logic [   BANK_NUM-1:0][READ_ID_W-1:0] rid_column;

  // Ring position in column j of the four positions from pointer
  function automatic logic [READ_ID_W-1:0] column_index(input logic [READ_ID_W-1:0] pointer,
                                                        input logic [BANK_W-1:0] column);
    logic [READ_ID_W-1:0] index;
    index = (pointer & ~READ_ID_W'(BANK_NUM - 1)) | READ_ID_W'(column);
    return index + READ_ID_W'((column < pointer[BANK_W-1:0]) ? BANK_NUM : 0);
  endfunction

  always_comb begin
    for (int j = 0; j < BANK_NUM; j++) begin
      rid_column[j] = rid_ring_q[column_index(rid_head_q, BANK_W'(j))];
    end
    for (int r = 0; r < BANK_NUM; r++) begin
      rid_free[r] = rid_column[rid_head_q[BANK_W-1:0]+BANK_W'(r)];
    end
    for (int b = 0; b < BANK_NUM; b++) begin
      alloc_rid[b] = rid_free[alloc_rank[b]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < READ_ID_NUM; i++) begin
        rid_ring_q[i] <= READ_ID_W'(i);
      end
      rid_head_q  <= '0;
      rid_count_q <= RCOUNT_W'(READ_ID_NUM);
    end else begin
      rid_head_q  <= rid_head_q + READ_ID_W'(alloc_count);
      rid_count_q <= rid_count_q - RCOUNT_W'(alloc_count) + RCOUNT_W'(rid_release);
      if (rid_release) begin
        rid_ring_q[rid_head_q+rid_count_q[READ_ID_W-1:0]] <= rid_release_id;
      end
    end
  end

  assign rid_tag_rid_count = rid_count_q;

  // ---------------------------------------------------------------------------
  // Free fill slots
  // ---------------------------------------------------------------------------
  // The ring has a whole number of rows of four, and is read by column as the
  // read-ID ring is. It may be longer than the slot count.
  localparam int unsigned SLOT_IW = $clog2(SLOT_RING);

  function automatic logic [SLOT_IW-1:0] ring_add(input logic [SLOT_IW-1:0] index,
                                                  input logic [SCOUNT_W-1:0] step);
    logic [SLOT_IW:0] sum;
    sum = {1'b0, index} + (SLOT_IW + 1)'(step);
    if (sum >= (SLOT_IW + 1)'(SLOT_RING)) begin
      sum = sum - (SLOT_IW + 1)'(SLOT_RING);
    end
    return sum[SLOT_IW-1:0];
  endfunction

  logic [SLOT_RING-1:0][SLOT_W-1:0] slot_ring_q;
  logic [  SLOT_IW-1:0]             slot_head_q;
  logic [ SCOUNT_W-1:0]             slot_count_q;
  logic [ BANK_NUM-1:0][SLOT_W-1:0] slot_column;

  always_comb begin
    for (int j = 0; j < BANK_NUM; j++) begin
      logic [SLOT_IW-1:0] index;
      index = (slot_head_q & ~SLOT_IW'(BANK_NUM - 1)) | SLOT_IW'(j);
      if (BANK_W'(j) < slot_head_q[BANK_W-1:0]) begin
        index = ring_add(index, SCOUNT_W'(BANK_NUM));
      end
      slot_column[j] = slot_ring_q[index];
    end
    for (int r = 0; r < BANK_NUM; r++) begin
      rid_tag_free_slot[r] = slot_column[slot_head_q[BANK_W-1:0]+BANK_W'(r)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOT_RING; i++) begin
        slot_ring_q[i] <= SLOT_W'(i);
      end
      slot_head_q  <= '0;
      slot_count_q <= SCOUNT_W'(SLOT_NUM);
    end else begin
      slot_head_q  <= ring_add(slot_head_q, SCOUNT_W'(alloc_count));
      slot_count_q <= slot_count_q - SCOUNT_W'(alloc_count) + SCOUNT_W'(data_rid_slot_free);
      if (data_rid_slot_free) begin
        slot_ring_q[ring_add(slot_head_q, slot_count_q)] <= data_rid_slot_free_id;
      end
    end
  end

  assign rid_tag_slot_count = slot_count_q;

  // ---------------------------------------------------------------------------
  // Read ID and slot state
  // ---------------------------------------------------------------------------
  logic [READ_ID_NUM-1:0][  SLOT_W-1:0] rid_slot_q;
  logic [READ_ID_NUM-1:0]               rid_error_q;
  logic [   SLOT_NUM-1:0][BUFNUM_W-1:0] slot_num_q;
  logic [   SLOT_NUM-1:0]               slot_complete_q;
  logic [   SLOT_NUM-1:0]               slot_error_q;
  logic                                 fill_error_q;
  logic [  READ_ID_W-1:0]               beat_rid;
  logic [     SLOT_W-1:0]               beat_slot;
  logic                                 beat_last;
  logic                                 beat_error;

  // The second beat of a burst carries RLAST and ends the fill. A free read
  // ID has its error flag clear from its last beat, and a free slot its
  // complete and error flags clear from its release, so allocation leaves them.
  assign beat_rid       = axi_cache_beat.rid;
  assign beat_slot      = rid_slot_q[beat_rid];
  assign beat_last      = axi_cache_beat.beat;
  assign beat_error     = rid_error_q[beat_rid] || axi_cache_beat.error;
  assign rid_release    = axi_cache_beat_valid && beat_last;
  assign rid_release_id = beat_rid;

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
      if (rid_release) begin
        slot_complete_q[beat_slot] <= 1'b1;
        slot_error_q[beat_slot]    <= beat_error;
      end
      if (data_rid_slot_free) begin
        slot_complete_q[data_rid_slot_free_id] <= 1'b0;
        slot_error_q[data_rid_slot_free_id]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      if (tag_rid_alloc[b]) begin
        rid_slot_q[alloc_rid[b]]               <= tag_rid_alloc_info[b].slot;
        slot_num_q[tag_rid_alloc_info[b].slot] <= tag_rid_alloc_info[b].num;
      end
    end
  end

  // A number stays in use while a slot allocated under it is held, because
  // its fill address and its line write still follow. Held slots are counted
  // per number.
  logic [BUFNUM_NUM-1:0][SCOUNT_W-1:0] num_slots_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      num_slots_q <= '0;
    end else begin
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        logic [SCOUNT_W-1:0] count;
        count = num_slots_q[n];
        for (int b = 0; b < BANK_NUM; b++) begin
          count = count + SCOUNT_W'(tag_rid_alloc[b] && (tag_rid_alloc_info[b].num == BUFNUM_W'(n)));
        end
        if (data_rid_slot_free && (slot_num_q[data_rid_slot_free_id] == BUFNUM_W'(n))) begin
          count = count - 1'b1;
        end
        num_slots_q[n] <= count;
      end
    end
  end

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      rid_tag_num_held[n] = num_slots_q[n] != '0;
    end
  end

  assign rid_data_slot_complete = slot_complete_q;
  assign rid_data_slot_error    = slot_error_q;
  assign cache_regs_fill_error  = fill_error_q;

  // Every beat has its slot, so it is written without any condition
  assign rid_fill_we    = axi_cache_beat_valid;
  assign rid_fill_half  = axi_cache_beat.beat;
  assign rid_fill_slot  = beat_slot;
  assign rid_fill_wdata = axi_cache_beat.data;

  // ---------------------------------------------------------------------------
  // Fill request order
  // ---------------------------------------------------------------------------
  logic  [READ_ID_NUM-1:0][READ_ID_W-1:0] issue_rid_q;
  tile_t [READ_ID_NUM-1:0]                issue_tile_q;
  logic  [READ_ID_NUM-1:0][ BUFNUM_W-1:0] issue_num_q;
  logic  [  READ_ID_W-1:0]                issue_head_q;
  logic  [   RCOUNT_W-1:0]                issue_count_q;
  logic  [  READ_ID_W-1:0]                issue_tail;
  logic                                   issue_pop;
  logic                                   pipe_advance;

  assign issue_tail = issue_head_q + issue_count_q[READ_ID_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_head_q  <= '0;
      issue_count_q <= '0;
    end else begin
      issue_head_q  <= issue_head_q + READ_ID_W'(issue_pop);
      issue_count_q <= issue_count_q + RCOUNT_W'(alloc_count) - RCOUNT_W'(issue_pop);
    end
  end

  // The allocations of a cycle take consecutive positions from the tail, so
  // each column of four is written by one allocation at most.
  typedef struct packed {
    logic [READ_ID_W-1:0] rid;
    tile_t                tile;
    logic [BUFNUM_W-1:0]  num;
  } issue_t;

  issue_t [BANK_NUM-1:0]                issue_lane;
  logic   [BANK_NUM-1:0]                issue_we;
  logic   [BANK_NUM-1:0][READ_ID_W-1:0] issue_index;
  issue_t [BANK_NUM-1:0]                issue_wr;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      issue_lane[b].rid  = alloc_rid[b];
      issue_lane[b].tile = tag_rid_alloc_info[b].tile;
      issue_lane[b].num  = tag_rid_alloc_info[b].num;
    end
    for (int j = 0; j < BANK_NUM; j++) begin
      issue_index[j] = column_index(issue_tail, BANK_W'(j));
    end
  end

  vgm_cache_column_write #(
      .entry_t(issue_t)
  ) u_issue_write (
      .lane_valid  (tag_rid_alloc),
      .lane_rank   (alloc_rank),
      .lane_entry  (issue_lane),
      .write_column(issue_tail[BANK_W-1:0]),
      .column_we   (issue_we),
      .column_entry(issue_wr)
  );

  always_ff @(posedge clk) begin
    for (int j = 0; j < BANK_NUM; j++) begin
      if (issue_we[j]) begin
        issue_rid_q[issue_index[j]]  <= issue_wr[j].rid;
        issue_tile_q[issue_index[j]] <= issue_wr[j].tile;
        issue_num_q[issue_index[j]]  <= issue_wr[j].num;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill address pipeline
  // ---------------------------------------------------------------------------
  // Tile row times pitch is registered before the add to stay inside the
  // cycle at the slow corner.
  logic                           addr_valid_q;
  logic      [     READ_ID_W-1:0] addr_rid_q;
  tile_t                          addr_tile_q;
  logic      [      BUFNUM_W-1:0] addr_num_q;
  logic                           prod_valid_q;
  logic      [     READ_ID_W-1:0] prod_rid_q;
  logic      [TILE_W+PITCH_W-1:0] prod_q;
  logic      [        TILE_W-1:0] prod_tx_q;
  logic      [   LINE_ADDR_W-1:0] prod_base_q;
  logic                           fill_valid_q;
  fill_req_t                      fill_q;

  assign pipe_advance = !fill_valid_q || axi_cache_fill_ready;
  assign issue_pop    = pipe_advance && (issue_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_q <= 1'b0;
      prod_valid_q <= 1'b0;
      fill_valid_q <= 1'b0;
    end else if (pipe_advance) begin
      addr_valid_q <= issue_pop;
      prod_valid_q <= addr_valid_q;
      fill_valid_q <= prod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      addr_rid_q       <= issue_rid_q[issue_head_q];
      addr_tile_q      <= issue_tile_q[issue_head_q];
      addr_num_q       <= issue_num_q[issue_head_q];
      prod_rid_q       <= addr_rid_q;
      prod_q           <= addr_tile_q.ty * window_rid_num_pitch[addr_num_q];
      prod_tx_q        <= addr_tile_q.tx;
      prod_base_q      <= window_rid_num_base[addr_num_q];
      fill_q.rid       <= prod_rid_q;
      fill_q.line_addr <= prod_base_q + LINE_ADDR_W'(prod_q) + LINE_ADDR_W'(prod_tx_q);
    end
  end

  assign cache_axi_fill_valid = fill_valid_q;
  assign cache_axi_fill       = fill_q;

endmodule
