# Mangawhai-FEC timing constraints

# Core clock, 533 MHz unless the environment gives another period in ps
# Take 1876 when CLOCK_PERIOD is not set, so that a run without make keeps a clock.
if {[info exists ::env(CLOCK_PERIOD)]} {
  set clk_period $::env(CLOCK_PERIOD)
} else {
  set clk_period 1876
}
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Give the logic outside the block 30% of the period on every port, so the first and last stages
# here keep 70%. The minimum is 0 because the neighbours' hold margins are not known yet.
set io_max [expr {0.3 * $clk_period}]
set io_min 0

set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]

# Resets are synchronous, so they are timed as data inputs until the layout buffers them
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs

set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
