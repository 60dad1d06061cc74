// =============================================================================
// vgm_cache_mshr.sv : MSHR pool, fill requests and beat tracking
// =============================================================================
module vgm_cache_mshr
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // allocation
    output logic       [  MCOUNT_W-1:0]                  mshr_tag_free_count,
    output logic       [  BANK_NUM-1:0][     MSHR_W-1:0] mshr_tag_free_id,
    input  logic       [  BANK_NUM-1:0]                  tag_mshr_alloc,
    input  logic       [  BANK_NUM-1:0][     MSHR_W-1:0] tag_mshr_alloc_id,
    input  mshr_info_t [  BANK_NUM-1:0]                  tag_mshr_alloc_info,
    // buffer descriptors
    input  logic       [BUFNUM_NUM-1:0][LINE_ADDR_W-1:0] window_mshr_num_base,
    input  logic       [BUFNUM_NUM-1:0][    PITCH_W-1:0] window_mshr_num_pitch,
    // fill requests
    output logic                                         cache_axi_fill_valid,
    input  logic                                         axi_cache_fill_ready,
    output fill_req_t                                    cache_axi_fill,
    // fill beats
    input  logic                                         axi_cache_beat_valid,
    input  fill_beat_t                                   axi_cache_beat,
    output logic                                         cache_regs_fill_error,
    output logic                                         mshr_fill_we,
    output logic                                         mshr_fill_half,
    output logic       [    MSHR_W-1:0]                  mshr_fill_addr,
    output logic       [ BEAT_BITS-1:0]                  mshr_fill_wdata,
    // completed fills and release
    output logic       [  MSHR_NUM-1:0]                  mshr_data_complete,
    output mshr_info_t [  MSHR_NUM-1:0]                  mshr_data_info,
    output logic       [  MSHR_NUM-1:0]                  mshr_data_error,
    output logic       [BUFNUM_NUM-1:0]                  mshr_window_num_busy,
    input  logic                                         data_mshr_free,
    input  logic       [    MSHR_W-1:0]                  data_mshr_free_id
);

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  logic [MSHR_NUM-1:0][MSHR_W-1:0] free_ring_q;
  logic [  MSHR_W-1:0]             free_head_q;
  logic [MCOUNT_W-1:0]             free_count_q;
  logic [         2:0]             alloc_count;

  always_comb begin
    alloc_count = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      alloc_count = alloc_count + 3'(tag_mshr_alloc[b]);
      mshr_tag_free_id[b] = free_ring_q[free_head_q+MSHR_W'(b)];
    end
  end

  assign mshr_tag_free_count = free_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHR_NUM; m++) begin
        free_ring_q[m] <= MSHR_W'(m);
      end
      free_head_q  <= '0;
      free_count_q <= MCOUNT_W'(MSHR_NUM);
    end else begin
      free_head_q  <= free_head_q + MSHR_W'(alloc_count);
      free_count_q <= free_count_q - MCOUNT_W'(alloc_count) + MCOUNT_W'(data_mshr_free);
      if (data_mshr_free) begin
        free_ring_q[free_head_q+free_count_q[MSHR_W-1:0]] <= data_mshr_free_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR state
  // ---------------------------------------------------------------------------
  logic       [MSHR_NUM-1:0]      mshr_busy_q;
  logic       [MSHR_NUM-1:0][1:0] mshr_beats_q;
  logic       [MSHR_NUM-1:0]      mshr_error_q;
  mshr_info_t [MSHR_NUM-1:0]      mshr_info_q;
  logic                           fill_error_q;
  logic       [  MSHR_W-1:0]      beat_mshr;
  logic                           beat_half;
  logic                           beat_completes;

  assign beat_mshr      = axi_cache_beat.mshr;
  assign beat_half      = axi_cache_beat.beat;
  assign beat_completes = axi_cache_beat_valid && mshr_beats_q[beat_mshr][~beat_half];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_busy_q  <= '0;
      mshr_beats_q <= '0;
      mshr_error_q <= '0;
      fill_error_q <= 1'b0;
    end else begin
      fill_error_q <= beat_completes && (mshr_error_q[beat_mshr] || axi_cache_beat.error);
      if (axi_cache_beat_valid) begin
        mshr_beats_q[beat_mshr][beat_half] <= 1'b1;
        if (axi_cache_beat.error) begin
          mshr_error_q[beat_mshr] <= 1'b1;
        end
      end
      if (data_mshr_free) begin
        mshr_busy_q[data_mshr_free_id]  <= 1'b0;
        mshr_beats_q[data_mshr_free_id] <= '0;
      end
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_mshr_alloc[b]) begin
          mshr_busy_q[tag_mshr_alloc_id[b]]  <= 1'b1;
          mshr_beats_q[tag_mshr_alloc_id[b]] <= '0;
          mshr_error_q[tag_mshr_alloc_id[b]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      if (tag_mshr_alloc[b]) begin
        mshr_info_q[tag_mshr_alloc_id[b]] <= tag_mshr_alloc_info[b];
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MSHR_NUM; m++) begin
      mshr_data_complete[m] = mshr_busy_q[m] && (mshr_beats_q[m] == 2'b11);
    end
  end

  assign mshr_data_info  = mshr_info_q;
  assign mshr_data_error = mshr_error_q;

  // A buffer number stays in use while a fill for it is outstanding, because
  // the fill address is formed from the number's base when the fill issues.
  always_comb begin
    mshr_window_num_busy = '0;
    for (int m = 0; m < MSHR_NUM; m++) begin
      if (mshr_busy_q[m]) begin
        mshr_window_num_busy[mshr_info_q[m].num] = 1'b1;
      end
    end
  end
  assign cache_regs_fill_error = fill_error_q;

  // Every beat has its slot, so it is written without any condition
  assign mshr_fill_we          = axi_cache_beat_valid;
  assign mshr_fill_half        = beat_half;
  assign mshr_fill_addr        = beat_mshr;
  assign mshr_fill_wdata       = axi_cache_beat.data;

  // ---------------------------------------------------------------------------
  // Fill request order
  // ---------------------------------------------------------------------------
  logic [MSHR_NUM-1:0][MSHR_W-1:0] issue_ring_q;
  logic [  MSHR_W-1:0]             issue_head_q;
  logic [MCOUNT_W-1:0]             issue_count_q;
  logic                            issue_pop;
  logic                            pipe_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_head_q  <= '0;
      issue_count_q <= '0;
    end else begin
      issue_head_q  <= issue_head_q + MSHR_W'(issue_pop);
      issue_count_q <= issue_count_q + MCOUNT_W'(alloc_count) - MCOUNT_W'(issue_pop);
    end
  end

  always_ff @(posedge clk) begin
    logic [MSHR_W-1:0] slot;
    slot = issue_head_q + issue_count_q[MSHR_W-1:0];
    for (int b = 0; b < BANK_NUM; b++) begin
      if (tag_mshr_alloc[b]) begin
        issue_ring_q[slot] <= tag_mshr_alloc_id[b];
        slot = slot + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill address pipeline
  // ---------------------------------------------------------------------------
  // Tile row times pitch is registered before the add to stay inside the
  // cycle at the slow corner.
  logic                           addr_valid_q;
  logic      [        MSHR_W-1:0] addr_mshr_q;
  tile_t                          addr_tile_q;
  logic      [      BUFNUM_W-1:0] addr_num_q;
  logic                           prod_valid_q;
  logic      [        MSHR_W-1:0] prod_mshr_q;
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
      addr_mshr_q      <= issue_ring_q[issue_head_q];
      addr_tile_q      <= mshr_info_q[issue_ring_q[issue_head_q]].tile;
      addr_num_q       <= mshr_info_q[issue_ring_q[issue_head_q]].num;
      prod_mshr_q      <= addr_mshr_q;
      prod_q           <= addr_tile_q.ty * window_mshr_num_pitch[addr_num_q];
      prod_tx_q        <= addr_tile_q.tx;
      prod_base_q      <= window_mshr_num_base[addr_num_q];
      fill_q.mshr      <= prod_mshr_q;
      fill_q.line_addr <= prod_base_q + LINE_ADDR_W'(prod_q) + LINE_ADDR_W'(prod_tx_q);
    end
  end

  assign cache_axi_fill_valid = fill_valid_q;
  assign cache_axi_fill       = fill_q;

endmodule
