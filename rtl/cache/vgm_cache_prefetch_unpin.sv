// =============================================================================
// vgm_cache_prefetch_unpin.sv : flip pin release after the flip band's first line
// =============================================================================
module vgm_cache_prefetch_unpin
  import vgm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   timing_flip_valid,
    input  logic      [BAND_W-1:0] timing_flip_band,
    input  logic                   data_prefetch_pair_valid,
    input  pair_tag_t              data_prefetch_pair_tag,
    output logic                   prefetch_tag_unpin
);

  // ---------------------------------------------------------------------------
  // Armed flip band
  // ---------------------------------------------------------------------------
  // The flip signals fall when the flip band's job issues. From then on the
  // band's first line is watched on the data stage.
  logic              flip_armed_q;
  logic [BAND_W-1:0] flip_band_q;
  logic              flip_issue;
  logic [LINE_W-1:0] flip_first_line;

  assign flip_issue      = flip_armed_q && !timing_flip_valid;
  assign flip_first_line = LINE_W'({flip_band_q, LINE_IN_BAND_W'(0)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_armed_q <= 1'b0;
    end else begin
      flip_armed_q <= timing_flip_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_band_q <= '0;
    end else if (timing_flip_valid) begin
      flip_band_q <= timing_flip_band;
    end
  end

  // ---------------------------------------------------------------------------
  // Watched line
  // ---------------------------------------------------------------------------
  // The data stage passes lines in order, so a pair of a later line of the
  // band also ends the watch. That covers a first line cut short by a missed
  // deadline, whose last pair never arrives.
  logic              watch_q;
  logic [LINE_W-1:0] watch_first_q;
  logic [LINE_W-1:0] watch_last_q;
  logic              line_passed;
  logic              unpin_next;
  logic              unpin_q;

  assign line_passed = watch_q && data_prefetch_pair_valid &&
                       ((data_prefetch_pair_tag.line == watch_first_q &&
                         data_prefetch_pair_tag.last_in_line) ||
                        (data_prefetch_pair_tag.line > watch_first_q &&
                         data_prefetch_pair_tag.line <= watch_last_q));

  // A second flip band issuing while the first is still watched releases the
  // older pins at once, so a watch is never lost.
  assign unpin_next = line_passed || (flip_issue && watch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
    end else if (flip_issue) begin
      watch_q <= 1'b1;
    end else if (line_passed) begin
      watch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_first_q <= '0;
      watch_last_q  <= '0;
    end else if (flip_issue) begin
      watch_first_q <= flip_first_line;
      watch_last_q  <= flip_first_line + LINE_W'(BAND_LINES - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpin_q <= 1'b0;
    end else begin
      unpin_q <= unpin_next;
    end
  end

  assign prefetch_tag_unpin = unpin_q;

  // Pixel position, epoch and frame tag are not needed
  logic unused_tag;
  assign unused_tag = ^{data_prefetch_pair_tag.x, data_prefetch_pair_tag.epoch,
                        data_prefetch_pair_tag.frame_tag};

endmodule
