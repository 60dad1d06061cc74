// =============================================================================
// vgm_cache_data.sv : data banks, fill moves and window output
// =============================================================================
module vgm_cache_data
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // queue head
    input  logic                                     queue_data_valid,
    output logic                                     data_queue_pop,
    input  queue_entry_t                             queue_data_entry,
    // line state
    output logic          [ BANK_NUM-1:0][SET_W-1:0] data_tag_query_set,
    output logic          [ BANK_NUM-1:0][WAY_W-1:0] data_tag_query_way,
    input  logic          [ BANK_NUM-1:0]            tag_data_query_busy,
    output logic                                     data_tag_filled,
    output logic          [   BANK_W-1:0]            data_tag_filled_bank,
    output logic          [    SET_W-1:0]            data_tag_filled_set,
    output logic          [    WAY_W-1:0]            data_tag_filled_way,
    // completed fills
    input  logic          [ MSHR_NUM-1:0]            mshr_data_complete,
    input  mshr_info_t    [ MSHR_NUM-1:0]            mshr_data_info,
    output logic                                     data_mshr_free,
    output logic          [   MSHR_W-1:0]            data_mshr_free_id,
    output logic                                     data_fill_re,
    output logic          [   MSHR_W-1:0]            data_fill_raddr,
    input  logic          [LINE_BITS-1:0]            fill_data_rdata,
    // windows to the filter
    output logic                                     cache_filter_valid,
    input  logic                                     filter_cache_ready,
    output cache_window_t                            cache_filter_window
);

  // ---------------------------------------------------------------------------
  // Move register
  // ---------------------------------------------------------------------------
  // A completed fill is read from the fill buffer into the move register and
  // written into its bank in the first cycle the data stage leaves that macro
  // row alone. The fill buffer output is not copied, because no new line is
  // read until the held one has been written.
  logic                        mr_valid_q;
  logic         [  MSHR_W-1:0] mr_mshr_q;
  logic         [  BANK_W-1:0] mr_bank_q;
  logic         [   SET_W-1:0] mr_set_q;
  logic         [   WAY_W-1:0] mr_way_q;
  logic                        mr_write;
  logic                        mr_free_next;

  // ---------------------------------------------------------------------------
  // Head readiness
  // ---------------------------------------------------------------------------
  queue_entry_t                head;
  logic         [BANK_NUM-1:0] forward;
  logic         [BANK_NUM-1:0] line_ready;
  logic         [BANK_NUM-1:0] bank_read;
  logic                        head_pop;
  logic                        credit;
  logic         [         1:0] out_count;
  logic                        out_pop;
  logic                        d1_valid_q;

  assign head = queue_data_entry;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      data_tag_query_set[b] = head.line[b].set;
      data_tag_query_way[b] = head.line[b].way;
      forward[b]    = mr_valid_q && (mr_bank_q == BANK_W'(b)) &&
                      (mr_set_q == head.line[b].set) && (mr_way_q == head.line[b].way);
      line_ready[b] = !head.need[b] || !tag_data_query_busy[b] || forward[b];
    end
  end

  // The output holds two windows, one of which may still be in the bank read
  assign credit = ({1'b0, out_count} + 3'(d1_valid_q)) <= (3'd1 + 3'(out_pop));
  assign head_pop = queue_data_valid && (line_ready == '1) && credit;

  assign data_queue_pop = head_pop;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      bank_read[b] = head_pop && head.need[b] && !forward[b];
    end
  end

  assign mr_write = mr_valid_q && !(bank_read[mr_bank_q] && (head.line[mr_bank_q].way == mr_way_q));
  assign mr_free_next = !mr_valid_q || mr_write;

  assign data_tag_filled = mr_write;
  assign data_tag_filled_bank = mr_bank_q;
  assign data_tag_filled_set = mr_set_q;
  assign data_tag_filled_way = mr_way_q;
  assign data_mshr_free = mr_write;
  assign data_mshr_free_id = mr_mshr_q;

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
    for (int b = BANK_NUM - 1; b >= 0; b--) begin
      if (queue_data_valid && head.need[b] && tag_data_query_busy[b] && !forward[b] &&
          mshr_data_complete[head.line[b].mshr]) begin
        head_wait      = 1'b1;
        head_wait_mshr = head.line[b].mshr;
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
      mr_valid_q <= 1'b0;
    end else if (move_issue) begin
      mr_valid_q <= 1'b1;
    end else if (mr_write) begin
      mr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move_issue) begin
      mr_mshr_q <= move_mshr;
      mr_bank_q <= mshr_data_info[move_mshr].bank;
      mr_set_q  <= mshr_data_info[move_mshr].set;
      mr_way_q  <= mshr_data_info[move_mshr].way;
    end
  end

  // ---------------------------------------------------------------------------
  // Data banks, one macro row per way
  // ---------------------------------------------------------------------------
  logic [BANK_NUM-1:0][WAY_NUM-1:0][LINE_BITS-1:0] bank_rdata;

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    for (genvar w = 0; w < WAY_NUM; w++) begin : g_way
      logic read_here;
      logic write_here;
      assign read_here  = bank_read[b] && (head.line[b].way == WAY_W'(w));
      assign write_here = mr_write && (mr_bank_q == BANK_W'(b)) && (mr_way_q == WAY_W'(w));

      vgm_ram_1p #(
          .DEPTH(SET_NUM),
          .WIDTH(LINE_BITS)
      ) u_bank_ram (
          .clk      (clk),
          .ram_en   (read_here || write_here),
          .ram_we   (write_here),
          .ram_addr (write_here ? mr_set_q : head.line[b].set),
          .ram_wdata(fill_data_rdata),
          .ram_rdata(bank_rdata[b][w])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  win_meta_t                            d1_meta_q;
  logic      [ BANK_NUM-1:0]            d1_need_q;
  logic      [ BANK_NUM-1:0][WAY_W-1:0] d1_way_q;
  logic                                 d1_forward_q;
  logic      [   BANK_W-1:0]            d1_forward_bank_q;
  logic      [LINE_BITS-1:0]            forward_data_q;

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
      d1_forward_q <= (forward & head.need) != '0;
      for (int b = 0; b < BANK_NUM; b++) begin
        d1_way_q[b] <= head.line[b].way;
        if (forward[b] && head.need[b]) begin
          d1_forward_bank_q <= BANK_W'(b);
        end
      end
      if ((forward & head.need) != '0) begin
        forward_data_q <= fill_data_rdata;
      end
    end
  end

  cache_window_t d1_window;

  always_comb begin
    d1_window.tag          = d1_meta_q.tag;
    d1_window.last         = d1_meta_q.last;
    d1_window.chan_valid   = d1_meta_q.chan_valid;
    d1_window.poison       = '0;
    d1_window.border_color = d1_meta_q.border_color;
    d1_window.sel          = d1_meta_q.sel;
    for (int j = 0; j < 2; j++) begin
      for (int i = 0; i < 2; i++) begin
        logic [BANK_W-1:0]    bank;
        logic [LINE_BITS-1:0] line;
        bank = {d1_meta_q.origin_y0 ^ j[0], d1_meta_q.origin_x0 ^ i[0]};
        if (d1_forward_q && (d1_forward_bank_q == bank)) begin
          line = forward_data_q;
        end else begin
          line = bank_rdata[bank][d1_way_q[bank]];
        end
        for (int k = 0; k < WIN_TEXELS; k++) begin
          d1_window.window[j][i][k] = d1_need_q[bank] ? line[k*TEXEL_W+:RGB_W] : '0;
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

endmodule
