// =============================================================================
// vgm_cache_prefetch_if.sv : probe slot and MSHR reserve
// =============================================================================
module vgm_cache_prefetch_if
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // tag stage activity
    input  logic                tag_probe_port_free,
    input  logic                tag_probe_slot_free,
    input  logic [MCOUNT_W-1:0] mshr_tag_free_count,
    // probe handshake
    input  logic                prefetch_tag_probe_valid,
    output logic                tag_prefetch_probe_ready,
    output logic                tag_probe_accept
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

  // A probe needs a read copy of its bank that the entering demand request
  // leaves unused, and more than the reserve of MSHRs free for demand misses.
  assign tag_prefetch_probe_ready = running_q && tag_probe_port_free && tag_probe_slot_free &&
                                    (mshr_tag_free_count > MCOUNT_W'(MSHR_RESERVE));
  assign tag_probe_accept = prefetch_tag_probe_valid && tag_prefetch_probe_ready;

endmodule
