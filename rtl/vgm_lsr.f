rtl/vgm_pkg.sv
rtl/common/vgm_reset_sync.sv
rtl/common/vgm_ram_1p.sv
rtl/common/vgm_ram_1r1w.sv
rtl/common/vgm_fifo.sv
rtl/regs/vgm_regs.sv
rtl/timing/vgm_timing.sv
rtl/pose/vgm_pose.sv
rtl/mesh/vgm_mesh_fetch.sv
rtl/coord/vgm_coord_gen.sv
rtl/cache/vgm_texel_cache.sv
rtl/axi/vgm_axi_rd.sv
rtl/filter/vgm_filter.sv
rtl/linebuf/vgm_line_buffer.sv
rtl/enc/vgm_slice_enc.sv
rtl/packer/vgm_packer.sv
rtl/vgm_eye.sv
rtl/vgm_lsr_top.sv
