# =============================================================================
# sta_synth.tcl : slow-corner setup timing of a synthesized netlist
# =============================================================================
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_DESIGN)
read_sdc $::env(SYN_SDC)

# Data pins only. The reset net has no buffer tree before placement, so
# recovery and removal checks on the asynchronous pins are left to layout.
set sta_recovery_removal_checks_enabled 0

# Worst path in full
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded \
  -fields {slew cap fanout} -digits 1
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_tns -digits 1
report_wns -digits 1

# Summary line
set path_ends [find_timing_paths -path_delay max -group_path_count 1]
if {[llength $path_ends] == 0} {
  puts "SUMMARY $::env(SYN_DESIGN) no_constrained_path"
  exit 1
}
# A second path search frees the first one's results, so the worst path is
# read out before the failing endpoints are counted.
set worst     [lindex $path_ends 0]
set slack     [get_property $worst slack]
set start     [get_full_name [get_property $worst startpoint]]
set end       [get_full_name [get_property $worst endpoint]]
set failing   [llength [find_timing_paths -path_delay max -slack_max 0 \
                          -group_path_count 100000 -endpoint_path_count 1]]

# Worst path between flops and macros, away from the port budgets
set macros    [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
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

set cells     [get_cells -hierarchical *]
set area      0.0
foreach cell $cells {
  set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
}
puts [format "SUMMARY %s cells=%d macros=%d area=%.1f slack=%.1f failing=%d start=%s end=%s %s" \
  $::env(SYN_DESIGN) [llength $cells] [llength $macros] $area $slack $failing $start $end \
  $internal_text]
