// =============================================================================
// vgm_coord_trace_segment.sv : trace segment ranges and output queue
// =============================================================================
module vgm_coord_trace_segment
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
#(
  parameter  int unsigned OUT_DEPTH = 8,
  localparam int unsigned COUNT_W   = $clog2(OUT_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  // Tiles of each point, channels 0 to 2 in turn
  input logic       tile_valid,
  input logic       tile_inside,
  input tile_span_t tile_span,
  input point_tag_t tile_tag,
  input logic       tile_first,

  // Line being traced
  input logic [FRAME_TAG_W-1:0] line_tag,
  input logic                   line_flip,
  input logic                   line_restart,
  input logic [     LINE_W-1:0] line_number,
  input logic                   line_border,
  input logic [    TSPAN_W-1:0] line_tiles_x_max,
  input logic [    TSPAN_W-1:0] line_tiles_y_max,

  // Segments
  output logic                     segment_push,
  output logic                     segment_push_ready,
  output logic       [COUNT_W-1:0] segment_count,
  output logic                     coord_cache_trace_valid,
  input  logic                     cache_coord_trace_ready,
  output trace_seg_t               coord_cache_trace
);

  // ---------------------------------------------------------------------------
  // Segments from consecutive points
  // ---------------------------------------------------------------------------
  function automatic logic signed [TSPAN_W-1:0] clip(input logic signed [TSPAN_W-1:0] value,
                                                     input logic [TSPAN_W-1:0] limit);
    if (value < 0) begin
      return '0;
    end else if (value > $signed(limit)) begin
      return limit;
    end
    return value;
  endfunction

  tile_span_t                     last_span_q    [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] last_inside_q;
  tile_span_t                     merged;
  logic                           merged_valid;
  logic                           merged_outside;
  tile_range_t [NUM_CHANNELS-1:0] seg_range_q;
  logic        [NUM_CHANNELS-1:0] seg_valid_q;
  logic                           push_q;
  logic        [       SEG_W-1:0] push_segment_q;
  logic                           push_last_q;
  trace_seg_t                     push_seg;
  logic        [             1:0] tile_chan;

  assign tile_chan = chan_index(tile_tag.chan);

  always_comb begin
    merged.x_lo = (last_span_q[tile_chan].x_lo < tile_span.x_lo) ?
                  last_span_q[tile_chan].x_lo : tile_span.x_lo;
    merged.y_lo = (last_span_q[tile_chan].y_lo < tile_span.y_lo) ?
                  last_span_q[tile_chan].y_lo : tile_span.y_lo;
    merged.x_hi = (last_span_q[tile_chan].x_hi > tile_span.x_hi) ?
                  last_span_q[tile_chan].x_hi : tile_span.x_hi;
    merged.y_hi = (last_span_q[tile_chan].y_hi > tile_span.y_hi) ?
                  last_span_q[tile_chan].y_hi : tile_span.y_hi;
    merged_outside = (merged.x_hi < 0) || (merged.y_hi < 0) ||
        (merged.x_lo > $signed(line_tiles_x_max)) || (merged.y_lo > $signed(line_tiles_y_max));
    merged_valid = last_inside_q[tile_chan] && tile_inside && !(line_border && merged_outside);
  end

  always_ff @(posedge clk) begin
    if (tile_valid) begin
      last_span_q[tile_chan]       <= tile_span;
      last_inside_q[tile_chan]     <= tile_inside;
      seg_valid_q[tile_chan]       <= merged_valid;
      seg_range_q[tile_chan].lo.tx <= TILE_W'(clip(merged.x_lo, line_tiles_x_max));
      seg_range_q[tile_chan].lo.ty <= TILE_W'(clip(merged.y_lo, line_tiles_y_max));
      seg_range_q[tile_chan].hi.tx <= TILE_W'(clip(merged.x_hi, line_tiles_x_max));
      seg_range_q[tile_chan].hi.ty <= TILE_W'(clip(merged.y_hi, line_tiles_y_max));
      push_segment_q               <= SEG_W'(tile_tag.index - 1'b1);
      push_last_q                  <= tile_tag.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= tile_valid && (tile_tag.chan == 2'd2) && !tile_first;
    end
  end

  assign segment_push = push_q;

  always_comb begin
    push_seg.frame_tag    = line_tag;
    push_seg.flip         = line_flip;
    push_seg.restart      = line_restart;
    push_seg.line         = line_number;
    push_seg.segment      = push_segment_q;
    push_seg.last_segment = push_last_q;
    push_seg.chan_valid   = seg_valid_q;
    push_seg.range        = seg_range_q;
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // The push is promised by the column start, so the queue is never full
  // here, which the bound checker asserts with the push ready.
  vgm_fifo #(
    .WIDTH($bits(trace_seg_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_q),
    .push_ready(segment_push_ready),
    .push_data (push_seg),
    .pop_valid (coord_cache_trace_valid),
    .pop_ready (cache_coord_trace_ready),
    .pop_data  (coord_cache_trace),
    .fifo_count(segment_count)
  );

endmodule
