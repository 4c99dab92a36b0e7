# Frame-store pin regions

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]

# Collect the bit ports of a bus by index
proc bus_bits {bus} {
  set bits {}
  foreach port [get_ports -quiet "${bus}*"] {
    set name [get_full_name $port]
    if {![regexp "^${bus}\\\[(\[0-9\]+)\\\]$" $name -> index]} {
      continue
    }
    lappend bits [list $index $name]
  }
  if {[llength $bits] == 0} {
    error "no $bus ports to place"
  }
  return $bits
}

# Find the span of every bank column's macros
set column_left {}
set column_right {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_column\W*([0-9]+)} [$inst getName] -> bank]} {
    error "cannot tell the bank of macro [$inst getName]"
  }
  set box [$inst getBBox]
  set left [expr {double([$box xMin]) / $dbu}]
  set right [expr {double([$box xMax]) / $dbu}]
  if {![dict exists $column_left $bank] || $left < [dict get $column_left $bank]} {
    dict set column_left $bank $left
  }
  if {![dict exists $column_right $bank] || $right > [dict get $column_right $bank]} {
    dict set column_right $bank $right
  }
}
set banks [dict size $column_left]
if {$banks != 16} {
  error "expected macros in 16 bank columns, found $banks"
}

# Bring each bank column's ingress data and egress read data in below the column
# The channel stores fill the lower half of every bank column, so the ingress data runs up
# beside its own column. Both buses are in bank order, 16 cells of a bank at a time, and the
# egress bits leave from the column's own registers.
set ch_width [expr {[llength [bus_bits ch_wr_data]] / [llength [bus_bits eg_rd_h]]}]
set column_pins {}
foreach bit [bus_bits ch_wr_data] {
  lassign $bit index name
  dict lappend column_pins [expr {($index / (16 * $ch_width)) % 16}] $name
}
foreach bit [bus_bits eg_rd_h] {
  lassign $bit index name
  dict lappend column_pins [expr {($index / 16) % 16}] $name
}
foreach bank [lsort -integer [dict keys $column_pins]] {
  set left [expr {[dict get $column_left $bank] - 8.0}]
  set right [expr {[dict get $column_right $bank] + 8.0}]
  set names [dict get $column_pins $bank]
  puts [format "Placing %d pins of bank column %d on the bottom edge, %.1f to %.1f um" \
    [llength $names] $bank $left $right]
  set_io_pin_constraint -pin_names $names -region [format "bottom:%.2f-%.2f" $left $right]
}

# Give each lane end one stretch of the top edge for its engine words
# A lane end gathers its words from all 16 columns through registers, and rotates them between
# registers of its own. Pins of one lane left to the pin placer spread over the whole die and
# pull those registers apart, so each lane gets a sixteenth of the top edge, as the engine lanes
# would sit beside the store.
set lane_pins {}
foreach bus {eng_in_ch eng_in_st eng_out_st eng_in_lane} {
  set bits [bus_bits $bus]
  set lane_width [expr {[llength $bits] / 16}]
  foreach bit $bits {
    lassign $bit index name
    dict lappend lane_pins [expr {$index / $lane_width}] $name
  }
}
set stretch [expr {$core_width / 16.0}]
foreach lane [lsort -integer [dict keys $lane_pins]] {
  set left [expr {$core_left + $lane * $stretch}]
  set right [expr {$left + $stretch}]
  set names [dict get $lane_pins $lane]
  puts [format "Placing %d pins of lane end %d on the top edge, %.1f to %.1f um" \
    [llength $names] $lane $left $right]
  set_io_pin_constraint -pin_names $names -region [format "top:%.2f-%.2f" $left $right]
}

# Put the request and control pins in the middle of the top edge
# Each of them reaches the copy registers of all 16 columns or lane ends, and from the middle of
# an edge no copy is more than half the die away. Left to the pin placer, one write-back valid
# sat at the right edge and missed setup to the leftmost column by 42 ps after global routing.
set placed {}
foreach bus {ch_wr_data eg_rd_h eng_in_ch eng_in_st eng_out_st eng_in_lane} {
  foreach bit [bus_bits $bus] {
    dict set placed [lindex $bit 1] 1
  }
}
set names {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name ne "clk" && ![dict exists $placed $name]} {
    lappend names $name
  }
}
set left [expr {$core_left + 0.375 * $core_width}]
set right [expr {$core_left + 0.625 * $core_width}]
puts [format "Placing %d request and control pins on the top edge, %.1f to %.1f um" \
  [llength $names] $left $right]
set_io_pin_constraint -pin_names $names -region [format "top:%.2f-%.2f" $left $right]
