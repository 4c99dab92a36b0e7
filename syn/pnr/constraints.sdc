# Layout timing constraints

# Core clock
set clk_period $::env(CLOCK_PERIOD)
create_clock -name clk -period $clk_period [get_ports clk]

# Port clock reference
# Port delays are measured from the clock at one register of this block, so a neighbour is
# taken to sit on a clock tree like this one at each corner, and an input need not be held for
# the whole insertion delay. The register is one that the clock reaches without a clock gate.
# A block whose every register sits behind its own clock gate (a demapper slice) takes one of
# the gated registers instead. In the demapper the registers on the far side of its ports are
# on the same clock tree, which clock tree synthesis balances against the gated registers, so
# their clock arrives with the slice's insertion delay and not with the ideal clock's.
set reference_option {}
set gated_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[get_full_name [get_nets -of_objects $pin]] eq "clk"} {
    set reference_option [list -reference_pin $pin]
    break
  }
  if {$gated_pin eq ""} {
    set gated_pin $pin
  }
}
if {$reference_option eq "" && $gated_pin ne ""} {
  set reference_option [list -reference_pin $gated_pin]
}

# Port budgets
# The logic outside the block gets 30% of the period on every port, as in synthesis. The minimum
# delay is 0, so every input must meet hold with no help from the sender's clock-to-output time.
set io_max [expr {0.3 * $clk_period}]
set io_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk {*}$reference_option $data_inputs
set_input_delay -min $io_min -clock clk {*}$reference_option $data_inputs
set_output_delay -max $io_max -clock clk {*}$reference_option [all_outputs]
set_output_delay -min $io_min -clock clk {*}$reference_option [all_outputs]

# Reset paths before placement
# Each reset drives every control register of the block on one net that is not buffered until
# placement, so its paths are left out of synthesis, floorplan and placement timing. The layout
# takes this exception back before clock tree synthesis, and all later steps time the resets.
set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
