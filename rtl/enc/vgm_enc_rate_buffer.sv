// =============================================================================
// vgm_enc_rate_buffer.sv : chunk rate buffer with packer read port
// =============================================================================
module vgm_enc_rate_buffer
  import vgm_pkg::*;
  import vgm_enc_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   bitpack_rate_we_s6,
  input  logic [AXIS_DATA_W-1:0] bitpack_rate_wdata_s6,
  input  logic                   bitpack_rate_chunk_done,
  input  logic [ RATE_PTR_W-1:0] bitpack_rate_chunk_words,
  input  logic [ RATE_PTR_W-1:0] ctl_rate_chunk_words,
  output logic                   rate_ctl_room,
  output logic                   enc_pack_chunk_avail,
  input  logic                   pack_enc_rd_en,
  output logic [AXIS_DATA_W-1:0] enc_pack_rd_data,
  input  logic                   pack_enc_chunk_pop
);

  localparam int unsigned CHUNK_FIFO_AW = $clog2(CHUNK_FIFO_N);
  localparam int unsigned CHUNK_COUNT_W = CHUNK_FIFO_AW + 1;

  // ---------------------------------------------------------------------------
  // Word pointers, one wrap bit above the RAM address
  // ---------------------------------------------------------------------------
  // A chunk takes its full size at done, whatever was written. The words past
  // the coded ones are never written and read back as zero padding, so the
  // chunk completes a fixed time after its last field.
  logic [RATE_PTR_W-1:0] write_ptr_q;
  logic [RATE_PTR_W-1:0] chunk_start_q;
  logic [RATE_PTR_W-1:0] read_ptr_q;
  logic [RATE_PTR_W-1:0] release_ptr_q;
  logic [RATE_PTR_W-1:0] chunk_limit;

  assign chunk_limit = chunk_start_q + bitpack_rate_chunk_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q   <= '0;
      chunk_start_q <= '0;
      read_ptr_q    <= '0;
    end else begin
      if (bitpack_rate_chunk_done) begin
        write_ptr_q   <= chunk_limit;
        chunk_start_q <= chunk_limit;
      end else if (bitpack_rate_we_s6) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pack_enc_rd_en) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  // The RAM has one port. Every word is written one cycle after it arrives,
  // and enc_pack_chunk_avail is held low in that cycle, so the packer never
  // reads while the port writes.
  logic                   ram_write_q;
  logic [    RATE_AW-1:0] ram_waddr_q;
  logic [AXIS_DATA_W-1:0] ram_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_q <= 1'b0;
    end else begin
      ram_write_q <= bitpack_rate_we_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (bitpack_rate_we_s6) begin
      ram_waddr_q <= write_ptr_q[RATE_AW-1:0];
      ram_wdata_q <= bitpack_rate_wdata_s6;
    end
  end

  // ---------------------------------------------------------------------------
  // End pointers of complete chunks, oldest first
  // ---------------------------------------------------------------------------
  logic [ CHUNK_FIFO_N-1:0][RATE_PTR_W-1:0] chunk_end_q;
  logic [ CHUNK_FIFO_N-1:0][RATE_PTR_W-1:0] coded_words_q;
  logic [CHUNK_FIFO_AW-1:0]                 chunk_head_q;
  logic [CHUNK_FIFO_AW-1:0]                 chunk_tail_q;
  logic [CHUNK_FIFO_AW-1:0]                 read_chunk_q;
  logic [CHUNK_COUNT_W-1:0]                 chunk_count_q;
  logic [CHUNK_COUNT_W-1:0]                 chunk_count_next;

  always_comb begin
    chunk_count_next = chunk_count_q;
    if (bitpack_rate_chunk_done && !pack_enc_chunk_pop) begin
      chunk_count_next = chunk_count_q + 1'b1;
    end else if (!bitpack_rate_chunk_done && pack_enc_chunk_pop) begin
      chunk_count_next = chunk_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_head_q         <= '0;
      chunk_tail_q         <= '0;
      chunk_count_q        <= '0;
      release_ptr_q        <= '0;
      enc_pack_chunk_avail <= 1'b0;
    end else begin
      chunk_count_q        <= chunk_count_next;
      enc_pack_chunk_avail <= (chunk_count_next != '0) && !bitpack_rate_we_s6;
      if (bitpack_rate_chunk_done) begin
        chunk_tail_q <= chunk_tail_q + 1'b1;
      end
      if (pack_enc_chunk_pop) begin
        chunk_head_q  <= chunk_head_q + 1'b1;
        release_ptr_q <= chunk_end_q[chunk_head_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bitpack_rate_chunk_done) begin
      chunk_end_q[chunk_tail_q]   <= chunk_limit;
      coded_words_q[chunk_tail_q] <= write_ptr_q - chunk_start_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Packer reads
  // ---------------------------------------------------------------------------
  // The packer may start a later chunk before it pops an earlier one, so the
  // chunk being read is tracked apart from the oldest one.
  logic [RATE_PTR_W-1:0] read_offset_q;
  logic                  read_last;
  logic                  read_pad;
  logic                  read_pad_q;

  assign read_last = (read_ptr_q + 1'b1 == chunk_end_q[read_chunk_q]);
  assign read_pad  = (read_offset_q >= coded_words_q[read_chunk_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_chunk_q  <= '0;
      read_offset_q <= '0;
      read_pad_q    <= 1'b0;
    end else if (pack_enc_rd_en) begin
      read_pad_q <= read_pad;
      if (read_last) begin
        read_chunk_q  <= read_chunk_q + 1'b1;
        read_offset_q <= '0;
      end else begin
        read_offset_q <= read_offset_q + 1'b1;
      end
    end
  end

  logic [AXIS_DATA_W-1:0] ram_rdata;

  vgm_ram_1p #(
    .DEPTH(RATE_DEPTH),
    .WIDTH(AXIS_DATA_W)
  ) u_rate_ram (
    .clk      (clk),
    .rst_n    (rst_n),
    .ram_en   (ram_write_q || (pack_enc_rd_en && !read_pad)),
    .ram_we   (ram_write_q),
    .ram_addr (ram_write_q ? ram_waddr_q : read_ptr_q[RATE_AW-1:0]),
    .ram_wdata(ram_wdata_q),
    .ram_rdata(ram_rdata)
  );

  assign enc_pack_rd_data = read_pad_q ? '0 : ram_rdata;

  // ---------------------------------------------------------------------------
  // Room for one more chunk
  // ---------------------------------------------------------------------------
  // Room resets high because the buffer is empty, so a slot in the first cycle
  // after reset is coded.
  logic [RATE_PTR_W-1:0] used_words;
  logic [RATE_PTR_W-1:0] free_words;

  assign used_words = write_ptr_q - release_ptr_q;
  assign free_words = RATE_PTR_W'(RATE_DEPTH) - used_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_ctl_room <= 1'b1;
    end else begin
      rate_ctl_room <= (free_words >= ctl_rate_chunk_words) &&
          (chunk_count_q != CHUNK_COUNT_W'(CHUNK_FIFO_N));
    end
  end

endmodule
