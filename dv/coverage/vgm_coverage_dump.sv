// =============================================================================
// vgm_coverage_dump.sv : coverage write bound into every simulated top
// =============================================================================
module vgm_coverage_dump;
  import "DPI-C" context function void vgm_coverage_dump_write();

  // Runs when the testbench calls final() on the model
  final vgm_coverage_dump_write();
endmodule

// Every top a testbench builds. A bind to a module that a build lacks is
// ignored, and an instance below the top does not write.
bind vgm_lsr_top            vgm_coverage_dump u_coverage_dump ();
bind vgm_texel_cache        vgm_coverage_dump u_coverage_dump ();
bind vgm_cache_prefetch     vgm_coverage_dump u_coverage_dump ();
bind vgm_slice_enc          vgm_coverage_dump u_coverage_dump ();
bind vgm_coord_gen          vgm_coverage_dump u_coverage_dump ();
bind vgm_coord_mesh_harness vgm_coverage_dump u_coverage_dump ();
bind vgm_mesh_fetch         vgm_coverage_dump u_coverage_dump ();
bind vgm_filter             vgm_coverage_dump u_coverage_dump ();
bind vgm_timing             vgm_coverage_dump u_coverage_dump ();
bind vgm_ctrl_harness       vgm_coverage_dump u_coverage_dump ();
bind vgm_pose               vgm_coverage_dump u_coverage_dump ();
bind vgm_axi_rd             vgm_coverage_dump u_coverage_dump ();
bind vgm_regs               vgm_coverage_dump u_coverage_dump ();
bind vgm_packer             vgm_coverage_dump u_coverage_dump ();
bind vgm_line_buffer        vgm_coverage_dump u_coverage_dump ();
