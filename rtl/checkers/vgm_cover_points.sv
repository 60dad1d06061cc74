// =============================================================================
// vgm_cover_points.sv : test plan cover points
// =============================================================================
module vgm_cover_points (
  input logic clk,
  input logic rst_n,
  input logic hit
);

  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n) hit);

endmodule

// -----------------------------------------------------------------------------
// Front end
// -----------------------------------------------------------------------------
bind vgm_pose vgm_cover_points u_cover_pose_late (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (accept && band_late)
);

bind vgm_timing vgm_cover_points u_cover_flip_taken (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (flip_take)
);

bind vgm_mesh_fetch vgm_cover_points u_cover_mesh_error_row (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (coord_mesh_rd_en && slot_q[read_slot].error)
);

// -----------------------------------------------------------------------------
// Texel cache
// -----------------------------------------------------------------------------
bind vgm_cache_window vgm_cover_points u_cover_split_pair (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (win_valid && win_ready && !win_last)
);

bind vgm_cache_rid vgm_cover_points u_cover_rid_exhausted (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (rid_tag_rid_count == '0)
);

bind vgm_cache_rid vgm_cover_points u_cover_slot_exhausted (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (rid_tag_slot_count == '0)
);

bind vgm_cache_tag_scrub vgm_cover_points u_cover_scrub_restart (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (restart && (pending_q != '0))
);

bind vgm_cache_queue vgm_cover_points u_cover_queue_full (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (count_q == QCOUNT_W'(QUEUE_DEPTH))
);

// -----------------------------------------------------------------------------
// Back end
// -----------------------------------------------------------------------------
bind vgm_line_buffer vgm_cover_points u_cover_copy_above (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (timing_lb_slot_valid && !slot_coded)
);

bind vgm_enc_rate_buffer vgm_cover_points u_cover_rate_no_room (
  .clk  (clk),
  .rst_n(rst_n),
  .hit  (!rate_ctl_room)
);
