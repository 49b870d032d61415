# Poteau-LLC timing constraints

# Clock
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports i_clk]

# Port budget: the neighbours take 30% of the cycle on each side. The reset is
# synchronous, so i_rst_n is timed as a data input with the others.
# The slice is laid out as a hard block whose every port wire runs flop to flop
# to the central channel. Its ports get 80% of the cycle outside, so that the
# slice itself takes at most 20% at each port and the wire keeps the rest.
# DESIGN_NAME names the top of the layout or synthesis run.
set io_share 0.30
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "pt_slice"} {
  set io_share 0.80
}
set io_max [expr {$io_share * $clk_period}]

# Inputs come from registers of the neighbouring units, so the earliest change
# arrives a clock-to-output time after their clock. Give it 5% of the cycle, so
# that hold is not fixed against a zero delay.
set input_min [expr {0.05 * $clk_period}]
set data_inputs [all_inputs -no_clocks]

# Count the port delays from the clock at one of the unit's registers, because
# the neighbours' registers sit on the same clock tree. Before the clock tree is
# built, and in a unit without registers, this is the clock edge itself.
set reference [lrange [all_registers -clock_pins] 0 0]
if {[llength $reference] > 0} {
  set reference_option [list -reference_pin $reference]
} else {
  set reference_option {}
}
set_input_delay -clock clk -max $io_max {*}$reference_option $data_inputs
set_input_delay -clock clk -min $input_min {*}$reference_option $data_inputs
set_output_delay -clock clk -max $io_max {*}$reference_option [all_outputs]
set_output_delay -clock clk -min 0 {*}$reference_option [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Memory-ready comes from the training logic on another clock and only reaches
# the two-flop synchronizer, so it is not timed at the block's own port and at
# the synchronizer's. Every other unit, the slice among them, takes the
# synchronized copy from a register, so its port is timed. Its delays above stay
# so that every port has a budget. A unit laid out alone may lack the port.
set design pt_llc
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
set mem_ready [get_ports -quiet i_mem_ready]
if {[llength $mem_ready] > 0 && $design in {pt_llc pt_sync}} {
  set_false_path -from $mem_ready
}
