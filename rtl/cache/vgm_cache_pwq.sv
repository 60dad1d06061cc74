// =============================================================================
// vgm_cache_pwq.sv : probe write queue of 128 lines
// =============================================================================
module vgm_cache_pwq
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // push from the tag stage, one lane per bank
    input  logic       [   BANK_NUM-1:0] tag_pwq_valid,
    output logic                         pwq_tag_ready,
    input  pwq_entry_t [   BANK_NUM-1:0] tag_pwq_entry,
    output logic       [   PCOUNT_W-1:0] pwq_tag_count,
    // lines that have moved on to the due table and are not yet written
    input  logic       [DUE_COUNT_W-1:0] data_pwq_held,
    // pop to the data stage
    output logic                         pwq_data_valid,
    input  logic                         data_pwq_pop,
    output pwq_entry_t                   pwq_data_entry
);

  localparam int unsigned PTR_W = $clog2(PWQ_DEPTH);
  localparam int unsigned ROW_NUM = PWQ_DEPTH / BANK_NUM;
  localparam int unsigned ROW_W = $clog2(ROW_NUM);

  logic [   PTR_W-1:0]             wr_ptr_q;
  logic [   PTR_W-1:0]             rd_ptr_q;
  logic [PCOUNT_W-1:0]             count_q;
  logic [BANK_NUM-1:0][BANK_W-1:0] push_rank;
  logic [    BANK_W:0]             push_total;
  logic                            pop_fire;

  // Room for a whole row. Lines held in the due table count against the
  // queue, so probe lines in flight and the fill slots they hold stay within
  // the queue's depth.
  assign pwq_tag_ready  = ({1'b0, count_q} + (PCOUNT_W + 1)'(data_pwq_held)) <=
                          (PCOUNT_W + 1)'(PWQ_DEPTH - BANK_NUM);
  assign pwq_data_valid = count_q != '0;
  assign pwq_tag_count = count_q;
  assign pop_fire = pwq_data_valid && data_pwq_pop;

  // Lanes in bank order
  // The lines of one probe cycle share a mark and lie in different banks, so
  // their order among themselves does not matter to the data stage.
  always_comb begin
    logic [BANK_W:0] total;
    total = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      push_rank[b] = total[BANK_W-1:0];
      total        = total + (BANK_W + 1)'(tag_pwq_valid[b]);
    end
    push_total = total;
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (tag_pwq_valid != '0) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(push_total);
      end
      if (pop_fire) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if ((tag_pwq_valid != '0) || pop_fire) begin
        count_q <= count_q + PCOUNT_W'(push_total) - PCOUNT_W'(pop_fire);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Queue position p is held in column p mod 4 at row p / 4. The lines of one
  // cycle take consecutive positions, so each column is written at most once
  // per cycle, by the lane whose rank brings the write pointer to it.
  pwq_entry_t [BANK_NUM-1:0][ROW_NUM-1:0] mem_q;
  logic       [BANK_NUM-1:0]              column_we;
  logic       [BANK_NUM-1:0][  ROW_W-1:0] column_row;
  pwq_entry_t [BANK_NUM-1:0]              column_entry;

  vgm_cache_column_write #(
      .entry_t(pwq_entry_t)
  ) u_column_write (
      .lane_valid  (tag_pwq_valid),
      .lane_rank   (push_rank),
      .lane_entry  (tag_pwq_entry),
      .write_column(wr_ptr_q[BANK_W-1:0]),
      .column_we   (column_we),
      .column_entry(column_entry)
  );

  always_comb begin
    for (int j = 0; j < BANK_NUM; j++) begin
      column_row[j] = wr_ptr_q[PTR_W-1:BANK_W] + ROW_W'(BANK_W'(j) < wr_ptr_q[BANK_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < BANK_NUM; j++) begin
      if (column_we[j]) begin
        mem_q[j][column_row[j]] <= column_entry[j];
      end
    end
  end

  assign pwq_data_entry = mem_q[rd_ptr_q[BANK_W-1:0]][rd_ptr_q[PTR_W-1:BANK_W]];

endmodule
