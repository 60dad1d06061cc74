// =============================================================================
// vgm_cache_port_checker.sv : pair input handshake and probe port
// =============================================================================
module vgm_cache_port_checker
  import vgm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        coord_cache_valid,
    input logic        cache_coord_ready,
    input coord_pair_t coord_cache_pair,
    input logic        prefetch_probe_ready
);

  // Source side rule, checked so that a faulty stimulus shows up here
  a_pair_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (coord_cache_valid && !cache_coord_ready) |=>
      (coord_cache_valid && $stable(
      coord_cache_pair
  )));

  a_no_probe :
  assert property (@(posedge clk) disable iff (!rst_n) !prefetch_probe_ready);

endmodule

bind vgm_texel_cache vgm_cache_port_checker u_port_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .coord_cache_valid   (coord_cache_valid),
    .cache_coord_ready   (cache_coord_ready),
    .coord_cache_pair    (coord_cache_pair),
    .prefetch_probe_ready(prefetch_probe_ready)
);
