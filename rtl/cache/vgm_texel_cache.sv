// =============================================================================
// vgm_texel_cache.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_texel_cache
  import vgm_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,
  input  logic          coord_cache_valid,
  output logic          cache_coord_ready,
  input  coord_pair_t   coord_cache_pair,
  output logic          cache_filter_valid,
  input  logic          filter_cache_ready,
  output cache_window_t cache_filter_window,
  output logic          cache_axi_fill_valid,
  input  logic          axi_cache_fill_ready,
  output fill_req_t     cache_axi_fill,
  input  logic          axi_cache_beat_valid,
  input  fill_beat_t    axi_cache_beat,
  output logic          cache_regs_fill_error
);
endmodule
