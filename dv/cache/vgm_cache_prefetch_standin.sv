// =============================================================================
// vgm_cache_prefetch_standin.sv : testbench-driven probe source
// =============================================================================
// Takes the place of the prefetch engine in the cache unit testbench. The
// testbench writes the probe and unpin variables before each clock edge.
/* verilator lint_off DECLFILENAME */
module vgm_cache_prefetch
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    coord_cache_trace_valid,
    output logic                    cache_coord_trace_ready,
    input  trace_seg_t              coord_cache_trace,
    input  logic                    timing_flip_valid,
    input  logic       [BAND_W-1:0] timing_flip_band,
    output logic                    prefetch_tag_probe_valid,
    input  logic                    tag_prefetch_probe_ready,
    output probe_t                  prefetch_tag_probe,
    output logic   [FRAME_TAG_W-1:0] prefetch_tag_probe_frame,
    output logic                    prefetch_tag_unpin,
    input  logic                    data_prefetch_pair_valid,
    input  pair_tag_t               data_prefetch_pair_tag,
    output logic      [       31:0] prefetch_cache_probe_count
);

  /* verilator lint_off UNDRIVEN */
  // Written by the testbench
  logic                   tb_probe_valid;
  probe_t                 tb_probe;
  logic [FRAME_TAG_W-1:0] tb_probe_frame;
  logic                   tb_unpin;
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the testbench
  logic   tb_probe_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign cache_coord_trace_ready  = running_q;
  assign prefetch_tag_probe_valid = tb_probe_valid && running_q;
  assign prefetch_tag_probe       = tb_probe;
  assign prefetch_tag_probe_frame = tb_probe_frame;
  assign prefetch_tag_unpin       = tb_unpin && running_q;
  assign tb_probe_ready           = tag_prefetch_probe_ready;
  assign prefetch_cache_probe_count = '0;

  logic unused;
  assign unused = ^{coord_cache_trace_valid, coord_cache_trace, timing_flip_valid, timing_flip_band,
                    data_prefetch_pair_valid, data_prefetch_pair_tag};

endmodule
