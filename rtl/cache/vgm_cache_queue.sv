// =============================================================================
// vgm_cache_queue.sv : 512-entry request queue in two one-port halves
// =============================================================================
module vgm_cache_queue
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // push from the tag stage
    input  logic                        tag_queue_valid,
    output logic                        queue_tag_ready,
    input  queue_entry_t                tag_queue_entry,
    output logic         [  QSEQ_W-1:0] queue_tag_tail_seq,
    output logic         [  QSEQ_W-1:0] queue_tag_head_seq,
    output logic         [QCOUNT_W-1:0] queue_tag_count,
    // pop to the data stage
    output logic                        queue_data_valid,
    input  logic                        data_queue_pop,
    output queue_entry_t                queue_data_entry,
    output logic         [  QSEQ_W-1:0] queue_data_seq
);

  localparam int unsigned ENTRY_W = $bits(queue_entry_t);
  localparam int unsigned ROW_NUM = QUEUE_DEPTH / 2;
  localparam int unsigned ROW_W = $clog2(ROW_NUM);
  localparam int unsigned HALF_ROWS = ROW_NUM / 2;
  localparam int unsigned RB_DEPTH = 8;
  localparam int unsigned RB_W = $clog2(RB_DEPTH);

  // ---------------------------------------------------------------------------
  // Occupancy and sequence numbers
  // ---------------------------------------------------------------------------
  logic [QCOUNT_W-1:0] count_q;
  logic [  QSEQ_W-1:0] head_seq_q;
  logic [  QSEQ_W-1:0] tail_seq_q;
  logic                push;
  logic                pop;

  assign queue_tag_count    = count_q;
  assign queue_tag_head_seq = head_seq_q;
  assign queue_tag_tail_seq = tail_seq_q;
  assign queue_data_seq     = head_seq_q;

  // ---------------------------------------------------------------------------
  // Write buffer, pending row and RAM pointers
  // ---------------------------------------------------------------------------
  // Half h is written only in cycles of phase h and read only in the other
  // phase, so each one-port half sees at most one access per cycle. Rows
  // alternate between halves, so a row waits at most one cycle for its phase.
  logic                                       phase_q;
  logic                                       wb_valid_q;
  queue_entry_t                               wb_q;
  logic                                       pr_valid_q;
  queue_entry_t [         1:0]                pr_q;
  logic         [   ROW_W-1:0]                wrow_q;
  logic         [   ROW_W-1:0]                rrow_q;
  logic         [     ROW_W:0]                rows_q;
  logic                                       inflight_q;
  logic                                       inflight_half_q;
  logic                                       pr_write;
  logic                                       row_read;
  logic                                       direct;
  logic         [         1:0][2*ENTRY_W-1:0] half_rdata;
  queue_entry_t [         1:0]                read_row;

  // Read buffer
  queue_entry_t [RB_DEPTH-1:0]                rb_q;
  logic         [    RB_W-1:0]                rb_head_q;
  logic         [      RB_W:0]                rb_count_q;
  logic         [      RB_W:0]                rb_room;
  logic         [         1:0]                rb_push_count;
  logic         [    RB_W-1:0]                rb_tail;
  queue_entry_t [         1:0]                rb_push_entry;

  assign pr_write = pr_valid_q && (phase_q == wrow_q[0]);
  assign row_read = (rows_q != '0) && (phase_q != rrow_q[0]) &&
                    ({1'b0, rb_count_q} + (RB_W + 2)'({inflight_q, 1'b0}) + (RB_W + 2)'(2) <=
                     (RB_W + 2)'(RB_DEPTH));
  assign direct = (rows_q == '0) && !pr_valid_q && !inflight_q;
  assign rb_room = (RB_W + 1)'(RB_DEPTH) - rb_count_q;
  assign rb_tail = rb_head_q + rb_count_q[RB_W-1:0];

  assign queue_tag_ready = (count_q != QCOUNT_W'(QUEUE_DEPTH)) && !(wb_valid_q && pr_valid_q && !pr_write);
  assign push = tag_queue_valid && queue_tag_ready;
  assign queue_data_valid = (rb_count_q != '0);
  assign queue_data_entry = rb_q[rb_head_q];
  assign pop = queue_data_valid && data_queue_pop;

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic write_here;
    logic read_here;
    assign write_here = pr_write && (wrow_q[0] == h[0]);
    assign read_here  = row_read && (rrow_q[0] == h[0]);

    vgm_ram_1p #(
        .DEPTH(HALF_ROWS),
        .WIDTH(2 * ENTRY_W),
        .HOLD (1'b0)
    ) u_half_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ram_en   (write_here || read_here),
        .ram_we   (write_here),
        .ram_addr (write_here ? wrow_q[ROW_W-1:1] : rrow_q[ROW_W-1:1]),
        .ram_wdata({pr_q[1], pr_q[0]}),
        .ram_rdata(half_rdata[h])
    );
  end

  assign read_row = half_rdata[inflight_half_q];

  // ---------------------------------------------------------------------------
  // Routing of pushed entries
  // ---------------------------------------------------------------------------
  logic               wb_load;
  queue_entry_t       wb_next;
  logic               wb_clear;
  logic               pr_load;
  queue_entry_t [1:0] pr_next;

  always_comb begin
    rb_push_count = '0;
    rb_push_entry = '{default: '0};
    wb_load       = 1'b0;
    wb_next       = tag_queue_entry;
    wb_clear      = 1'b0;
    pr_load       = 1'b0;
    pr_next       = '{wb_q, wb_q};
    pr_next[1]    = tag_queue_entry;

    if (inflight_q) begin
      rb_push_count = 2'd2;
      rb_push_entry = read_row;
    end

    if (direct) begin
      if (wb_valid_q && push) begin
        if (rb_room >= 2) begin
          rb_push_count    = 2'd2;
          rb_push_entry[0] = wb_q;
          rb_push_entry[1] = tag_queue_entry;
          wb_clear         = 1'b1;
        end else if (rb_room == 1) begin
          rb_push_count    = 2'd1;
          rb_push_entry[0] = wb_q;
          wb_load          = 1'b1;
        end else begin
          pr_load  = 1'b1;
          wb_clear = 1'b1;
        end
      end else if (wb_valid_q) begin
        if (rb_room != '0) begin
          rb_push_count    = 2'd1;
          rb_push_entry[0] = wb_q;
          wb_clear         = 1'b1;
        end
      end else if (push) begin
        if (rb_room != '0) begin
          rb_push_count    = 2'd1;
          rb_push_entry[0] = tag_queue_entry;
        end else begin
          wb_load = 1'b1;
        end
      end
    end else if (push) begin
      if (wb_valid_q) begin
        pr_load  = 1'b1;
        wb_clear = 1'b1;
      end else begin
        wb_load = 1'b1;
      end
    end
  end

  // Read buffer columns
  // The two entries of a cycle take consecutive positions, one of each parity,
  // so each half of the buffer takes at most one of them.
  logic         [1:0]           rb_column_we;
  logic         [1:0][RB_W-1:0] rb_column_index;
  queue_entry_t [1:0]           rb_column_entry;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic            push_index;
      logic [RB_W-2:0] row;
      push_index         = 1'(c) ^ rb_tail[0];
      row                = rb_tail[RB_W-1:1] + (RB_W - 1)'(rb_tail[0] && (c == 0));
      rb_column_we[c]    = rb_push_count > 2'(push_index);
      rb_column_index[c] = {row, 1'(c)};
      rb_column_entry[c] = rb_push_entry[push_index];
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q         <= '0;
      head_seq_q      <= '0;
      tail_seq_q      <= '0;
      phase_q         <= 1'b0;
      wb_valid_q      <= 1'b0;
      pr_valid_q      <= 1'b0;
      wrow_q          <= '0;
      rrow_q          <= '0;
      rows_q          <= '0;
      inflight_q      <= 1'b0;
      inflight_half_q <= 1'b0;
      rb_head_q       <= '0;
      rb_count_q      <= '0;
    end else begin
      phase_q    <= ~phase_q;
      count_q    <= count_q + QCOUNT_W'(push) - QCOUNT_W'(pop);
      head_seq_q <= head_seq_q + QSEQ_W'(pop);
      tail_seq_q <= tail_seq_q + QSEQ_W'(push);

      if (wb_load) begin
        wb_valid_q <= 1'b1;
      end else if (wb_clear) begin
        wb_valid_q <= 1'b0;
      end
      if (pr_load) begin
        pr_valid_q <= 1'b1;
      end else if (pr_write) begin
        pr_valid_q <= 1'b0;
      end

      wrow_q          <= wrow_q + ROW_W'(pr_write);
      rrow_q          <= rrow_q + ROW_W'(row_read);
      rows_q          <= rows_q + (ROW_W + 1)'(pr_write) - (ROW_W + 1)'(row_read);
      inflight_q      <= row_read;
      inflight_half_q <= rrow_q[0];

      rb_head_q       <= rb_head_q + RB_W'(pop);
      rb_count_q      <= rb_count_q + (RB_W + 1)'(rb_push_count) - (RB_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (wb_load) begin
      wb_q <= wb_next;
    end
    if (pr_load) begin
      pr_q <= pr_next;
    end
    for (int c = 0; c < 2; c++) begin
      if (rb_column_we[c]) begin
        rb_q[rb_column_index[c]] <= rb_column_entry[c];
      end
    end
  end

endmodule
