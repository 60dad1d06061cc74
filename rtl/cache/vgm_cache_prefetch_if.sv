// =============================================================================
// vgm_cache_prefetch_if.sv : prefetch probe slot and MSHR reserve
// =============================================================================
module vgm_cache_prefetch_if
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter int unsigned MSHR_RESERVE = 8
) (
    // tag stage activity
    input  logic                 tag_demand_accept,
    input  logic  [MCOUNT_W-1:0] mshr_tag_free_count,
    // probe port of the prefetch engine
    input  logic                 prefetch_probe_valid,
    output logic                 prefetch_probe_ready,
    input  tile_t                prefetch_probe_tile,
    input  logic  [BUFNUM_W-1:0] prefetch_probe_num,
    // slot state for the engine
    output logic                 prefetch_slot_free,
    output logic                 prefetch_mshr_ok
);

  // A probe may use a tag-stage cycle that carries no accepted demand window
  // and only while a reserve of MSHRs is left for demand misses.
  assign prefetch_slot_free = !tag_demand_accept;
  assign prefetch_mshr_ok = mshr_tag_free_count > MCOUNT_W'(MSHR_RESERVE);

  // Probes are not taken in this release, so the port never accepts
  assign prefetch_probe_ready = 1'b0;

  logic unused_probe;
  assign unused_probe = ^{prefetch_probe_valid, prefetch_probe_tile, prefetch_probe_num};

endmodule
