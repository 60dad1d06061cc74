# =============================================================================
# sta_synth.tcl : slow-corner setup timing of a synthesized netlist
# =============================================================================
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $::env(SYN_DESIGN)
read_sdc $::env(SYN_SDC)

# A unit that did not link leaves a black box, and its paths would be lost
set unlinked 0
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  if {[get_property $cell liberty_cell] == ""} {
    incr unlinked
  }
}
if {$unlinked > 0} {
  puts "SUMMARY $::env(SYN_DESIGN) unlinked_cells=$unlinked"
  exit 1
}

# Data pins only. The reset net has no buffer tree before placement, so
# recovery and removal checks are left to the layout run of each unit, which
# times them from the unit's rst_n port against the port budgets.
set sta_recovery_removal_checks_enabled 0

# Before placement the reset drives thousands of pins from one cell, and its
# delay and slew mean nothing. At the top the synchronizer's arcs are disabled
# rather than its paths cut, because a false path would still spread the
# reset's slew into the gates it meets. In a unit run the reset is the rst_n
# port, which is cut instead. The net from the synchronizer to the units is
# timed by no run, because the top level is never laid out.
set reset_sync [get_cells -quiet u_reset_sync.*]
if {[llength $reset_sync] > 0} {
  set_disable_timing $reset_sync
} else {
  set_false_path -from [get_ports rst_n]
}

proc path_text {path} {
  format "slack=%.1f start=%s end=%s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded \
  -fields {slew cap fanout} -digits 1
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_tns -digits 1
report_wns -digits 1

# -----------------------------------------------------------------------------
# Paths through units
# -----------------------------------------------------------------------------
# At the top, a path that enters a unit and leaves it without a flop joins
# logic in the units on either side. Each unit instance gets its worst such
# path, printed in full.
if {[info exists ::env(SYN_THROUGH_UNITS)]} {
  set units [get_cells -filter "is_hierarchical == 1" *]
  if {[llength $units] == 0} {
    puts "SUMMARY $::env(SYN_DESIGN) no_unit_instances"
    exit 1
  }
  foreach unit $units {
    if {[lsearch -exact $::env(SYN_THROUGH_UNITS) [get_property $unit ref_name]] < 0} {
      continue
    }
    set name    [get_full_name $unit]
    set inputs  [get_pins -of_objects $unit -filter "direction == input"]
    set outputs [get_pins -of_objects $unit -filter "direction == output"]
    set through [find_timing_paths -path_delay max -group_path_count 1 \
                   -through $inputs -through $outputs]
    if {[llength $through] == 0} {
      puts "THROUGH $name none"
      continue
    }
    puts "THROUGH $name [path_text [lindex $through 0]]"
    report_checks -path_delay max -through $inputs -through $outputs -digits 1
  }
}

# -----------------------------------------------------------------------------
# Summary line
# -----------------------------------------------------------------------------
set path_ends [find_timing_paths -path_delay max -group_path_count 1]
if {[llength $path_ends] == 0} {
  puts "SUMMARY $::env(SYN_DESIGN) no_constrained_path"
  exit 1
}
# A second path search frees the first one's results, so the worst path is
# read out before the failing endpoints are counted.
set worst_text [path_text [lindex $path_ends 0]]
set failing    [llength [find_timing_paths -path_delay max -slack_max 0 \
                           -group_path_count 100000 -endpoint_path_count 1]]

# Worst path between flops and macros, away from the port budgets
set macros    [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]
set internal  [find_timing_paths -path_delay max -group_path_count 1 \
                 -from [concat [all_registers -clock_pins] $macros] \
                 -to [concat [all_registers -data_pins] $macros]]
if {[llength $internal] == 0} {
  set internal_text "internal=none"
} else {
  set path [lindex $internal 0]
  set internal_text [format "internal=%.1f from=%s to=%s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# Leaf cells, and flops as the registers that are not macros
set cells     [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set flops     [expr {[llength [all_registers -cells]] - [llength $macros]}]
set area      0.0
foreach cell $cells {
  set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
}
puts [format "SUMMARY %s cells=%d flops=%d macros=%d area=%.1f failing=%d %s %s" \
  $::env(SYN_DESIGN) [llength $cells] $flops [llength $macros] $area $failing \
  $worst_text $internal_text]
