# =============================================================================
# pnr_corners.tcl : worst routed slack of each corner
# =============================================================================
# The flow's own reports give the worst slack over both corners together. This
# step runs after its final report, on the extracted routes, and writes one
# line per corner, check and path set to 6_corners.rpt, and the count of
# signal nets with two or more pins that carry a routed wire.
set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]

proc worst_slack_line { report corner check path_delay paths args } {
  set path_ends [find_timing_paths -scenes $corner -path_delay $path_delay \
                   -sort_by_slack {*}$args]
  if { [llength $path_ends] == 0 } {
    puts $report "SLACK $corner $check $paths none"
    return
  }
  set slack [[lindex $path_ends 0] slack]
  puts $report "SLACK $corner $check $paths [sta::format_time $slack 1]"
}

foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    worst_slack_line $corner_report $corner $check $path_delay all
    worst_slack_line $corner_report $corner $check $path_delay inputs \
      -from [all_inputs -no_clocks]
    worst_slack_line $corner_report $corner $check $path_delay outputs \
      -to [all_outputs]
  }
}

# Routed signal nets
set routed 0
set total 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr total
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts $corner_report "NETS routed $routed total $total"

close $corner_report
