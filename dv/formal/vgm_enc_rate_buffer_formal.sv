// =============================================================================
// vgm_enc_rate_buffer_formal.sv : rate buffer bound and chunk order proof
// =============================================================================
module vgm_enc_rate_buffer_formal
  import vgm_pkg::*;
  import vgm_enc_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   chunk_start,
  input logic                   bitpack_rate_we_s6,
  input logic [AXIS_DATA_W-1:0] bitpack_rate_wdata_s6,
  input logic                   bitpack_rate_chunk_done,
  input logic [ RATE_PTR_W-1:0] bitpack_rate_chunk_words,
  input logic [ RATE_PTR_W-1:0] ctl_rate_chunk_words,
  input logic                   pack_enc_rd_en,
  input logic                   pack_enc_chunk_pop
);

  localparam int unsigned CHUNK_AW = $clog2(CHUNK_FIFO_N);
  localparam int unsigned COUNT_W = CHUNK_AW + 1;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic rate_ctl_room;
  logic enc_pack_chunk_avail;

  vgm_enc_rate_buffer dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .bitpack_rate_we_s6      (bitpack_rate_we_s6),
    .bitpack_rate_wdata_s6   (bitpack_rate_wdata_s6),
    .bitpack_rate_chunk_done (bitpack_rate_chunk_done),
    .bitpack_rate_chunk_words(bitpack_rate_chunk_words),
    .ctl_rate_chunk_words    (ctl_rate_chunk_words),
    .rate_ctl_room           (rate_ctl_room),
    .enc_pack_chunk_avail    (enc_pack_chunk_avail),
    .pack_enc_rd_en          (pack_enc_rd_en),
    .enc_pack_rd_data        (),
    .pack_enc_chunk_pop      (pack_enc_chunk_pop)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic                  init_q = 1'b1;
  logic [RATE_PTR_W-1:0] words_q;

  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    words_q <= ctl_rate_chunk_words;
  end

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Writer, one chunk at a time
  // ---------------------------------------------------------------------------
  // The bit packer writes at most the chunk's size in words, then signals done
  // outside a write cycle. Its checker asserts the same rules in simulation.
  logic                  writing_q;
  logic                  settle_q;
  logic [RATE_PTR_W-1:0] line_words_q;
  logic [RATE_PTR_W-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q    <= 1'b0;
      settle_q     <= 1'b0;
      line_words_q <= '0;
      written_q    <= '0;
    end else begin
      settle_q <= bitpack_rate_chunk_done;
      if (chunk_start) begin
        writing_q    <= 1'b1;
        line_words_q <= bitpack_rate_chunk_words;
        written_q    <= '0;
      end else if (bitpack_rate_chunk_done) begin
        writing_q <= 1'b0;
        written_q <= '0;
      end else if (bitpack_rate_we_s6) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  // A chunk starts on room. The cycle after a done is left idle because room
  // is registered and lags the chunk count by one cycle. Line slots are far
  // longer than this in the eye.
  always_comb begin
    if (!rst_n) begin
      assume (!chunk_start && !bitpack_rate_we_s6 && !bitpack_rate_chunk_done);
      assume (!pack_enc_rd_en && !pack_enc_chunk_pop);
    end
    assume (ctl_rate_chunk_words <= RATE_PTR_W'(CHUNK_WORDS_MAX));
    if (!init_q) assume (ctl_rate_chunk_words == words_q);
    if (chunk_start) begin
      assume (rate_ctl_room && !writing_q && !settle_q && !bitpack_rate_chunk_done);
      assume ((bitpack_rate_chunk_words != '0) &&
              (bitpack_rate_chunk_words <= ctl_rate_chunk_words));
    end
    if (writing_q) assume (bitpack_rate_chunk_words == line_words_q);
    if (bitpack_rate_we_s6) assume (writing_q && (written_q < line_words_q));
    if (bitpack_rate_chunk_done) assume (writing_q && !bitpack_rate_we_s6);
  end

  // ---------------------------------------------------------------------------
  // Reader, the packer taking the oldest complete chunk
  // ---------------------------------------------------------------------------
  // size_q holds the full size of each waiting chunk and coded_q its written
  // words, oldest first.
  logic [CHUNK_FIFO_N:0][RATE_PTR_W-1:0] size_q;
  logic [CHUNK_FIFO_N:0][RATE_PTR_W-1:0] coded_q;
  logic [           2:0]                 done_num_q;
  logic [RATE_PTR_W-1:0]                 read_done_q;
  logic [RATE_PTR_W-1:0]                 used_q;
  logic [           2:0]                 done_slot;

  assign done_slot = done_num_q - 3'(pack_enc_chunk_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q      <= '0;
      coded_q     <= '0;
      done_num_q  <= '0;
      read_done_q <= '0;
      used_q      <= '0;
    end else begin
      if (pack_enc_chunk_pop) begin
        for (int c = 0; c < CHUNK_FIFO_N; c++) begin
          size_q[c]  <= size_q[c+1];
          coded_q[c] <= coded_q[c+1];
        end
        size_q[CHUNK_FIFO_N]  <= '0;
        coded_q[CHUNK_FIFO_N] <= '0;
      end
      if (bitpack_rate_chunk_done) begin
        size_q[done_slot]  <= line_words_q;
        coded_q[done_slot] <= written_q;
      end
      done_num_q <= done_num_q + 3'(bitpack_rate_chunk_done) - 3'(pack_enc_chunk_pop);
      used_q     <= used_q + RATE_PTR_W'(bitpack_rate_we_s6) +
                    (bitpack_rate_chunk_done ? line_words_q - written_q : '0) -
                    (pack_enc_chunk_pop ? size_q[0] : '0);
      if (pack_enc_chunk_pop) begin
        read_done_q <= '0;
      end else if (pack_enc_rd_en) begin
        read_done_q <= read_done_q + 1'b1;
      end
    end
  end

  // The packer reads the words of the oldest chunk in order, each one only
  // while avail is high, and pops it after the last one.
  always_comb begin
    if (pack_enc_rd_en) assume (enc_pack_chunk_avail && (read_done_q != size_q[0]));
    if (pack_enc_chunk_pop) begin
      assume ((done_num_q != '0) && (read_done_q == size_q[0]) && !pack_enc_rd_en);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [RATE_PTR_W-1:0] design_used;
  logic [RATE_PTR_W-1:0] ram_words;
  logic [RATE_PTR_W-1:0] written_now;
  logic [RATE_PTR_W-1:0] waiting_words;
  logic                  room_expect_q;

  // Words already in the RAM, behind the write stage
  assign design_used   = dut.write_ptr_q - dut.release_ptr_q;
  assign ram_words     = design_used - RATE_PTR_W'(dut.ram_write_q);
  assign written_now   = writing_q ? written_q : '0;
  assign waiting_words = size_q[0] + size_q[1] + size_q[2] + size_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_expect_q <= 1'b1;
    end else begin
      room_expect_q <= (RATE_PTR_W'(RATE_DEPTH) - used_q >= ctl_rate_chunk_words) &&
                       (done_num_q != 3'(CHUNK_FIFO_N));
    end
  end

  always_comb begin
    if (rst_n) begin
      // occupancy within the RAM
      assert (used_q <= RATE_PTR_W'(RATE_DEPTH));
      assert (design_used == used_q);
      if (bitpack_rate_we_s6) assert (used_q < RATE_PTR_W'(RATE_DEPTH));

`ifndef HEADLINE
      // room only when a whole chunk and its end pointer fit
      assert (rate_ctl_room == room_expect_q);
`endif

      // chunk count within the end-pointer FIFO
      assert (done_num_q <= 3'(CHUNK_FIFO_N));
      assert (32'(dut.chunk_count_q) == 32'(done_num_q));

      // avail while a complete chunk waits and the RAM port is not writing
      assert (enc_pack_chunk_avail == ((done_num_q != '0) && !dut.ram_write_q));
      if (pack_enc_rd_en) assert (!dut.ram_write_q);

      // reads stay inside the oldest complete chunk, and only its coded words
      // come from the RAM
      if (pack_enc_rd_en) begin
        assert (done_num_q != '0);
        assert (dut.read_ptr_q == dut.release_ptr_q + read_done_q);
        assert (dut.chunk_end_q[dut.read_chunk_q] == dut.release_ptr_q + size_q[0]);
        assert (dut.read_offset_q == read_done_q);
        assert (dut.coded_words_q[dut.read_chunk_q] == coded_q[0]);
        assert (dut.read_pad == (read_done_q >= coded_q[0]));
        if (!dut.read_pad) assert (read_done_q < ram_words);
      end

`ifndef HEADLINE
      // end pointers of the waiting chunks
      if (done_num_q != '0) begin
        assert (dut.chunk_end_q[dut.chunk_head_q] == dut.release_ptr_q + size_q[0]);
        assert (dut.coded_words_q[dut.chunk_head_q] == coded_q[0]);
      end
      for (int c = 1; c < CHUNK_FIFO_N; c++) begin
        if (3'(c) < done_num_q) begin
          assert (dut.chunk_end_q[CHUNK_AW'(dut.chunk_head_q + CHUNK_AW'(c))] ==
                  dut.chunk_end_q[CHUNK_AW'(dut.chunk_head_q + CHUNK_AW'(c - 1))] + size_q[c]);
          assert (dut.coded_words_q[CHUNK_AW'(dut.chunk_head_q + CHUNK_AW'(c))] == coded_q[c]);
        end
      end
      for (int c = 0; c <= CHUNK_FIFO_N; c++) begin
        if (3'(c) < done_num_q) begin
          assert ((size_q[c] != '0) && (size_q[c] <= ctl_rate_chunk_words));
          assert (coded_q[c] <= size_q[c]);
        end else begin
          assert ((size_q[c] == '0) && (coded_q[c] == '0));
        end
      end
      assert (32'(dut.chunk_tail_q) == 32'(CHUNK_AW'(dut.chunk_head_q + CHUNK_AW'(done_num_q))));
      // the chunk being read moves on after its last word, before the pop
      assert (dut.read_chunk_q == CHUNK_AW'(dut.chunk_head_q +
                                            CHUNK_AW'((done_num_q != '0) &&
                                                      (read_done_q == size_q[0]))));
      assert (used_q == waiting_words + written_now);
      assert (dut.chunk_start_q == dut.release_ptr_q + waiting_words);
      assert (dut.read_ptr_q == dut.release_ptr_q + read_done_q);
      assert (read_done_q <= size_q[0]);
      if ((done_num_q != '0) && (read_done_q != size_q[0])) begin
        assert (dut.read_offset_q == read_done_q);
      end else begin
        assert (dut.read_offset_q == '0);
      end
      if (writing_q) begin
        assert ((line_words_q != '0) && (line_words_q <= ctl_rate_chunk_words));
        assert (written_q <= line_words_q);
        assert (used_q + line_words_q - written_q <= RATE_PTR_W'(RATE_DEPTH));
        assert (done_num_q < 3'(CHUNK_FIFO_N));
      end else begin
        assert (written_q == '0);
        assert (!dut.ram_write_q || settle_q);
      end
      if (settle_q) assert (!writing_q);
      if (dut.ram_write_q) assert (dut.ram_waddr_q == RATE_AW'(dut.write_ptr_q - 1'b1));
`endif
    end
  end

endmodule
