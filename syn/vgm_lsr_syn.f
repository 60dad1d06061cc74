rtl/vgm_pkg.sv
rtl/enc/vgm_enc_pkg.sv
rtl/cache/vgm_cache_pkg.sv
rtl/cache/vgm_cache_prefetch_pkg.sv
rtl/coord/vgm_coord_pkg.sv
rtl/common/vgm_reset_sync.sv
rtl/common/vgm_ram_asap7_pkg.sv
rtl/common/vgm_ram_hold_asap7.sv
rtl/common/vgm_ram_macros_asap7.sv
rtl/common/vgm_ram_1p_asap7.sv
rtl/common/vgm_ram_1r1w_asap7.sv
rtl/common/vgm_fifo.sv
rtl/regs/vgm_regs_bank.sv
rtl/regs/vgm_regs.sv
rtl/timing/vgm_band_sched.sv
rtl/timing/vgm_timing_slack.sv
rtl/timing/vgm_timing.sv
rtl/pose/vgm_pose_table.sv
rtl/pose/vgm_pose.sv
rtl/mesh/vgm_mesh_fetch.sv
rtl/coord/vgm_coord_delay.sv
rtl/coord/vgm_coord_csa.sv
rtl/coord/vgm_coord_mul.sv
rtl/coord/vgm_coord_recip_table.sv
rtl/coord/vgm_coord_recip.sv
rtl/coord/vgm_coord_divide.sv
rtl/coord/vgm_coord_round.sv
rtl/coord/vgm_coord_setup.sv
rtl/coord/vgm_coord_step.sv
rtl/coord/vgm_coord_cells.sv
rtl/coord/vgm_coord_lines.sv
rtl/coord/vgm_coord_trace_point.sv
rtl/coord/vgm_coord_trace_column.sv
rtl/coord/vgm_coord_trace_segment.sv
rtl/coord/vgm_coord_trace_peek.sv
rtl/coord/vgm_coord_trace.sv
rtl/coord/vgm_coord_gen.sv
rtl/cache/vgm_cache_window.sv
rtl/cache/vgm_cache_tag_bank.sv
rtl/cache/vgm_cache_tag_ram.sv
rtl/cache/vgm_cache_tag_scrub.sv
rtl/cache/vgm_cache_prefetch_if.sv
rtl/cache/vgm_cache_tag_probe.sv
rtl/cache/vgm_cache_tag.sv
rtl/cache/vgm_cache_column_write.sv
rtl/cache/vgm_cache_free_ring.sv
rtl/cache/vgm_cache_issue_queue.sv
rtl/cache/vgm_cache_rid.sv
rtl/cache/vgm_cache_fill_buffer.sv
rtl/cache/vgm_cache_queue.sv
rtl/cache/vgm_cache_pwq.sv
rtl/cache/vgm_cache_write_queue.sv
rtl/cache/vgm_cache_due.sv
rtl/cache/vgm_cache_data.sv
rtl/cache/vgm_cache_prefetch_unpin.sv
rtl/cache/vgm_cache_prefetch_walk.sv
rtl/cache/vgm_cache_prefetch.sv
rtl/cache/vgm_texel_cache.sv
rtl/axi/vgm_axi_rd.sv
rtl/filter/vgm_filter.sv
rtl/linebuf/vgm_line_buffer.sv
rtl/enc/vgm_enc_transform.sv
rtl/enc/vgm_enc_group.sv
rtl/enc/vgm_enc_rate_ctl.sv
rtl/enc/vgm_enc_predict.sv
rtl/enc/vgm_enc_quant.sv
rtl/enc/vgm_enc_entropy.sv
rtl/enc/vgm_enc_bitpack.sv
rtl/enc/vgm_enc_rate_buffer.sv
rtl/enc/vgm_enc_above_store.sv
rtl/enc/vgm_slice_enc.sv
rtl/packer/vgm_packer.sv
rtl/vgm_eye.sv
rtl/vgm_lsr_top.sv
