// =============================================================================
// vgm_cache_stats_report.sv : per-line cache report of a performance build
// =============================================================================
module vgm_cache_stats_report
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    // Whole structures are ported in, and only some fields are printed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      coord_cache_valid,
    input coord_pair_t                               coord_cache_pair,
    input logic                                      coord_cache_trace_valid,
    input logic                                      cache_coord_trace_ready,
    input trace_seg_t                                coord_cache_trace,
    input logic        [BANK_NUM-1:0]                tag_rid_alloc,
    input alloc_t      [BANK_NUM-1:0]                tag_rid_alloc_info,
    input logic        [BANK_NUM-1:0][READ_ID_W-1:0] alloc_rid,
    input logic                                      axi_cache_beat_valid,
    input fill_beat_t                                axi_cache_beat,
    input logic        [  BANK_W:0]                  tag_stats_probe_fill,
    input logic                                      cache_stats_pair_offered,
    input logic                                      cache_stats_pair_accepted,
    input logic                                      cache_stats_probe_issued,
    input logic                                      cache_stats_probe_busy,
    input logic        [RCOUNT_W-1:0]                cache_stats_rid_busy,
    input logic        [SCOUNT_W-1:0]                cache_stats_slot_busy,
    input logic                                      cache_stats_slot_wait
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Refetches
  // ---------------------------------------------------------------------------
  // A tile allocated again while an earlier fill of it is still outstanding,
  // which happens when its way was reallocated before the fill returned.
  logic  [READ_ID_NUM-1:0]               fill_open_q;
  tile_t [READ_ID_NUM-1:0]               fill_tile_q;
  logic  [READ_ID_NUM-1:0][BUFNUM_W-1:0] fill_num_q;
  logic  [           31:0]               refetches;

  always_comb begin
    refetches = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      if (tag_rid_alloc[b]) begin
        for (int r = 0; r < READ_ID_NUM; r++) begin
          if (fill_open_q[r] && (fill_tile_q[r] == tag_rid_alloc_info[b].tile) &&
              (fill_num_q[r] == tag_rid_alloc_info[b].num)) begin
            refetches = refetches + 32'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open_q <= '0;
    end else begin
      if (axi_cache_beat_valid && axi_cache_beat.beat) begin
        fill_open_q[axi_cache_beat.rid] <= 1'b0;
      end
      for (int b = 0; b < BANK_NUM; b++) begin
        if (tag_rid_alloc[b]) begin
          fill_open_q[alloc_rid[b]] <= 1'b1;
          fill_tile_q[alloc_rid[b]] <= tag_rid_alloc_info[b].tile;
          fill_num_q[alloc_rid[b]]  <= tag_rid_alloc_info[b].num;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line totals
  // ---------------------------------------------------------------------------
  // Each input line prints its cycles, pairs, fills by cause, probes, refetches
  // and peak read-ID and slot occupancy once the first pair of the next line is
  // taken. Every trace line prints when its first segment is taken.
  logic                   report_open_q;
  logic [     LINE_W-1:0] report_line_q;
  logic [FRAME_TAG_W-1:0] report_tag_q;
  logic [           63:0] report_start_q;
  logic [           31:0] report_offered_q;
  logic [           31:0] report_pairs_q;
  logic [           31:0] report_demand_q;
  logic [           31:0] report_probe_fills_q;
  logic [           31:0] report_probes_q;
  logic [           31:0] report_probe_busy_q;
  logic [   RCOUNT_W-1:0] report_peak_q;
  logic [   SCOUNT_W-1:0] report_slot_peak_q;
  logic [           31:0] report_slot_wait_q;
  logic [           31:0] report_refetch_q;
  logic                   report_next;
  logic [           31:0] report_allocs;

  assign report_next = cache_stats_pair_accepted &&
      (!report_open_q || (coord_cache_pair.tag.line != report_line_q) ||
       (coord_cache_pair.tag.frame_tag != report_tag_q));

  always_comb begin
    report_allocs = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      report_allocs = report_allocs + 32'(tag_rid_alloc[b]);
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
      report_probe_busy_q  <= '0;
      report_peak_q        <= '0;
      report_slot_peak_q   <= '0;
      report_slot_wait_q   <= '0;
      report_refetch_q     <= '0;
    end else if (report_next) begin
      if (report_open_q) begin
        $display(
            "cache line %m frame_tag %0d line %0d from %0d to %0d: offered %0d pairs %0d demand_fills %0d probe_fills %0d probes %0d probe_busy %0d peak_rid %0d peak_slot %0d slot_wait %0d refetch %0d",
            report_tag_q, report_line_q, report_start_q / 2, $time / 2, report_offered_q,
            report_pairs_q, report_demand_q, report_probe_fills_q, report_probes_q,
            report_probe_busy_q, report_peak_q,
            report_slot_peak_q, report_slot_wait_q, report_refetch_q);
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
      report_probe_busy_q  <= 32'(cache_stats_probe_busy);
      report_peak_q        <= cache_stats_rid_busy;
      report_slot_peak_q   <= cache_stats_slot_busy;
      report_slot_wait_q   <= 32'(cache_stats_slot_wait);
      report_refetch_q     <= refetches;
    end else begin
      report_offered_q     <= report_offered_q + 32'(cache_stats_pair_offered);
      report_pairs_q       <= report_pairs_q + 32'(cache_stats_pair_accepted);
      report_demand_q      <= report_demand_q + report_allocs - 32'(tag_stats_probe_fill);
      report_probe_fills_q <= report_probe_fills_q + 32'(tag_stats_probe_fill);
      report_probes_q      <= report_probes_q + 32'(cache_stats_probe_issued);
      report_probe_busy_q  <= report_probe_busy_q + 32'(cache_stats_probe_busy);
      report_slot_wait_q   <= report_slot_wait_q + 32'(cache_stats_slot_wait);
      report_refetch_q     <= report_refetch_q + refetches;
      if (cache_stats_rid_busy > report_peak_q) begin
        report_peak_q <= cache_stats_rid_busy;
      end
      if (cache_stats_slot_busy > report_slot_peak_q) begin
        report_slot_peak_q <= cache_stats_slot_busy;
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
        $display(
            "cache trace %m frame_tag %0d line %0d flip %0d restart %0d at %0d: rid %0d slot %0d",
            coord_cache_trace.frame_tag, coord_cache_trace.line, coord_cache_trace.flip,
            coord_cache_trace.restart, $time / 2, cache_stats_rid_busy, cache_stats_slot_busy);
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
    .tag_rid_alloc            (tag_rid_alloc),
    .tag_rid_alloc_info       (tag_rid_alloc_info),
    .alloc_rid                (u_rid.alloc_rid),
    .axi_cache_beat_valid     (axi_cache_beat_valid),
    .axi_cache_beat           (axi_cache_beat),
    .tag_stats_probe_fill     (tag_stats_probe_fill),
    .cache_stats_pair_offered (cache_stats_pair_offered),
    .cache_stats_pair_accepted(cache_stats_pair_accepted),
    .cache_stats_probe_issued (cache_stats_probe_issued),
    .cache_stats_probe_busy   (cache_stats_probe_busy),
    .cache_stats_rid_busy     (cache_stats_rid_busy),
    .cache_stats_slot_busy    (cache_stats_slot_busy),
    .cache_stats_slot_wait    (cache_stats_slot_wait)
);
`endif
