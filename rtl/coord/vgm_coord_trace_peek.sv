// =============================================================================
// vgm_coord_trace_peek.sv : newer pose for a frame's first lines
// =============================================================================
module vgm_coord_trace_peek
  import vgm_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Newest accepted pose
  input logic        pose_coord_peek_valid,
  input homography_t pose_coord_peek_hom,

  // A lookahead line of a band 0 not yet issued begins
  input logic                   look_band0_start,
  input logic [FRAME_TAG_W-1:0] look_frame_tag,

  // Lines taken for the pixel path
  input logic                   lines_trace_accept,
  input logic [     BAND_W-1:0] line_band,
  input logic [FRAME_TAG_W-1:0] line_frame_tag,

  output logic peek_restart
);

  // A frame's first lines are traced with the newest pose before its band 0
  // issues. When a newer pose is accepted after such a line was begun and
  // before band 0 issues, the lookahead starts over at line 0 with restart,
  // as the flip trace does. The pose unit's newest homography changes with
  // every accepted pose.
  homography_t                   peek_prev_q;
  logic                          peek_seen_q;
  logic                          peek_new;
  logic                          band0_q;
  logic        [FRAME_TAG_W-1:0] frame_q;
  logic                          band0_issue;

  assign peek_new = pose_coord_peek_valid && peek_seen_q && (pose_coord_peek_hom != peek_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_seen_q <= 1'b0;
    end else begin
      peek_seen_q <= pose_coord_peek_valid;
    end
  end

  always_ff @(posedge clk) begin
    peek_prev_q <= pose_coord_peek_hom;
  end

  assign band0_issue  = lines_trace_accept && (line_band == '0) && (line_frame_tag == frame_q);
  assign peek_restart = peek_new && band0_q && !band0_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band0_q <= 1'b0;
      frame_q <= '0;
    end else if (look_band0_start) begin
      band0_q <= 1'b1;
      frame_q <= look_frame_tag;
    end else if (peek_restart || band0_issue) begin
      band0_q <= 1'b0;
    end
  end

endmodule
