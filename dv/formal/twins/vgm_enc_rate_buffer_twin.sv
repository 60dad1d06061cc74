// =============================================================================
// vgm_enc_rate_buffer_twin.sv : random bit packer and packer for the rate buffer
// =============================================================================
module vgm_enc_rate_buffer_twin
  import vgm_pkg::*;
  import vgm_enc_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                  write;
  logic                  done;
  logic [RATE_PTR_W-1:0] chunk_words;
  logic [RATE_PTR_W-1:0] ctl_words_q;
  logic                  room;
  logic                  avail;
  logic                  read;
  logic                  pop;
  logic [          63:0] dice_q;

  vgm_enc_rate_buffer dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .bitpack_rate_we_s6      (write),
    .bitpack_rate_wdata_s6   (AXIS_DATA_W'({4{dice_q}})),
    .bitpack_rate_chunk_done (done),
    .bitpack_rate_chunk_words(chunk_words),
    .ctl_rate_chunk_words    (ctl_words_q),
    .rate_ctl_room           (room),
    .enc_pack_chunk_avail    (avail),
    .pack_enc_rd_en          (read),
    .enc_pack_rd_data        (),
    .pack_enc_chunk_pop      (pop)
  );

  always_ff @(posedge clk) dice_q <= {$urandom, $urandom};

  // ---------------------------------------------------------------------------
  // Bit packer
  // ---------------------------------------------------------------------------
  // One chunk at a time, started on room and not in the cycle of a done or the
  // cycle after it. A chunk has at most the line's size and is written in
  // part or in full before its done. The line size changes only while the
  // buffer is empty, since a change with chunks waiting can overflow it.
  logic                  writing_q;
  logic                  settle_q;
  logic [RATE_PTR_W-1:0] line_words_q;
  logic [RATE_PTR_W-1:0] written_q;
  logic                  start;
  logic [RATE_PTR_W-1:0] start_words;
  logic [           2:0] waiting_q;
  logic                  idle;

  assign idle        = !writing_q && !settle_q && (waiting_q == '0) && !done;
  assign start_words = RATE_PTR_W'(1 + (dice_q[39:32] % ctl_words_q));
  assign start       = rst_n && room && !writing_q && !settle_q && dice_q[0];
  assign write       = writing_q && (written_q < line_words_q) && dice_q[1];
  assign done        = writing_q && !write && (dice_q[4:2] == '0);
  assign chunk_words = writing_q ? line_words_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q    <= 1'b0;
      settle_q     <= 1'b0;
      line_words_q <= '0;
      written_q    <= '0;
      ctl_words_q  <= RATE_PTR_W'(CHUNK_WORDS_MAX);
    end else begin
      settle_q <= done;
      if (start) begin
        writing_q    <= 1'b1;
        line_words_q <= start_words;
        written_q    <= '0;
      end else if (done) begin
        writing_q <= 1'b0;
        written_q <= '0;
      end else if (write) begin
        written_q <= written_q + 1'b1;
      end
      if (idle && !start && (dice_q[15:8] == '0)) begin
        ctl_words_q <= RATE_PTR_W'(1 + (dice_q[23:16] % CHUNK_WORDS_MAX));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  // The oldest chunk is read in order while avail is high and popped after its
  // last word. The packer stalls for spells of some tens of cycles, so that
  // the end-pointer FIFO fills.
  logic [CHUNK_FIFO_N:0][RATE_PTR_W-1:0] size_q;
  logic [RATE_PTR_W-1:0]                 read_done_q;
  logic                                  stall_q;

  assign read = (waiting_q != '0) && avail && (read_done_q != size_q[0]) && dice_q[5] && !stall_q;
  assign pop  = (waiting_q != '0) && (read_done_q == size_q[0]) && !read && dice_q[6] && !stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else if (dice_q[29:25] == '0) begin
      stall_q <= !stall_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q      <= '0;
      waiting_q   <= '0;
      read_done_q <= '0;
    end else begin
      logic [CHUNK_FIFO_N:0][RATE_PTR_W-1:0] size;
      logic [           2:0]                 waiting;
      size    = size_q;
      waiting = waiting_q;
      if (pop) begin
        for (int c = 0; c < CHUNK_FIFO_N; c++) size[c] = size[c+1];
        size[CHUNK_FIFO_N] = '0;
        waiting            = waiting - 1'b1;
      end
      if (done) begin
        size[waiting] = line_words_q;
        waiting       = waiting + 1'b1;
      end
      size_q    <= size;
      waiting_q <= waiting;
      if (pop) begin
        read_done_q <= '0;
      end else if (read) begin
        read_done_q <= read_done_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------
  int unsigned chunk_count;
  int unsigned full_count;
  int unsigned short_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_count <= 0;
      full_count  <= 0;
      short_count <= 0;
    end else begin
      chunk_count <= chunk_count + 32'(pop);
      full_count  <= full_count + 32'(waiting_q == 3'(CHUNK_FIFO_N));
      short_count <= short_count + 32'(done && (written_q < line_words_q));
    end
  end

  final
    $display(
        "twin: %0d chunks read, %0d cycles with the end-pointer FIFO full, %0d chunks padded",
        chunk_count,
        full_count,
        short_count
    );

endmodule
