// =============================================================================
// vgm_enc_rate_buffer_checker.sv : rate buffer bound and order assertions
// =============================================================================
module vgm_enc_rate_buffer_checker
  import vgm_enc_pkg::*;
(
  input logic                                            clk,
  input logic                                            rst_n,
  input logic                                            bitpack_rate_we_s6,
  input logic                                            bitpack_rate_chunk_done,
  input logic                                            pack_enc_rd_en,
  input logic                                            pack_enc_chunk_pop,
  input logic                                            rate_ctl_room,
  input logic                                            enc_pack_chunk_avail,
  input logic [          RATE_PTR_W-1:0]                 write_ptr_q,
  input logic [          RATE_PTR_W-1:0]                 chunk_limit,
  input logic [          RATE_PTR_W-1:0]                 read_ptr_q,
  input logic [          RATE_PTR_W-1:0]                 release_ptr_q,
  input logic [        CHUNK_FIFO_N-1:0][RATE_PTR_W-1:0] chunk_end_q,
  input logic [$clog2(CHUNK_FIFO_N)-1:0]                 chunk_head_q,
  input logic [  $clog2(CHUNK_FIFO_N):0]                 chunk_count_q,
  input logic                                            ram_write_q,
  input logic [          RATE_PTR_W-1:0]                 ctl_rate_chunk_words,
  input logic [          RATE_PTR_W-1:0]                 bitpack_rate_chunk_words
);

  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_FIFO_N) + 1;

  // ---------------------------------------------------------------------------
  // End of the newest complete chunk
  // ---------------------------------------------------------------------------
  logic [RATE_PTR_W-1:0] complete_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_end_q <= '0;
    end else if (bitpack_rate_chunk_done) begin
      complete_end_q <= chunk_limit;
    end
  end

  logic [RATE_PTR_W-1:0] used_words;
  logic [RATE_PTR_W-1:0] read_offset;
  logic [RATE_PTR_W-1:0] complete_offset;
  logic [RATE_PTR_W-1:0] head_offset;

  assign used_words      = write_ptr_q - release_ptr_q;
  assign read_offset     = read_ptr_q - release_ptr_q;
  assign complete_offset = complete_end_q - release_ptr_q;
  assign head_offset     = chunk_end_q[chunk_head_q] - release_ptr_q;

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    bitpack_rate_we_s6 |-> (used_words < RATE_PTR_W'(RATE_DEPTH)));

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_words <= RATE_PTR_W'(RATE_DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_enc_rd_en |-> (chunk_count_q != '0) && (read_offset < complete_offset));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_count_q <= CHUNK_COUNT_W'(CHUNK_FIFO_N));

  a_done_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    bitpack_rate_chunk_done |-> (chunk_count_q != CHUNK_COUNT_W'(CHUNK_FIFO_N)) || pack_enc_chunk_pop);

  // Room is registered, so it answers for the occupancy of the cycle before
  a_room_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 (rate_ctl_room == $past(
      (RATE_PTR_W'(RATE_DEPTH) - used_words >= ctl_rate_chunk_words) &&
      (chunk_count_q != CHUNK_COUNT_W'(CHUNK_FIFO_N))
  )));

  logic [CHUNK_COUNT_W-1:0] chunks_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunks_done_q <= '0;
    end else begin
      chunks_done_q <= chunks_done_q + CHUNK_COUNT_W'(bitpack_rate_chunk_done) -
                       CHUNK_COUNT_W'(pack_enc_chunk_pop);
    end
  end

  a_chunk_count :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_count_q == chunks_done_q);

  // ---------------------------------------------------------------------------
  // Chunk sizes and words in use
  // ---------------------------------------------------------------------------
  // The full size of every waiting chunk, oldest first, and the words written
  // to the chunk in progress, kept from the ports alone. A chunk takes its full
  // size at done, whatever was written.
  localparam int unsigned SIZE_AW = $clog2(CHUNK_FIFO_N);

  logic [CHUNK_FIFO_N-1:0][RATE_PTR_W-1:0] size_q;
  logic [     SIZE_AW-1:0]                 size_head_q;
  logic [     SIZE_AW-1:0]                 size_tail_q;
  logic [  RATE_PTR_W-1:0]                 written_q;
  logic [  RATE_PTR_W-1:0]                 in_use_q;
  logic [  RATE_PTR_W-1:0]                 in_use_next;

  always_comb begin
    in_use_next = in_use_q;
    if (bitpack_rate_chunk_done) begin
      in_use_next = in_use_next + bitpack_rate_chunk_words - written_q;
    end else if (bitpack_rate_we_s6) begin
      in_use_next = in_use_next + 1'b1;
    end
    if (pack_enc_chunk_pop) begin
      in_use_next = in_use_next - size_q[size_head_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q      <= '0;
      size_head_q <= '0;
      size_tail_q <= '0;
      written_q   <= '0;
      in_use_q    <= '0;
    end else begin
      in_use_q <= in_use_next;
      if (bitpack_rate_chunk_done) begin
        size_q[size_tail_q] <= bitpack_rate_chunk_words;
        size_tail_q         <= size_tail_q + 1'b1;
        written_q           <= '0;
      end else if (bitpack_rate_we_s6) begin
        written_q <= written_q + 1'b1;
      end
      if (pack_enc_chunk_pop) begin
        size_head_q <= size_head_q + 1'b1;
      end
    end
  end

  a_used_match :
  assert property (@(posedge clk) disable iff (!rst_n) used_words == in_use_q);

  // Every waiting chunk ends at the release pointer plus the sizes up to it
  logic [CHUNK_FIFO_N-1:0][RATE_PTR_W-1:0] end_expect;

  always_comb begin
    logic [RATE_PTR_W-1:0] end_sum;
    end_sum = release_ptr_q;
    for (int c = 0; c < CHUNK_FIFO_N; c++) begin
      end_sum       = end_sum + size_q[SIZE_AW'(size_head_q+SIZE_AW'(c))];
      end_expect[c] = end_sum;
    end
  end

  for (genvar c = 0; c < CHUNK_FIFO_N; c++) begin : g_chunk_end
    a_end_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chunks_done_q > CHUNK_COUNT_W'(c)) |->
        (chunk_end_q[SIZE_AW'(chunk_head_q + SIZE_AW'(c))] == end_expect[c]));
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  a_pop_available :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_enc_chunk_pop |-> (chunk_count_q != '0));

  a_read_available :
  assert property (@(posedge clk) disable iff (!rst_n) pack_enc_rd_en |-> enc_pack_chunk_avail);

  a_pop_after_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_enc_chunk_pop |-> (read_offset >= head_offset));

  a_avail_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_pack_chunk_avail == ((chunk_count_q != '0) && !ram_write_q));

  // ---------------------------------------------------------------------------
  // One RAM port
  // ---------------------------------------------------------------------------
  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write_q |-> !pack_enc_rd_en);

  a_write_follows :
  assert property (@(posedge clk) disable iff (!rst_n) bitpack_rate_we_s6 |=> ram_write_q);

  a_room_needs_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chunk_count_q == CHUNK_COUNT_W'(CHUNK_FIFO_N)) |=> !rate_ctl_room);

endmodule

bind vgm_enc_rate_buffer vgm_enc_rate_buffer_checker u_rate_buffer_checker (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .bitpack_rate_we_s6      (bitpack_rate_we_s6),
  .bitpack_rate_chunk_done (bitpack_rate_chunk_done),
  .pack_enc_rd_en          (pack_enc_rd_en),
  .pack_enc_chunk_pop      (pack_enc_chunk_pop),
  .rate_ctl_room           (rate_ctl_room),
  .enc_pack_chunk_avail    (enc_pack_chunk_avail),
  .write_ptr_q             (write_ptr_q),
  .chunk_limit             (chunk_limit),
  .read_ptr_q              (read_ptr_q),
  .release_ptr_q           (release_ptr_q),
  .chunk_end_q             (chunk_end_q),
  .chunk_head_q            (chunk_head_q),
  .chunk_count_q           (chunk_count_q),
  .ram_write_q             (ram_write_q),
  .ctl_rate_chunk_words    (ctl_rate_chunk_words),
  .bitpack_rate_chunk_words(bitpack_rate_chunk_words)
);
