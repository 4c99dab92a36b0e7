# Read-network pin regions

# Give each bank a sixteenth of the die edge
# Bank b takes the RAM words of bank b in every set and tile b of every lane and row, so that
# the registers and control copies of a bank sit together. Banks go round the die in order,
# from the left of the bottom edge, so that neighbours in the rotation are neighbours on the edge.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set width [expr {double([$die dx]) / $dbu}]
set height [expr {double([$die dy]) / $dbu}]

set banks 16
set tile 16
set sets 4
set cells [expr {$tile * $tile}]

# Count the bits of each bus
proc bus_width {name} {
  set count [llength [get_ports "${name}*"]]
  if {$count == 0} {
    error "no $name ports to place"
  }
  return $count
}
set ch_w [expr {[bus_width ch_rdata] / ($sets * $banks * $cells)}]
set st_w [expr {[bus_width st_rdata] / ($sets * $banks * $cells)}]
if {$ch_w < 1 || $st_w < 1 || [bus_width eng_in_ch] != $banks * $cells * $ch_w ||
    [bus_width eng_in_st] != $banks * $cells * $st_w || [bus_width eg_rd_h] != $banks * $cells} {
  error "the read-network buses do not have the widths of 16 banks"
}

# Place each bank's pins
set placed 0
for {set bank 0} {$bank < $banks} {incr bank} {
  set names {}
  for {set set_index 0} {$set_index < $sets} {incr set_index} {
    set word [expr {$set_index * $banks + $bank}]
    for {set bit 0} {$bit < $cells * $ch_w} {incr bit} {
      lappend names "ch_rdata\[[expr {$word * $cells * $ch_w + $bit}]\]"
    }
    for {set bit 0} {$bit < $cells * $st_w} {incr bit} {
      lappend names "st_rdata\[[expr {$word * $cells * $st_w + $bit}]\]"
    }
  }
  for {set lane 0} {$lane < $tile} {incr lane} {
    set first [expr {$lane * $banks * $tile + $bank * $tile}]
    for {set bit 0} {$bit < $tile * $ch_w} {incr bit} {
      lappend names "eng_in_ch\[[expr {$first * $ch_w + $bit}]\]"
    }
    for {set bit 0} {$bit < $tile * $st_w} {incr bit} {
      lappend names "eng_in_st\[[expr {$first * $st_w + $bit}]\]"
    }
    for {set bit 0} {$bit < $tile} {incr bit} {
      lappend names "eg_rd_h\[[expr {$first + $bit}]\]"
    }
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
puts "Placed $placed read-network pins in $banks regions"
