# Write-network pin regions

# Give each bank a sixteenth of the die edge
# Bank b takes its RAM write words and its ingress stripe amount, so that the rotator outputs,
# data registers and stripe net of a bank sit together. The engine and ingress data are left
# to the pin placer, because every bank takes from all of them. Banks go round the die in the
# order of the read network, from the left of the bottom edge.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set width [expr {double([$die dx]) / $dbu}]
set height [expr {double([$die dy]) / $dbu}]

set banks 16
set cells 256
set stripe_w 4

# Count the bits of each bus
proc bus_width {name} {
  set count [llength [get_ports "${name}*"]]
  if {$count == 0} {
    error "no $name ports to place"
  }
  return $count
}
set ch_w [expr {[bus_width ch_write_data] / ($banks * $cells)}]
set st_w [expr {[bus_width st_write_data] / ($banks * $cells)}]
if {$ch_w < 1 || $st_w < 1 || [bus_width ch_write_data] != $banks * $cells * $ch_w ||
    [bus_width st_write_data] != $banks * $cells * $st_w ||
    [bus_width ch_wr_stripe] != $banks * $stripe_w} {
  error "the write-network buses do not have the widths of 16 banks"
}

# Place each bank's pins
set placed 0
for {set bank 0} {$bank < $banks} {incr bank} {
  set names {}
  for {set bit 0} {$bit < $cells * $ch_w} {incr bit} {
    lappend names "ch_write_data\[[expr {$bank * $cells * $ch_w + $bit}]\]"
  }
  for {set bit 0} {$bit < $cells * $st_w} {incr bit} {
    lappend names "st_write_data\[[expr {$bank * $cells * $st_w + $bit}]\]"
  }
  for {set bit 0} {$bit < $stripe_w} {incr bit} {
    lappend names "ch_wr_stripe\[[expr {$bank * $stripe_w + $bit}]\]"
  }

  # Walk the edges anticlockwise, four banks an edge
  set quarter [expr {$bank % 4}]
  switch [expr {$bank / 4}] {
    0 {set edge bottom; set length $width; set step $quarter}
    1 {set edge right; set length $height; set step $quarter}
    2 {set edge top; set length $width; set step [expr {3 - $quarter}]}
    3 {set edge left; set length $height; set step [expr {3 - $quarter}]}
  }
  set begin [expr {$length * $step / 4.0}]
  set end [expr {$length * ($step + 1) / 4.0}]
  set_io_pin_constraint -pin_names $names -region [format "%s:%.3f-%.3f" $edge $begin $end]
  incr placed [llength $names]
}
puts "Placed $placed write-network pins in $banks regions"
