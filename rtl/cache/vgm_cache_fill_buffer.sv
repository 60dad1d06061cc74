// =============================================================================
// vgm_cache_fill_buffer.sv : one 64-byte fill slot per MSHR
// =============================================================================
module vgm_cache_fill_buffer
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                 clk,
    // beat write
    input  logic                 mshr_fill_we,
    input  logic                 mshr_fill_half,
    input  logic [   MSHR_W-1:0] mshr_fill_addr,
    input  logic [BEAT_BITS-1:0] mshr_fill_wdata,
    // line read
    input  logic                 data_fill_re,
    input  logic [   MSHR_W-1:0] data_fill_raddr,
    output logic [LINE_BITS-1:0] fill_data_rdata
);

  // Two half-line RAMs, because the register-file macros have no write mask
  for (genvar h = 0; h < 2; h++) begin : g_half
    vgm_ram_1r1w #(
        .DEPTH(MSHR_NUM),
        .WIDTH(BEAT_BITS)
    ) u_half_ram (
        .clk      (clk),
        .ram_we   (mshr_fill_we && (mshr_fill_half == h[0])),
        .ram_waddr(mshr_fill_addr),
        .ram_wdata(mshr_fill_wdata),
        .ram_re   (data_fill_re),
        .ram_raddr(data_fill_raddr),
        .ram_rdata(fill_data_rdata[h*BEAT_BITS+:BEAT_BITS])
    );
  end

endmodule
