// =============================================================================
// vgm_ram_macros_asap7.sv : ASAP7 macro tiling for both RAM wrappers
// =============================================================================
module vgm_ram_macros_asap7
  import vgm_ram_asap7_pkg::*;
#(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  parameter bit HOLD = 1'b1,
  parameter bit TWO_PORT = 1'b0,
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             ram_we,
  input  logic [   AW-1:0] ram_waddr,
  input  logic [WIDTH-1:0] ram_wdata,
  input  logic             ram_re,
  input  logic [   AW-1:0] ram_raddr,
  output logic [WIDTH-1:0] ram_rdata
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------
  localparam int unsigned SEL = macro_pick(DEPTH, WIDTH, TWO_PORT);
  localparam int unsigned MACRO_DEPTH = macro_entry(TWO_PORT, SEL).depth;
  localparam int unsigned MACRO_WIDTH = macro_entry(TWO_PORT, SEL).width;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = ceil_div(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned FULL_AW = MACRO_AW + BANK_W;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  logic [     FULL_AW-1:0]                   waddr_full;
  logic [     FULL_AW-1:0]                   raddr_full;
  logic [      BANK_W-1:0]                   waddr_bank;
  logic [      BANK_W-1:0]                   raddr_bank;
  logic [    MACRO_AW-1:0]                   waddr_row;
  logic [    MACRO_AW-1:0]                   raddr_row;
  logic [    MACRO_AW-1:0]                   port_row;
  logic [PADDED_WIDTH-1:0]                   wdata_padded;
  logic [       BANKS-1:0][PADDED_WIDTH-1:0] rdata_bank;
  logic                                      read_q;
  logic [      BANK_W-1:0]                   read_bank_q;
  logic [       WIDTH-1:0]                   read_word;

  assign waddr_full   = FULL_AW'(ram_waddr);
  assign raddr_full   = FULL_AW'(ram_raddr);
  assign waddr_bank   = waddr_full[FULL_AW-1:MACRO_AW];
  assign raddr_bank   = raddr_full[FULL_AW-1:MACRO_AW];
  assign waddr_row    = waddr_full[MACRO_AW-1:0];
  assign raddr_row    = raddr_full[MACRO_AW-1:0];
  assign port_row     = ram_we ? waddr_row : raddr_row;
  assign wdata_padded = PADDED_WIDTH'(ram_wdata);

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_we;
    logic bank_re;
    logic bank_ce;

    assign bank_we = ram_we && (waddr_bank == BANK_W'(bank));
    assign bank_re = ram_re && (raddr_bank == BANK_W'(bank));
    assign bank_ce = bank_we || bank_re;

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd;

      assign wd = wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign rdata_bank[bank][column*MACRO_WIDTH+:MACRO_WIDTH] = rd;

      // Register files, written in whole words with the mask tied high
      if (TWO_PORT) begin : g_regfile
        case (SEL)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (bank_we),
              .waddr_in (waddr_row),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_re),
              .raddr_in (raddr_row),
              .rdata_out(rd)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (bank_we),
              .waddr_in (waddr_row),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_re),
              .raddr_in (raddr_row),
              .rdata_out(rd)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (bank_we),
              .waddr_in (waddr_row),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_re),
              .raddr_in (raddr_row),
              .rdata_out(rd)
            );
          end
        endcase

        // One-port SRAMs
      end else begin : g_sram
        case (SEL)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          3: begin : g_256x128
            fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          4: begin : g_256x64
            fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          7: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          8: begin : g_512x8
            fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          9: begin : g_32x46
            fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          10: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          11: begin : g_64x25
            fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          12: begin : g_64x22
            fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          13: begin : g_64x21
            fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce),
              .we_in  (ram_we),
              .addr_in(port_row),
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
              .addr_in(port_row),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read select and hold
  // ---------------------------------------------------------------------------
  // The macros also drive their outputs on write cycles, so only a read cycle
  // marks the word for the hold.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_re;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_re) begin
      read_bank_q <= raddr_bank;
    end
  end

  assign read_word = (32'(read_bank_q) < BANKS) ? rdata_bank[read_bank_q][WIDTH-1:0] : '0;

  vgm_ram_hold_asap7 #(
    .WIDTH(WIDTH),
    .HOLD (HOLD)
  ) u_hold (
    .clk       (clk),
    .read_valid(read_q),
    .read_word (read_word),
    .ram_rdata (ram_rdata)
  );

endmodule
