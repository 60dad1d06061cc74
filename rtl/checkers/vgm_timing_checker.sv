// =============================================================================
// vgm_timing_checker.sv : raster, job and flip assertions
// =============================================================================
module vgm_timing_checker
  import vgm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   regs_timing_flip_arm,
    input logic                   timing_regs_flip_pending,
    input logic                   timing_regs_flip_replaced,
    input logic                   timing_job_valid,
    input logic [     BAND_W-1:0] timing_job_band,
    input logic                   timing_job_last_band,
    input logic                   timing_job_flip,
    input logic [     BAND_W-1:0] timing_next_band,
    input logic [     BAND_W-1:0] timing_num_bands,
    input logic                   timing_rollover,
    input logic                   timing_slot_valid,
    input logic [     LINE_W-1:0] timing_slot_line,
    input logic                   timing_slot_first_line,
    input logic [FRAME_TAG_W-1:0] timing_slot_frame_tag,
    input logic                   timing_vblank_start,
    input logic                   timing_start,
    input logic [     LINE_W-1:0] timing_start_h_total,
    input logic [     LINE_W-1:0] timing_start_v_total,
    input logic [     LINE_W-1:0] timing_start_v_active,
    input logic [           15:0] timing_start_job_lead,
    input logic [           23:0] timing_start_flip_lead,
    input logic                   timing_flip_search_miss,
    input logic                   timing_flip_valid,
    input logic [     BAND_W-1:0] timing_flip_band,
    input logic [     BAND_W-1:0] timing_regs_flip_band,
    input logic [LINE_ADDR_W-1:0] timing_flip_base,
    input logic [LINE_ADDR_W-1:0] timing_job_base,
    input logic [FRAME_TAG_W-1:0] timing_job_frame_tag,
    input logic [FRAME_TAG_W-1:0] timing_frame_tag
);

  // Job issue
  a_job_band :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_job_valid |-> (timing_job_band == timing_next_band) &&
                         (timing_job_band < timing_num_bands));

  a_next_band_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (timing_job_valid && !timing_job_last_band) |=>
      timing_next_band == $past(
      timing_next_band
  ) + 1'b1);

  a_next_band_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (timing_job_valid && timing_job_last_band) |=> timing_next_band == '0);

  a_next_band_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !timing_job_valid && !timing_rollover |=> $stable(
      timing_next_band
  ));

  // Rollover
  a_rollover_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_rollover |-> timing_start || (timing_job_valid && timing_job_last_band));

  a_rollover_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    (timing_job_valid && timing_job_last_band) |-> timing_rollover);

  a_start_vblank :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_start |-> timing_vblank_start && !timing_job_valid);

  // Raster
  a_slot_vblank :
  assert property (@(posedge clk) disable iff (!rst_n) !(timing_slot_valid && timing_vblank_start));

  a_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_slot_valid |-> timing_slot_first_line == (timing_slot_line == '0));

  // Band 0 issues at or before its frame's first slot and after the one of
  // the frame before, so a first line carries the newest band 0's tag.
  logic                   band0_seen_q;
  logic [FRAME_TAG_W-1:0] band0_tag_q;
  logic                   band0_now;
  logic [FRAME_TAG_W-1:0] band0_tag;

  assign band0_now = timing_job_valid && (timing_job_band == '0);
  assign band0_tag = band0_now ? timing_job_frame_tag : band0_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band0_seen_q <= 1'b0;
      band0_tag_q  <= '0;
    end else if (band0_now) begin
      band0_seen_q <= 1'b1;
      band0_tag_q  <= timing_job_frame_tag;
    end
  end

  a_slot_frame_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_slot_valid && timing_slot_first_line |-> (band0_seen_q || band0_now) &&
                                                    (timing_slot_frame_tag == band0_tag));

  // Flips
  a_flip_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (timing_job_valid && timing_job_flip) |-> timing_regs_flip_pending);

  a_flip_pending_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      timing_regs_flip_pending
  ) |-> $past(
      regs_timing_flip_arm
  ));

  a_flip_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
    (timing_flip_valid == timing_regs_flip_pending) &&
    (!timing_flip_valid || (timing_flip_band == timing_regs_flip_band)));

  a_flip_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_flip_valid && !regs_timing_flip_arm && !timing_start &&
      !(timing_job_valid && timing_job_flip) |=>
      timing_flip_valid && $stable(
      timing_flip_band
  ) && $stable(
      timing_flip_base
  ));

  a_flip_job_base :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_job_valid && timing_job_flip |-> (timing_job_base == timing_flip_base) &&
                                            (timing_job_band == timing_flip_band));

  // Frame tags
  a_job_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_job_valid |-> timing_job_frame_tag == timing_frame_tag);

  a_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_rollover |=> timing_frame_tag == $past(
      timing_frame_tag
  ) + 1'b1);

  a_tag_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !timing_rollover |=> $stable(
      timing_frame_tag
  ));

  // An arm in the start cycle takes its band from sums of the cycle before
  a_arm_at_start_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_timing_flip_arm && timing_start |-> $past(rst_n) && $stable(timing_start_h_total) &&
      $stable(timing_start_v_total) && $stable(timing_start_v_active) &&
      $stable(timing_start_job_lead) && $stable(timing_start_flip_lead));

  // The flip band search covers a limited number of bands past a rollover
  a_flip_band_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_timing_flip_arm |-> !timing_flip_search_miss);

  a_replaced_cause :
  assert property (@(posedge clk) disable iff (!rst_n) timing_regs_flip_replaced |-> $past(
      regs_timing_flip_arm
  ) && $past(
      timing_regs_flip_pending
  ));

endmodule

bind vgm_timing vgm_timing_checker u_timing_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_timing_flip_arm     (regs_timing_flip_arm),
    .timing_regs_flip_pending (timing_regs_flip_pending),
    .timing_regs_flip_replaced(timing_regs_flip_replaced),
    .timing_job_valid         (timing_job_valid),
    .timing_job_band          (timing_job.band),
    .timing_job_last_band     (timing_job.last_band),
    .timing_job_flip          (timing_job.flip),
    .timing_next_band         (timing_next_band),
    .timing_num_bands         (timing_num_bands),
    .timing_rollover          (timing_rollover),
    .timing_slot_valid        (timing_slot_valid),
    .timing_slot_line         (timing_slot.line),
    .timing_slot_first_line   (timing_slot.first_line),
    .timing_slot_frame_tag    (timing_slot.frame_tag),
    .timing_vblank_start      (timing_vblank_start),
    .timing_start             (start_now),
    .timing_start_h_total     (regs_timing_cfg.h_total),
    .timing_start_v_total     (cfg_v_total),
    .timing_start_v_active    (regs_timing_cfg.v_active),
    .timing_start_job_lead    (regs_timing_cfg.job_lead),
    .timing_start_flip_lead   (regs_timing_cfg.flip_lead),
    .timing_flip_search_miss  (flip_search_miss),
    .timing_flip_valid        (timing_flip_valid),
    .timing_flip_band         (timing_flip_band),
    .timing_regs_flip_band    (timing_regs_flip_band),
    .timing_flip_base         (timing_flip_src.base),
    .timing_job_base          (timing_job.src.base),
    .timing_job_frame_tag     (timing_job.frame_tag),
    .timing_frame_tag         (frame_q.frame_tag)
);
