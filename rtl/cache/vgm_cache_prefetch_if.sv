// =============================================================================
// vgm_cache_prefetch_if.sv : probe handshake and buffer number of a probe
// =============================================================================
module vgm_cache_prefetch_if
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // probe port free for a probe in this cycle
    input  logic                  tag_probe_port_free,
    // buffer numbers
    input  logic                  window_tag_newest_valid,
    input  logic [  BUFNUM_W-1:0] window_tag_newest_num,
    input  logic                  window_tag_flip_valid,
    input  logic [  BUFNUM_W-1:0] window_tag_flip_num,
    input  logic                  window_tag_num_claim,
    input  logic [  BUFNUM_W-1:0] window_tag_claim_num,
    input  logic [BUFNUM_NUM-1:0] scrub_tag_wait,
    // probe handshake
    input  logic                  prefetch_tag_probe_valid,
    output logic                  tag_prefetch_probe_ready,
    input  logic                  prefetch_tag_probe_next,
    output logic                  tag_probe_keep,
    output logic [  BUFNUM_W-1:0] tag_probe_num
);

  logic running_q;

  // Ready stays low until the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer number
  // ---------------------------------------------------------------------------
  // The armed flip buffer when next_buffer is set, else the buffer of the
  // probe's frame, which the window stage selects by frame tag. A probe for a
  // buffer without a number is taken and dropped, and one whose number is
  // being scrubbed or claimed waits.
  logic num_valid;
  logic num_blocked;

  always_comb begin
    if (prefetch_tag_probe_next) begin
      num_valid     = window_tag_flip_valid;
      tag_probe_num = window_tag_flip_num;
    end else begin
      num_valid     = window_tag_newest_valid;
      tag_probe_num = window_tag_newest_num;
    end
    num_blocked = num_valid && (scrub_tag_wait[tag_probe_num] ||
                                (window_tag_num_claim && (window_tag_claim_num == tag_probe_num)));
  end

  assign tag_prefetch_probe_ready = running_q && tag_probe_port_free && !num_blocked;
  assign tag_probe_keep = prefetch_tag_probe_valid && tag_prefetch_probe_ready && num_valid;

endmodule
