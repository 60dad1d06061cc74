// =============================================================================
// vgm_enc_transform.sv : two-stage RGB to YCoCg-R transform
// =============================================================================
module vgm_enc_transform
  import vgm_pkg::*;
  import vgm_enc_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 ctl_xform_valid_s1,
  input  logic     [RGB_W-1:0] ctl_xform_rgb_s1,
  input  pix_tag_t             ctl_xform_tag_s1,
  output logic                 xform_group_valid_s3,
  output ycc_t                 xform_group_ycc_s3,
  output pix_tag_t             xform_group_tag_s3
);

  // ---------------------------------------------------------------------------
  // Stage 1: Co and t
  // ---------------------------------------------------------------------------
  logic [  COMP_W-1:0] red_s1;
  logic [  COMP_W-1:0] green_s1;
  logic [  COMP_W-1:0] blue_s1;
  logic [CHROMA_W-1:0] co_s1;
  logic [  COMP_W-1:0] t_s1;

  assign red_s1   = ctl_xform_rgb_s1[COMP_W-1:0];
  assign green_s1 = ctl_xform_rgb_s1[2*COMP_W-1:COMP_W];
  assign blue_s1  = ctl_xform_rgb_s1[3*COMP_W-1:2*COMP_W];

  // t lies between B and R, so it always fits ten bits
  assign co_s1    = {1'b0, red_s1} - {1'b0, blue_s1};
  assign t_s1     = COMP_W'({1'b0, blue_s1} + {co_s1[CHROMA_W-1], co_s1[CHROMA_W-1:1]});

  logic                    valid_s2;
  logic     [CHROMA_W-1:0] co_s2;
  logic     [  COMP_W-1:0] t_s2;
  logic     [  COMP_W-1:0] green_s2;
  pix_tag_t                tag_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= ctl_xform_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_xform_valid_s1) begin
      co_s2    <= co_s1;
      t_s2     <= t_s1;
      green_s2 <= green_s1;
      tag_s2   <= ctl_xform_tag_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: Cg and Y
  // ---------------------------------------------------------------------------
  logic [CHROMA_W-1:0] cg_s2;
  logic [  COMP_W-1:0] luma_s2;

  assign cg_s2   = {1'b0, green_s2} - {1'b0, t_s2};
  assign luma_s2 = COMP_W'({1'b0, t_s2} + {cg_s2[CHROMA_W-1], cg_s2[CHROMA_W-1:1]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xform_group_valid_s3 <= 1'b0;
    end else begin
      xform_group_valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      xform_group_ycc_s3.y  <= luma_s2;
      xform_group_ycc_s3.co <= co_s2;
      xform_group_ycc_s3.cg <= cg_s2;
      xform_group_tag_s3    <= tag_s2;
    end
  end

endmodule
