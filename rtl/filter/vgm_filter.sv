// =============================================================================
// vgm_filter.sv : per-channel bilinear filter of pixel pairs
// =============================================================================
module vgm_filter
  import vgm_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                cache_filter_valid,
  output logic                filter_cache_ready,
  input  cache_window_t       cache_filter_window,
  output logic                filter_lb_valid,
  input  logic                lb_filter_ready,
  output pixel_pair_t         filter_lb_pair,
  output logic          [1:0] filter_lb_poison
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CHANNELS = NUM_CHANNELS;
  localparam int unsigned CORNERS = 4;
  localparam int unsigned WEIGHT_W = FRAC_W + 1;  // 256 - f, 1..256
  localparam int unsigned HORIZ_W = COMP_W + FRAC_W;  // 256 x 1023
  localparam int unsigned PRODUCT_W = HORIZ_W + WEIGHT_W;
  localparam int unsigned SHIFT = 2 * FRAC_W;
  localparam int unsigned ROUND = 1 << (SHIFT - 1);
  localparam int unsigned SUM_W = SHIFT + COMP_W;  // sum stays below 2^26
  localparam int unsigned OUT_DEPTH = 6;  // pipeline plus one
  localparam int unsigned OCC_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PAIR_W = $bits(pixel_pair_t);
  localparam int unsigned OUT_W = PAIR_W + 2;

  typedef logic [COMP_W-1:0] comp_t;
  typedef logic [HORIZ_W-1:0] horiz_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // Window-level fields carried down the pipeline
  typedef struct packed {
    pair_tag_t             tag;
    logic                  last;
    logic [RGB_W-1:0]      border_color;
    logic [FOOTPRINTS-1:0] serve;
    logic [FOOTPRINTS-1:0] filtered;      // served, channel valid, not poisoned
    logic [FOOTPRINTS-1:0] poisoned;      // served, channel valid, poisoned
  } window_info_t;

  // ---------------------------------------------------------------------------
  // Input handshake and output reservation
  // ---------------------------------------------------------------------------
  // Ready is a flop. Every accepted last window holds a slot of the output
  // FIFO until its pair leaves, so the pipeline itself never stalls and a
  // blocked line buffer reaches the cache only once the FIFO is spoken for.
  logic             window_accept;
  logic             pair_reserve;
  logic             pair_release;
  logic [OCC_W-1:0] out_reserved_q;
  logic [OCC_W-1:0] out_reserved_next;
  logic             filter_cache_ready_q;

  assign window_accept      = cache_filter_valid && filter_cache_ready_q;
  assign pair_reserve       = window_accept && cache_filter_window.last;
  assign filter_cache_ready = filter_cache_ready_q;

  always_comb begin
    out_reserved_next = out_reserved_q;
    if (pair_reserve && !pair_release) begin
      out_reserved_next = out_reserved_q + 1'b1;
    end else if (!pair_reserve && pair_release) begin
      out_reserved_next = out_reserved_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_reserved_q       <= '0;
      filter_cache_ready_q <= 1'b0;
    end else begin
      out_reserved_q       <= out_reserved_next;
      filter_cache_ready_q <= (out_reserved_next < OCC_W'(OUT_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: texel selection, outside texels and flags
  // ---------------------------------------------------------------------------
  logic                                       valid_s1;
  window_info_t                               info_s1;
  comp_t        [FOOTPRINTS-1:0][CORNERS-1:0] texel_s1;
  logic         [FOOTPRINTS-1:0][ FRAC_W-1:0] fx_s1;
  logic         [FOOTPRINTS-1:0][ FRAC_W-1:0] fy_s1;

  window_info_t                               info_in;
  comp_t        [FOOTPRINTS-1:0][CORNERS-1:0] texel_in;
  logic         [FOOTPRINTS-1:0][ FRAC_W-1:0] fx_in;
  logic         [FOOTPRINTS-1:0][ FRAC_W-1:0] fy_in;

  // Position (ox, oy) of the 8x8 window is tile [oy/4][ox/4], word 4(oy%4)+ox%4
  function automatic comp_t window_comp(input chan_window_t window, input logic [2:0] ox,
                                        input logic [2:0] oy);
    return window[oy[2]][ox[2]][{oy[1:0], ox[1:0]}];
  endfunction

  always_comb begin
    info_in.tag          = cache_filter_window.tag;
    info_in.last         = cache_filter_window.last;
    info_in.border_color = cache_filter_window.border_color;
    for (int f = 0; f < FOOTPRINTS; f++) begin
      footprint_sel_t sel;
      comp_t          border;
      chan_window_t   window;
      sel = cache_filter_window.sel[f];
      window = cache_filter_window.window[f%CHANNELS];
      border = cache_filter_window.border_color[COMP_W*(f%CHANNELS)+:COMP_W];
      fx_in[f] = sel.fx;
      fy_in[f] = sel.fy;
      info_in.serve[f] = sel.serve;
      info_in.filtered[f] = sel.serve && cache_filter_window.chan_valid[f] &&
                            !cache_filter_window.poison[f];
      info_in.poisoned[f] = sel.serve && cache_filter_window.chan_valid[f] &&
                            cache_filter_window.poison[f];

      // corners t00 t01 t10 t11
      texel_in[f][0] = window_comp(window, sel.x0, sel.y0);
      texel_in[f][1] = window_comp(window, sel.x1, sel.y0);
      texel_in[f][2] = window_comp(window, sel.x0, sel.y1);
      texel_in[f][3] = window_comp(window, sel.x1, sel.y1);
      for (int c = 0; c < CORNERS; c++) begin
        if (sel.outside[c]) begin
          texel_in[f][c] = border;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= window_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (window_accept) begin
      info_s1  <= info_in;
      texel_s1 <= texel_in;
      fx_s1    <= fx_in;
      fy_s1    <= fy_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: horizontal blend of the top and bottom rows
  // ---------------------------------------------------------------------------
  logic                                      valid_s2;
  window_info_t                              info_s2;
  horiz_t       [FOOTPRINTS-1:0]             top_s2;
  horiz_t       [FOOTPRINTS-1:0]             bottom_s2;
  logic         [FOOTPRINTS-1:0][FRAC_W-1:0] fy_s2;

  horiz_t       [FOOTPRINTS-1:0]             top_s1;
  horiz_t       [FOOTPRINTS-1:0]             bottom_s1;

  always_comb begin
    for (int f = 0; f < FOOTPRINTS; f++) begin
      logic [WEIGHT_W-1:0] left_weight;
      logic [WEIGHT_W-1:0] right_weight;
      left_weight = WEIGHT_W'(256) - WEIGHT_W'(fx_s1[f]);
      right_weight = WEIGHT_W'(fx_s1[f]);
      top_s1[f]    = HORIZ_W'(left_weight) * HORIZ_W'(texel_s1[f][0]) +
                     HORIZ_W'(right_weight) * HORIZ_W'(texel_s1[f][1]);
      bottom_s1[f] = HORIZ_W'(left_weight) * HORIZ_W'(texel_s1[f][2]) +
                     HORIZ_W'(right_weight) * HORIZ_W'(texel_s1[f][3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      info_s2   <= info_s1;
      top_s2    <= top_s1;
      bottom_s2 <= bottom_s1;
      fy_s2     <= fy_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: vertical products
  // ---------------------------------------------------------------------------
  logic                          valid_s3;
  window_info_t                  info_s3;
  product_t     [FOOTPRINTS-1:0] upper_s3;
  product_t     [FOOTPRINTS-1:0] lower_s3;

  product_t     [FOOTPRINTS-1:0] upper_s2;
  product_t     [FOOTPRINTS-1:0] lower_s2;

  always_comb begin
    for (int f = 0; f < FOOTPRINTS; f++) begin
      logic [WEIGHT_W-1:0] upper_weight;
      upper_weight = WEIGHT_W'(256) - WEIGHT_W'(fy_s2[f]);
      upper_s2[f]  = PRODUCT_W'(upper_weight) * PRODUCT_W'(top_s2[f]);
      lower_s2[f]  = PRODUCT_W'(fy_s2[f]) * PRODUCT_W'(bottom_s2[f]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      info_s3  <= info_s2;
      upper_s3 <= upper_s2;
      lower_s3 <= lower_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: rounding and accumulation of the pair
  // ---------------------------------------------------------------------------
  // A footprint that no window of the pair serves keeps the border color, and
  // the last window that serves it decides its value.
  logic                         pair_open_q;
  comp_t       [FOOTPRINTS-1:0] pair_comp_q;
  comp_t       [FOOTPRINTS-1:0] pair_comp_next;
  logic        [FOOTPRINTS-1:0] pair_poison_q;
  logic        [FOOTPRINTS-1:0] pair_poison_next;
  pixel_pair_t                  pair_out;
  logic        [           1:0] pair_out_poison;
  logic                         pair_push;

  always_comb begin
    for (int f = 0; f < FOOTPRINTS; f++) begin
      logic  [SUM_W-1:0] sum;
      comp_t             border;
      sum                 = SUM_W'(upper_s3[f]) + SUM_W'(lower_s3[f]) + SUM_W'(ROUND);
      border              = info_s3.border_color[COMP_W*(f%CHANNELS)+:COMP_W];
      pair_comp_next[f]   = pair_open_q ? pair_comp_q[f] : border;
      pair_poison_next[f] = pair_open_q && pair_poison_q[f];
      if (info_s3.filtered[f]) begin
        pair_comp_next[f] = comp_t'(sum >> SHIFT);
      end else if (info_s3.serve[f]) begin
        pair_comp_next[f] = border;
      end
      if (info_s3.serve[f]) begin
        pair_poison_next[f] = info_s3.poisoned[f];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
    end else if (valid_s3) begin
      pair_open_q <= !info_s3.last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      pair_comp_q   <= pair_comp_next;
      pair_poison_q <= pair_poison_next;
    end
  end

  always_comb begin
    pair_out.tag = info_s3.tag;
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        pair_out.rgb[p][COMP_W*c+:COMP_W] = pair_comp_next[CHANNELS*p+c];
      end
      pair_out_poison[p] = (pair_poison_next[CHANNELS*p+:CHANNELS] != '0);
    end
  end

  assign pair_push = valid_s3 && info_s3.last;

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  // Both are only read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OCC_W-1:0] out_count;
  logic             out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pair_release = filter_lb_valid && lb_filter_ready;

  vgm_fifo #(
    .WIDTH(OUT_W),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(pair_push),
    .push_ready(out_push_ready),
    .push_data ({pair_out_poison, pair_out}),
    .pop_valid (filter_lb_valid),
    .pop_ready (lb_filter_ready),
    .pop_data  ({filter_lb_poison, filter_lb_pair}),
    .fifo_count(out_count)
  );

endmodule
