// =============================================================================
// vgm_cache_data.sv : channel arrays, fill moves and window output
// =============================================================================
module vgm_cache_data
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // queue head
    input  logic                                                      queue_data_valid,
    output logic                                                      data_queue_pop,
    input  queue_entry_t                                              queue_data_entry,
    // line state
    output logic          [NUM_CHANNELS-1:0][BANK_NUM-1:0][SET_W-1:0] data_tag_query_set,
    output logic          [NUM_CHANNELS-1:0][BANK_NUM-1:0][WAY_W-1:0] data_tag_query_way,
    input  logic          [NUM_CHANNELS-1:0][BANK_NUM-1:0]            tag_data_query_busy,
    output logic                                                      data_tag_filled,
    output logic          [      BANK_W-1:0]                          data_tag_filled_bank,
    output logic          [       SET_W-1:0]                          data_tag_filled_set,
    output logic          [       WAY_W-1:0]                          data_tag_filled_way,
    // completed fills
    input  logic          [    MSHR_NUM-1:0]                          mshr_data_complete,
    input  mshr_info_t    [    MSHR_NUM-1:0]                          mshr_data_info,
    input  logic          [    MSHR_NUM-1:0]                          mshr_data_error,
    output logic                                                      data_mshr_free,
    output logic          [      MSHR_W-1:0]                          data_mshr_free_id,
    output logic                                                      data_fill_re,
    output logic          [      MSHR_W-1:0]                          data_fill_raddr,
    input  logic          [   LINE_BITS-1:0]                          fill_data_rdata,
    // windows to the filter
    output logic                                                      cache_filter_valid,
    input  logic                                                      filter_cache_ready,
    output cache_window_t                                             cache_filter_window,
    output logic          [             1:0]                          cache_regs_poisoned_pixels,
    output logic                                                      data_prefetch_pair_valid,
    output pair_tag_t                                                 data_prefetch_pair_tag
);

  // ---------------------------------------------------------------------------
  // Move register
  // ---------------------------------------------------------------------------
  // A completed fill is read from the fill buffer into the move register and
  // written into each channel array in the first cycle the data stage leaves
  // that array alone. The fill buffer output is not copied, because no new
  // line is read until the held one has reached all three arrays.
  logic                          mr_valid_q;
  logic       [      MSHR_W-1:0] mr_mshr_q;
  logic       [      BANK_W-1:0] mr_bank_q;
  logic       [       SET_W-1:0] mr_set_q;
  logic       [       WAY_W-1:0] mr_way_q;
  logic                          mr_error_q;
  logic       [NUM_CHANNELS-1:0] mr_pending_q;
  logic       [NUM_CHANNELS-1:0] mr_write;
  logic                          mr_done;
  logic                          mr_free_next;
  chan_line_t [NUM_CHANNELS-1:0] mr_line;

  function automatic chan_line_t channel_slice(input logic [LINE_BITS-1:0] line,
                                               input int unsigned channel, input logic poison);
    chan_line_t result;
    result.poison = poison;
    for (int k = 0; k < WIN_TEXELS; k++) begin
      result.texel[k] = line[k*TEXEL_W+channel*COMP_W+:COMP_W];
    end
    return result;
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      mr_line[c] = channel_slice(fill_data_rdata, c, mr_error_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Head readiness
  // ---------------------------------------------------------------------------
  queue_entry_t                                  head;
  logic         [NUM_CHANNELS-1:0][BANK_NUM-1:0] forward;
  logic         [NUM_CHANNELS-1:0][BANK_NUM-1:0] line_ready;
  logic         [NUM_CHANNELS-1:0][BANK_NUM-1:0] array_read;
  logic                                          head_pop;
  logic                                          credit;
  logic         [             1:0]               out_count;
  logic                                          out_pop;
  logic                                          d1_valid_q;

  assign head = queue_data_entry;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        data_tag_query_set[c][b] = head.line[c][b].set;
        data_tag_query_way[c][b] = head.line[c][b].way;
        forward[c][b]    = mr_valid_q && tag_data_query_busy[c][b] && (mr_bank_q == BANK_W'(b)) &&
                           (mr_set_q == head.line[c][b].set) && (mr_way_q == head.line[c][b].way);
        line_ready[c][b] = !head.need[c][b] || !tag_data_query_busy[c][b] || forward[c][b];
      end
    end
  end

  // The output holds two windows, one of which may still be in the array read
  assign credit         = ({1'b0, out_count} + 3'(d1_valid_q)) <= (3'd1 + 3'(out_pop));
  assign head_pop       = queue_data_valid && (line_ready == '1) && credit;
  assign data_queue_pop = head_pop;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < BANK_NUM; b++) begin
        array_read[c][b] = head_pop && head.need[c][b] && !forward[c][b];
      end
    end
  end

  // Each channel of the held fill goes into its array when no read uses it
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      mr_write[c] = mr_valid_q && mr_pending_q[c] && !array_read[c][mr_bank_q];
    end
  end

  assign mr_done              = mr_valid_q && ((mr_pending_q & ~mr_write) == '0);
  assign mr_free_next         = !mr_valid_q || mr_done;

  assign data_tag_filled      = mr_done;
  assign data_tag_filled_bank = mr_bank_q;
  assign data_tag_filled_set  = mr_set_q;
  assign data_tag_filled_way  = mr_way_q;
  assign data_mshr_free       = mr_done;
  assign data_mshr_free_id    = mr_mshr_q;

  // ---------------------------------------------------------------------------
  // Move choice
  // ---------------------------------------------------------------------------
  // A fill the head is waiting for goes first, else the lowest completed MSHR
  logic              head_wait;
  logic [MSHR_W-1:0] head_wait_mshr;
  logic              any_complete;
  logic [MSHR_W-1:0] first_complete;
  logic              move_issue;
  logic [MSHR_W-1:0] move_mshr;

  always_comb begin
    head_wait      = 1'b0;
    head_wait_mshr = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      for (int b = BANK_NUM - 1; b >= 0; b--) begin
        if (queue_data_valid && head.need[c][b] && tag_data_query_busy[c][b] && !forward[c][b] &&
            mshr_data_complete[head.line[c][b].mshr]) begin
          head_wait      = 1'b1;
          head_wait_mshr = head.line[c][b].mshr;
        end
      end
    end

    any_complete   = 1'b0;
    first_complete = '0;
    for (int m = MSHR_NUM - 1; m >= 0; m--) begin
      if (mshr_data_complete[m] && !(mr_valid_q && (mr_mshr_q == MSHR_W'(m)))) begin
        any_complete   = 1'b1;
        first_complete = MSHR_W'(m);
      end
    end

    move_issue = mr_free_next && (head_wait || any_complete);
    move_mshr  = head_wait ? head_wait_mshr : first_complete;
  end

  assign data_fill_re    = move_issue;
  assign data_fill_raddr = move_mshr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr_valid_q   <= 1'b0;
      mr_pending_q <= '0;
    end else if (move_issue) begin
      mr_valid_q   <= 1'b1;
      mr_pending_q <= '1;
    end else begin
      if (mr_done) begin
        mr_valid_q <= 1'b0;
      end
      mr_pending_q <= mr_pending_q & ~mr_write;
    end
  end

  always_ff @(posedge clk) begin
    if (move_issue) begin
      mr_mshr_q  <= move_mshr;
      mr_bank_q  <= mshr_data_info[move_mshr].bank;
      mr_set_q   <= mshr_data_info[move_mshr].set;
      mr_way_q   <= mshr_data_info[move_mshr].way;
      mr_error_q <= mshr_data_error[move_mshr];
    end
  end

  // ---------------------------------------------------------------------------
  // Channel arrays, one per channel and bank
  // ---------------------------------------------------------------------------
  chan_line_t [NUM_CHANNELS-1:0][BANK_NUM-1:0] array_rdata;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
      logic               write_here;
      logic [DATA_AW-1:0] read_addr;
      assign write_here = mr_write[c] && (mr_bank_q == BANK_W'(b));
      assign read_addr  = {head.line[c][b].set, head.line[c][b].way};

      vgm_ram_1p #(
          .DEPTH(DATA_LINES),
          .WIDTH($bits(chan_line_t))
      ) u_chan_ram (
          .clk      (clk),
          .ram_en   (array_read[c][b] || write_here),
          .ram_we   (write_here),
          .ram_addr (write_here ? {mr_set_q, mr_way_q} : read_addr),
          .ram_wdata(mr_line[c]),
          .ram_rdata(array_rdata[c][b])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  win_meta_t                                   d1_meta_q;
  logic       [NUM_CHANNELS-1:0][BANK_NUM-1:0] d1_need_q;
  logic       [NUM_CHANNELS-1:0][BANK_NUM-1:0] d1_forward_q;
  chan_line_t [NUM_CHANNELS-1:0]               forward_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      d1_meta_q    <= head.meta;
      d1_need_q    <= head.need;
      d1_forward_q <= forward & head.need;
      if ((forward & head.need) != '0) begin
        forward_line_q <= mr_line;
      end
    end
  end

  cache_window_t                              d1_window;
  logic          [NUM_CHANNELS-1:0][1:0][1:0] tile_poison;

  always_comb begin
    d1_window.tag          = d1_meta_q.tag;
    d1_window.last         = d1_meta_q.last;
    d1_window.chan_valid   = d1_meta_q.chan_valid;
    d1_window.border_color = d1_meta_q.border_color;
    d1_window.sel          = d1_meta_q.sel;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int j = 0; j < 2; j++) begin
        for (int i = 0; i < 2; i++) begin
          logic       [BANK_W-1:0] bank;
          chan_line_t              line;
          bank = {d1_meta_q.origin_y0[c] ^ j[0], d1_meta_q.origin_x0[c] ^ i[0]};
          line = d1_forward_q[c][bank] ? forward_line_q[c] : array_rdata[c][bank];
          if (d1_need_q[c][bank]) begin
            d1_window.window[c][j][i] = line.texel;
            tile_poison[c][j][i]      = line.poison;
          end else begin
            d1_window.window[c][j][i] = '0;
            tile_poison[c][j][i]      = 1'b0;
          end
        end
      end
    end

    // A footprint is poisoned when a texel it reads from the cache is
    for (int f = 0; f < FOOTPRINTS; f++) begin
      int unsigned c;
      c = f % NUM_CHANNELS;
      d1_window.poison[f] = 1'b0;
      for (int t = 0; t < 4; t++) begin
        logic tile_x;
        logic tile_y;
        tile_x = t[0] ? d1_meta_q.sel[f].x1[2] : d1_meta_q.sel[f].x0[2];
        tile_y = t[1] ? d1_meta_q.sel[f].y1[2] : d1_meta_q.sel[f].y0[2];
        if (d1_meta_q.sel[f].serve && d1_meta_q.chan_valid[f] && !d1_meta_q.sel[f].outside[t] &&
            tile_poison[c][tile_y][tile_x]) begin
          d1_window.poison[f] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  logic [1:0] fifo_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic       out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgm_fifo #(
      .WIDTH($bits(cache_window_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(d1_valid_q),
      .push_ready(out_push_ready),
      .push_data (d1_window),
      .pop_valid (cache_filter_valid),
      .pop_ready (filter_cache_ready),
      .pop_data  (cache_filter_window),
      .fifo_count(fifo_count)
  );

  assign out_count = fifo_count;
  assign out_pop   = cache_filter_valid && filter_cache_ready;

  // ---------------------------------------------------------------------------
  // Poisoned pixels of each pair, reported after its last window
  // ---------------------------------------------------------------------------
  logic [1:0] poison_acc_q;
  logic [1:0] poisoned_q;
  logic [1:0] out_poisoned;
  logic [1:0] pair_poisoned;
  logic [1:0] pair_poisoned_count;

  assign out_poisoned        = {|cache_filter_window.poison[5:3], |cache_filter_window.poison[2:0]};
  assign pair_poisoned       = poison_acc_q | out_poisoned;
  assign pair_poisoned_count = {pair_poisoned[1] & pair_poisoned[0], pair_poisoned[1] ^ pair_poisoned[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_acc_q <= '0;
      poisoned_q   <= '0;
    end else begin
      poisoned_q <= '0;
      if (out_pop) begin
        if (cache_filter_window.last) begin
          poison_acc_q <= '0;
          poisoned_q   <= pair_poisoned_count;
        end else begin
          poison_acc_q <= poison_acc_q | out_poisoned;
        end
      end
    end
  end

  assign cache_regs_poisoned_pixels = poisoned_q;
  assign data_prefetch_pair_valid   = out_pop;
  assign data_prefetch_pair_tag     = cache_filter_window.tag;

endmodule
