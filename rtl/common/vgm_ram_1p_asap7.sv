// =============================================================================
// vgm_ram_1p_asap7.sv : one-port RAM wrapper on ASAP7 macros
// =============================================================================
// The file name differs from the module name because the synthesis file list
// swaps this file for the behavioral one.
/* verilator lint_off DECLFILENAME */
module vgm_ram_1p
  import vgm_ram_asap7_pkg::*;
#(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  parameter bit HOLD = 1'b1,
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  /* verilator lint_off UNUSEDSIGNAL */
  // Not used by arrays in flops
  input  logic             rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             ram_en,
  input  logic             ram_we,
  input  logic [   AW-1:0] ram_addr,
  input  logic [WIDTH-1:0] ram_wdata,
  output logic [WIDTH-1:0] ram_rdata
);

  // ---------------------------------------------------------------------------
  // Small arrays in flops
  // ---------------------------------------------------------------------------
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_en) begin
        if (ram_we) begin
          mem_q[ram_addr] <= ram_wdata;
        end else begin
          ram_rdata <= mem_q[ram_addr];
        end
      end
    end

    // ---------------------------------------------------------------------------
    // Macro tiles
    // ---------------------------------------------------------------------------
  end else begin : g_macro
    localparam int unsigned SEL = macro_pick(DEPTH, WIDTH, 1'b0);
    localparam int unsigned MACRO_DEPTH = MACROS_1P[SEL].depth;
    localparam int unsigned MACRO_WIDTH = MACROS_1P[SEL].width;
    localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned FULL_AW = MACRO_AW + BANK_W;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [     FULL_AW-1:0]                   addr_full;
    logic [      BANK_W-1:0]                   addr_bank;
    logic [    MACRO_AW-1:0]                   addr_row;
    logic [PADDED_WIDTH-1:0]                   wdata_padded;
    logic [       BANKS-1:0][PADDED_WIDTH-1:0] rdata_bank;
    logic                                      read_q;
    logic [      BANK_W-1:0]                   read_bank_q;
    logic [       WIDTH-1:0]                   read_word;

    assign addr_full    = FULL_AW'(ram_addr);
    assign addr_bank    = addr_full[FULL_AW-1:MACRO_AW];
    assign addr_row     = addr_full[MACRO_AW-1:0];
    assign wdata_padded = PADDED_WIDTH'(ram_wdata);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_ce;

      assign bank_ce = ram_en && (addr_bank == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] rd;

        assign wd = wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_bank[bank][column*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        case (SEL)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          3: begin : g_256x128
            fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          4: begin : g_256x64
            fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          7: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          8: begin : g_512x8
            fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          9: begin : g_32x46
            fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          10: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          11: begin : g_64x25
            fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          12: begin : g_64x22
            fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          13: begin : g_64x21
            fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          default:
          begin : g_64x20
            fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(addr_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
        endcase
      end
    end

    // Read select and hold
    // The macros also drive their outputs on write cycles, so only a read
    // cycle marks the word for the hold.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= ram_en && !ram_we;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        read_bank_q <= addr_bank;
      end
    end

    assign read_word = rdata_bank[read_bank_q][WIDTH-1:0];

    vgm_ram_hold_asap7 #(
      .WIDTH(WIDTH),
      .HOLD (HOLD)
    ) u_hold (
      .clk       (clk),
      .read_valid(read_q),
      .read_word (read_word),
      .ram_rdata (ram_rdata)
    );
  end

endmodule
