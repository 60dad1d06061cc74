# =============================================================================
# through.tcl : unit outputs driven from inputs without a flop
# =============================================================================
set design $::env(SYN_DESIGN)

# Macros are read as black boxes and deleted below with the flops
foreach lib $::env(SYN_LIBS) {
  if {[string match fake* [file tail $lib]]} {
    yosys read_liberty -lib $lib
  }
}
yosys read_slang --no-implicit-memories -f syn/vgm_lsr_syn.f --top $design
yosys hierarchy -check -top $design
yosys proc
yosys flatten
yosys opt_clean

# -----------------------------------------------------------------------------
# Input cone of every output
# -----------------------------------------------------------------------------
# With every flop and macro gone, the cone of an output stops at the inputs
# that reach it in the same cycle. Cells are still whole words here, so a
# cone can only come out wider than the bit-level one, never narrower.
yosys cd $design
yosys delete t:*dff* t:fake*
foreach output [yosys tee -q -s result.string select -list o:*] {
  set port   [lindex [split $output /] end]
  set inputs {}
  foreach input [yosys tee -q -s result.string select -list o:$port %ci* i:* %i] {
    lappend inputs [lindex [split $input /] end]
  }
  if {[llength $inputs] > 0} {
    puts "THROUGH $design $port [join [lsort $inputs] { }]"
  }
}
