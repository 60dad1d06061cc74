# =============================================================================
# constraint.sdc : single 333 MHz clock, port delays and the reset exception
# =============================================================================
# ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
set clk_period 3000

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

# Jitter and the skew that is not known before the clock tree is built
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold  20  [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Neighbouring logic owns 30% of the cycle on each side of a port. The minimum
# input delay is the fastest clock-to-output of a driving flop, and the
# negative minimum output delay is the hold time of a receiving flop.
set input_max  900
set input_min   50
set output_max 900
set output_min -20

set data_inputs [all_inputs -no_clocks]

# The flops on the other side of a port hang on the same clock tree as this
# design's own, so port delays count from the clock at one of its flops. After
# clock tree synthesis that clock is late by the tree's insertion delay at each
# corner, and with an ideal clock the reference adds nothing.
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay  -max $input_max  -clock clk -reference_pin $port_reference $data_inputs
set_input_delay  -min $input_min  -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $port_reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# At the top level rst_n is asynchronous and reaches only the reset
# synchronizer, so the port is cut there. A unit's rst_n is the output of that
# synchronizer and stays timed, so the layout run of a unit checks recovery and
# removal from the port against the port budgets. The net from the
# synchronizer to the units is timed by no run, because the top level is never
# laid out.
if {[llength [get_cells -quiet u_reset_sync.*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
