// =============================================================================
// vgm_cache_tag_ram.sv : tag RAM copies and last-write bypass
// =============================================================================
module vgm_cache_tag_ram
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // reads, one set per copy
    input  logic     [BANK_NUM-1:0][TAG_COPY_NUM-1:0]            ram_read,
    input  logic     [BANK_NUM-1:0][TAG_COPY_NUM-1:0][SET_W-1:0] ram_read_set,
    output tag_row_t [BANK_NUM-1:0][TAG_COPY_NUM-1:0]            ram_row,
    // one write per bank, into every copy
    input  logic     [BANK_NUM-1:0]                              ram_write,
    input  logic     [BANK_NUM-1:0][       SET_W-1:0]            ram_write_set,
    input  tag_row_t [BANK_NUM-1:0]                              ram_write_row
);

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  tag_row_t [BANK_NUM-1:0][TAG_COPY_NUM-1:0] rdata;

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    for (genvar c = 0; c < TAG_COPY_NUM; c++) begin : g_copy
      vgm_ram_1r1w #(
          .DEPTH(SET_NUM),
          .WIDTH($bits(tag_row_t)),
          .HOLD (1'b0)
      ) u_tag_ram (
          .clk      (clk),
          .rst_n    (rst_n),
          .ram_we   (ram_write[b]),
          .ram_waddr(ram_write_set[b]),
          .ram_wdata(ram_write_row[b]),
          .ram_re   (ram_read[b][c]),
          .ram_raddr(ram_read_set[b][c]),
          .ram_rdata(rdata[b][c])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Last-write bypass
  // ---------------------------------------------------------------------------
  // A read does not see the write of its own cycle. Every port re-reads its
  // rows in each cycle it stays, so that one write per bank is all the bypass
  // has to hold.
  logic     [BANK_NUM-1:0]                              last_write_q;
  logic     [BANK_NUM-1:0][       SET_W-1:0]            last_set_q;
  tag_row_t [BANK_NUM-1:0]                              last_row_q;
  logic     [BANK_NUM-1:0][TAG_COPY_NUM-1:0][SET_W-1:0] read_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q <= '0;
    end else begin
      last_write_q <= ram_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      if (ram_write[b]) begin
        last_set_q[b] <= ram_write_set[b];
        last_row_q[b] <= ram_write_row[b];
      end
      for (int c = 0; c < TAG_COPY_NUM; c++) begin
        if (ram_read[b][c]) begin
          read_set_q[b][c] <= ram_read_set[b][c];
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int c = 0; c < TAG_COPY_NUM; c++) begin
        ram_row[b][c] = rdata[b][c];
        if (last_write_q[b] && (last_set_q[b] == read_set_q[b][c])) begin
          ram_row[b][c] = last_row_q[b];
        end
      end
    end
  end

endmodule
