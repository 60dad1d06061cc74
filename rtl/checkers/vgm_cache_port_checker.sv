// =============================================================================
// vgm_cache_port_checker.sv : pair, trace and probe handshakes
// =============================================================================
module vgm_cache_port_checker
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        coord_cache_valid,
    input logic        cache_coord_ready,
    input coord_pair_t coord_cache_pair,
    input logic        cache_coord_trace_ready,
    input logic        prefetch_tag_probe_valid,
    input logic        tag_prefetch_probe_ready,
    input probe_t      prefetch_tag_probe
);

  // Source side rules, checked so that a faulty stimulus shows up here
  a_pair_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (coord_cache_valid && !cache_coord_ready) |=>
      (coord_cache_valid && $stable(
      coord_cache_pair
  )));

  a_probe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prefetch_tag_probe_valid && !tag_prefetch_probe_ready) |=>
      (prefetch_tag_probe_valid && $stable(
      prefetch_tag_probe
  )));

  // Each tile of a probe lies in the bank of its position
  for (genvar b = 0; b < BANK_NUM; b++) begin : g_probe_bank
    a_probe_tile_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      (prefetch_tag_probe_valid && prefetch_tag_probe.tiles.need[b]) |->
        (tile_bank(
        prefetch_tag_probe.tiles.tile[b]
    ) == BANK_W'(b)));
  end

  // Nothing is accepted while the cache is in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> (!cache_coord_ready && !cache_coord_trace_ready && !tag_prefetch_probe_ready));

endmodule

bind vgm_texel_cache vgm_cache_port_checker u_port_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .coord_cache_valid       (coord_cache_valid),
    .cache_coord_ready       (cache_coord_ready),
    .coord_cache_pair        (coord_cache_pair),
    .cache_coord_trace_ready (cache_coord_trace_ready),
    .prefetch_tag_probe_valid(prefetch_tag_probe_valid),
    .tag_prefetch_probe_ready(tag_prefetch_probe_ready),
    .prefetch_tag_probe      (prefetch_tag_probe)
);
