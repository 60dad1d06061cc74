// =============================================================================
// vgm_ram_1r1w_asap7.sv : one-read one-write RAM wrapper on ASAP7 macros
// =============================================================================
// The file name differs from the module name because the synthesis file list
// swaps this file for the behavioral one.
/* verilator lint_off DECLFILENAME */
module vgm_ram_1r1w
  import vgm_ram_asap7_pkg::*;
#(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  parameter bit HOLD = 1'b1,
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  /* verilator lint_off UNUSEDSIGNAL */
  // Not used by arrays in flops
  input  logic             rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             ram_we,
  input  logic [   AW-1:0] ram_waddr,
  input  logic [WIDTH-1:0] ram_wdata,
  input  logic             ram_re,
  input  logic [   AW-1:0] ram_raddr,
  output logic [WIDTH-1:0] ram_rdata
);

  // ---------------------------------------------------------------------------
  // Small arrays in flops
  // ---------------------------------------------------------------------------
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_we) begin
        mem_q[ram_waddr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_re) begin
        ram_rdata <= mem_q[ram_raddr];
      end
    end

    // ---------------------------------------------------------------------------
    // Macro tiles
    // ---------------------------------------------------------------------------
  end else begin : g_macro
    localparam int unsigned SEL = macro_pick(DEPTH, WIDTH, 1'b1);
    localparam int unsigned MACRO_DEPTH = MACROS_1R1W[SEL].depth;
    localparam int unsigned MACRO_WIDTH = MACROS_1R1W[SEL].width;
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
    logic [PADDED_WIDTH-1:0]                   wdata_padded;
    logic [       BANKS-1:0][PADDED_WIDTH-1:0] rdata_bank;
    logic                                      read_q;
    logic [      BANK_W-1:0]                   read_bank_q;
    logic [       WIDTH-1:0]                   read_word;

    assign waddr_full   = FULL_AW'(ram_waddr);
    assign raddr_full   = FULL_AW'(ram_raddr);
    assign waddr_bank   = waddr_full[FULL_AW-1:MACRO_AW];
    assign raddr_bank   = raddr_full[FULL_AW-1:MACRO_AW];
    assign wdata_padded = PADDED_WIDTH'(ram_wdata);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_we;
      logic bank_re;

      assign bank_we = ram_we && (waddr_bank == BANK_W'(bank));
      assign bank_re = ram_re && (raddr_bank == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] rd;

        assign wd = wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_bank[bank][column*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        // Whole words only, so the write mask is tied high
        case (SEL)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (bank_we),
              .waddr_in (waddr_full[MACRO_AW-1:0]),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_re),
              .raddr_in (raddr_full[MACRO_AW-1:0]),
              .rdata_out(rd)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (bank_we),
              .waddr_in (waddr_full[MACRO_AW-1:0]),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_re),
              .raddr_in (raddr_full[MACRO_AW-1:0]),
              .rdata_out(rd)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (bank_we),
              .waddr_in (waddr_full[MACRO_AW-1:0]),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_re),
              .raddr_in (raddr_full[MACRO_AW-1:0]),
              .rdata_out(rd)
            );
          end
        endcase
      end
    end

    // Read select and hold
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
