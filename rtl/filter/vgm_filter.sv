// =============================================================================
// vgm_filter.sv : PORT SKELETON, body to be written
// =============================================================================
module vgm_filter
  import vgm_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,
  input  logic          cache_filter_valid,
  output logic          filter_cache_ready,
  input  cache_window_t cache_filter_window,
  output logic          filter_lb_valid,
  input  logic          lb_filter_ready,
  output pixel_pair_t   filter_lb_pair
);
endmodule
