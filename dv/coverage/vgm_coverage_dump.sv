// =============================================================================
// vgm_coverage_dump.sv : coverage write bound into the simulated top
// =============================================================================
module vgm_coverage_dump;
  import "DPI-C" context function void vgm_coverage_dump_write();

  // Runs when the testbench calls final() on the model
  final vgm_coverage_dump_write();
endmodule

bind `VGM_COVERAGE_TOP vgm_coverage_dump u_coverage_dump ();
