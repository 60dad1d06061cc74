// =============================================================================
// vgm_cache_stats_report.sv : per-line cache report of a performance build
// =============================================================================
module vgm_cache_stats_report
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are printed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    input logic                         rst_n,
    input logic                         coord_cache_valid,
    input coord_pair_t                  coord_cache_pair,
    input logic                         coord_cache_trace_valid,
    input logic                         cache_coord_trace_ready,
    input trace_seg_t                   coord_cache_trace,
    input logic        [  BANK_NUM-1:0] tag_mshr_alloc,
    input logic                         tag_stats_probe_fill,
    input logic                         cache_stats_pair_offered,
    input logic                         cache_stats_pair_accepted,
    input logic                         cache_stats_probe_issued,
    input logic        [  MCOUNT_W-1:0] cache_stats_mshr_busy
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Line totals
  // ---------------------------------------------------------------------------
  // Each input line prints its cycles, pairs, fills by cause, probes and peak
  // MSHR occupancy once the first pair of the next line is taken. Every trace
  // line prints when its first segment is taken.
  logic                   report_open_q;
  logic [     LINE_W-1:0] report_line_q;
  logic [FRAME_TAG_W-1:0] report_tag_q;
  logic [           63:0] report_start_q;
  logic [           31:0] report_offered_q;
  logic [           31:0] report_pairs_q;
  logic [           31:0] report_demand_q;
  logic [           31:0] report_probe_fills_q;
  logic [           31:0] report_probes_q;
  logic [   MCOUNT_W-1:0] report_peak_q;
  logic                   report_next;
  logic [           31:0] report_allocs;

  assign report_next = cache_stats_pair_accepted &&
      (!report_open_q || (coord_cache_pair.tag.line != report_line_q) ||
       (coord_cache_pair.tag.frame_tag != report_tag_q));

  always_comb begin
    report_allocs = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      report_allocs = report_allocs + 32'(tag_mshr_alloc[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_open_q        <= 1'b0;
      report_line_q        <= '0;
      report_tag_q         <= '0;
      report_start_q       <= '0;
      report_offered_q     <= '0;
      report_pairs_q       <= '0;
      report_demand_q      <= '0;
      report_probe_fills_q <= '0;
      report_probes_q      <= '0;
      report_peak_q        <= '0;
    end else if (report_next) begin
      if (report_open_q) begin
        $display(
            "cache line %m frame_tag %0d line %0d from %0d to %0d: offered %0d pairs %0d demand_fills %0d probe_fills %0d probes %0d peak_mshr %0d",
            report_tag_q, report_line_q, report_start_q / 2, $time / 2, report_offered_q,
            report_pairs_q, report_demand_q, report_probe_fills_q, report_probes_q, report_peak_q);
      end
      report_open_q        <= 1'b1;
      report_line_q        <= coord_cache_pair.tag.line;
      report_tag_q         <= coord_cache_pair.tag.frame_tag;
      report_start_q       <= $time;
      report_offered_q     <= 32'(cache_stats_pair_offered);
      report_pairs_q       <= 32'd1;
      report_demand_q      <= report_allocs - 32'(tag_stats_probe_fill);
      report_probe_fills_q <= 32'(tag_stats_probe_fill);
      report_probes_q      <= 32'(cache_stats_probe_issued);
      report_peak_q        <= cache_stats_mshr_busy;
    end else begin
      report_offered_q     <= report_offered_q + 32'(cache_stats_pair_offered);
      report_pairs_q       <= report_pairs_q + 32'(cache_stats_pair_accepted);
      report_demand_q      <= report_demand_q + report_allocs - 32'(tag_stats_probe_fill);
      report_probe_fills_q <= report_probe_fills_q + 32'(tag_stats_probe_fill);
      report_probes_q      <= report_probes_q + 32'(cache_stats_probe_issued);
      if (cache_stats_mshr_busy > report_peak_q) begin
        report_peak_q <= cache_stats_mshr_busy;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trace against the pixel path
  // ---------------------------------------------------------------------------
  // The green range of the middle segment is printed beside the green tile of
  // the middle pair, so the trace can be compared with the pixel path.
  always_ff @(posedge clk) begin
    if (rst_n && coord_cache_trace_valid && cache_coord_trace_ready) begin
      if (coord_cache_trace.segment == SEG_W'(67)) begin
        $display(
            "cache trace middle %m frame_tag %0d line %0d flip %0d at %0d: green tiles %0d..%0d, %0d..%0d",
            coord_cache_trace.frame_tag, coord_cache_trace.line, coord_cache_trace.flip, $time / 2,
            coord_cache_trace.range[1].lo.tx, coord_cache_trace.range[1].hi.tx,
            coord_cache_trace.range[1].lo.ty, coord_cache_trace.range[1].hi.ty);
      end
      if (coord_cache_trace.segment == '0) begin
        $display("cache trace %m frame_tag %0d line %0d flip %0d restart %0d at %0d: mshr %0d",
                 coord_cache_trace.frame_tag, coord_cache_trace.line, coord_cache_trace.flip,
                 coord_cache_trace.restart, $time / 2, cache_stats_mshr_busy);
      end
    end
    if (rst_n && cache_stats_pair_accepted && coord_cache_pair.tag.x == LINE_W'(1080)) begin
      $display("cache pair middle %m frame_tag %0d line %0d at %0d: green tile %0d, %0d",
               coord_cache_pair.tag.frame_tag, coord_cache_pair.tag.line, $time / 2,
               coord_cache_pair.coord[1].u >>> 10, coord_cache_pair.coord[1].v >>> 10);
    end
  end

endmodule

`ifdef VGM_STATS
bind vgm_texel_cache vgm_cache_stats_report u_stats_report (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .coord_cache_valid        (coord_cache_valid),
    .coord_cache_pair         (coord_cache_pair),
    .coord_cache_trace_valid  (coord_cache_trace_valid),
    .cache_coord_trace_ready  (cache_coord_trace_ready),
    .coord_cache_trace        (coord_cache_trace),
    .tag_mshr_alloc           (tag_mshr_alloc),
    .tag_stats_probe_fill     (tag_stats_probe_fill),
    .cache_stats_pair_offered (cache_stats_pair_offered),
    .cache_stats_pair_accepted(cache_stats_pair_accepted),
    .cache_stats_probe_issued (cache_stats_probe_issued),
    .cache_stats_mshr_busy    (cache_stats_mshr_busy)
);
`endif
