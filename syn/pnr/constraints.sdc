# Layout timing constraints

# Core clock
set clk_period $::env(CLOCK_PERIOD)
create_clock -name clk -period $clk_period [get_ports clk]

# Port clock
# Port delays are given against a virtual copy of the core clock, which the layout gives the
# latency of this block's own clock tree. A neighbour is taken to sit on a tree like this one,
# so an input need not be held for the whole insertion delay of the tree.
create_clock -name clk_ports -period $clk_period

# Port budgets
# The logic outside the block gets 30% of the period on every port, as in synthesis. The minimum
# delay is 0, so every input must meet hold with no help from the sender's clock-to-output time.
set io_max [expr {0.3 * $clk_period}]
set io_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_ports $data_inputs
set_input_delay -min $io_min -clock clk_ports $data_inputs
set_output_delay -max $io_max -clock clk_ports [all_outputs]
set_output_delay -min $io_min -clock clk_ports [all_outputs]

# Reset paths before placement
# Each reset drives every control register of the block on one net that is not buffered until
# placement, so its paths are left out of synthesis, floorplan and placement timing. The layout
# takes this exception back before clock tree synthesis, and all later steps time the resets.
set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
