// =============================================================================
// vgm_cache_rid_twin.sv : random tag, read and data stages for vgm_cache_rid
// =============================================================================
module vgm_cache_rid_twin
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic       [  RCOUNT_W-1:0]                  rid_count;
  logic       [  SCOUNT_W-1:0]                  slot_count;
  logic       [  RCOUNT_W-1:0]                  flip_rid_count;
  logic       [  SCOUNT_W-1:0]                  flip_slot_count;
  logic       [  BANK_NUM-1:0][     SLOT_W-1:0] free_slot;
  logic       [  BANK_NUM-1:0]                  alloc;
  alloc_t     [  BANK_NUM-1:0]                  alloc_info;
  logic                                         fill_valid;
  logic                                         fill_ready;
  fill_req_t                                    fill;
  logic                                         beat_valid;
  fill_beat_t                                   beat;
  logic       [  SLOT_NUM-1:0]                  slot_complete;
  logic                                         slot_free;
  logic       [    SLOT_W-1:0]                  slot_free_id;
  logic       [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] num_base;
  logic       [BUFNUM_NUM-1:0][    PITCH_W-1:0] num_pitch;
  logic       [          63:0]                  dice_q;

  vgm_cache_rid dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rid_tag_rid_count     (rid_count),
    .rid_tag_slot_count    (slot_count),
    .rid_tag_flip_rid_count (flip_rid_count),
    .rid_tag_flip_slot_count(flip_slot_count),
    .rid_tag_free_slot     (free_slot),
    .rid_tag_num_held      (),
    .tag_rid_alloc         (alloc),
    .tag_rid_alloc_info    (alloc_info),
    .window_rid_num_base   (num_base),
    .window_rid_num_pitch  (num_pitch),
    .cache_axi_fill_valid  (fill_valid),
    .axi_cache_fill_ready  (fill_ready),
    .cache_axi_fill        (fill),
    .axi_cache_beat_valid  (beat_valid),
    .axi_cache_beat        (beat),
    .cache_regs_fill_error (),
    .rid_fill_we           (),
    .rid_fill_half         (),
    .rid_fill_slot         (),
    .rid_fill_wdata        (),
    .rid_data_slot_complete(slot_complete),
    .rid_data_slot_error   (),
    .data_rid_slot_free    (slot_free),
    .data_rid_slot_free_id (slot_free_id)
  );

  always_ff @(posedge clk) dice_q <= {$urandom, $urandom};

  always_comb begin
    for (int n = 0; n < BUFNUM_NUM; n++) begin
      num_base[n]  = LINE_ADDR_W'(n * 4096);
      num_pitch[n] = PITCH_W'(n + 3);
    end
  end

  // ---------------------------------------------------------------------------
  // Tag stage
  // ---------------------------------------------------------------------------
  // Each bank asks for a fill slot one cycle in two, and the asks are granted
  // in bank order while both free counts last, each taking the next offered
  // slot. About one ask in four is a flip probe's, granted while the flip
  // limits allow.
  logic [2:0] alloc_num;
  logic [2:0] flip_num;

  always_comb begin
    alloc_num = '0;
    flip_num  = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      logic flip;
      flip = (dice_q[50+2*b+:2] == 2'b00) &&
             (int'(flip_rid_count) + int'(flip_num) < FLIP_RID_MAX) &&
             (int'(flip_slot_count) + int'(flip_num) < FLIP_SLOT_MAX);
      alloc[b] = rst_n && dice_q[b] && (RCOUNT_W'(alloc_num) < rid_count) &&
                 (SCOUNT_W'(alloc_num) < slot_count);
      alloc_info[b] = '0;
      alloc_info[b].tile = tile_t'(dice_q[63:32] >> b);
      alloc_info[b].num = BUFNUM_W'(dice_q[8+2*b+:2]);
      alloc_info[b].slot = free_slot[alloc_num[1:0]];
      alloc_info[b].probe = dice_q[16+b];
      alloc_info[b].flip = flip;
      alloc_num = alloc_num + 3'(alloc[b]);
      flip_num = flip_num + 3'(alloc[b] && flip);
    end
  end

  // ---------------------------------------------------------------------------
  // Record per read ID and slot
  // ---------------------------------------------------------------------------
  logic [READ_ID_NUM-1:0] rid_live_q;
  logic [READ_ID_NUM-1:0] rid_issued_q;
  logic [READ_ID_NUM-1:0] rid_first_q;
  logic [   SLOT_NUM-1:0] slot_live_q;
  logic [  READ_ID_W-1:0] beat_rid;
  logic [     SLOT_W-1:0] free_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rid_live_q   <= '0;
      rid_issued_q <= '0;
      rid_first_q  <= '0;
      slot_live_q  <= '0;
    end else begin
      if (fill_valid && fill_ready) rid_issued_q[fill.rid] <= 1'b1;
      if (beat_valid) begin
        if (beat.beat) begin
          rid_live_q[beat.rid] <= 1'b0;
        end else begin
          rid_first_q[beat.rid] <= 1'b1;
        end
      end
      if (slot_free) slot_live_q[slot_free_id] <= 1'b0;
      for (int b = 0; b < BANK_NUM; b++) begin
        if (alloc[b]) begin
          rid_live_q[dut.alloc_rid[b]] <= 1'b1;
          rid_issued_q[dut.alloc_rid[b]] <= 1'b0;
          rid_first_q[dut.alloc_rid[b]] <= 1'b0;
          slot_live_q[alloc_info[b].slot] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read master
  // ---------------------------------------------------------------------------
  // Requests are taken three cycles in four. Beats come for any requested
  // read ID in any order, low beat first, at most one per cycle.
  logic beat_found;

  assign fill_ready = dice_q[20] || dice_q[21];

  always_comb begin
    beat_found = 1'b0;
    beat_rid   = '0;
    for (int i = 0; i < READ_ID_NUM; i++) begin
      logic [READ_ID_W-1:0] id;
      id = READ_ID_W'(dice_q[31:24]) + READ_ID_W'(i);
      if (!beat_found && rid_live_q[id] && rid_issued_q[id]) begin
        beat_found = 1'b1;
        beat_rid   = id;
      end
    end
    beat_valid = rst_n && beat_found && (dice_q[22] || dice_q[23]);
    beat.rid   = beat_rid;
    beat.beat  = rid_first_q[beat_rid];
    beat.error = 1'b0;
    beat.data  = {4{dice_q}};
  end

  // ---------------------------------------------------------------------------
  // Data stage
  // ---------------------------------------------------------------------------
  // A held slot is freed some cycles after it shows complete.
  logic free_found;

  always_comb begin
    free_found = 1'b0;
    free_id    = '0;
    for (int i = 0; i < SLOT_NUM; i++) begin
      int unsigned s;
      s = (int'(dice_q[47:40]) + i) % SLOT_NUM;
      if (!free_found && slot_live_q[s] && slot_complete[s]) begin
        free_found = 1'b1;
        free_id    = SLOT_W'(s);
      end
    end
    slot_free    = rst_n && free_found && dice_q[48];
    slot_free_id = free_id;
  end

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------
  int unsigned alloc_count;
  int unsigned flip_count;
  int unsigned fill_count;
  int unsigned free_count;
  int unsigned empty_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count <= 0;
      flip_count  <= 0;
      fill_count  <= 0;
      free_count  <= 0;
      empty_count <= 0;
    end else begin
      alloc_count <= alloc_count + $countones(alloc);
      flip_count  <= flip_count + 32'(flip_num);
      fill_count  <= fill_count + 32'(beat_valid && beat.beat);
      free_count  <= free_count + 32'(slot_free);
      empty_count <= empty_count + 32'((rid_count == '0) || (slot_count == '0));
    end
  end

  final
    $display(
        "twin: %0d allocations (%0d flip), %0d fills, %0d slots freed, %0d cycles with a list empty",
        alloc_count,
        flip_count,
        fill_count,
        free_count,
        empty_count
    );

endmodule
