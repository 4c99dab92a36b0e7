# Frame-store macro placement

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Find the set, bank and store of every macro
# Each bank's eight macros go in one column, channel stores in the lower half and state stores
# in the upper half, so that the four sets that share a bank's data nets sit one above the other.
set places {}
set banks 0
set rows 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_set\W*([0-9]+)} $name -> set_index] ||
      ![regexp {g_bank\W*([0-9]+)} $name -> bank] ||
      ![regexp {u_(ch|st)_ram} $name -> store]} {
    error "cannot tell the set, bank and store of macro $name"
  }
  set row [expr {($store eq "st" ? 4 : 0) + $set_index}]
  lappend places [list $inst $bank $row]
  set banks [expr {max($banks, $bank + 1)}]
  set rows [expr {max($rows, $row + 1)}]
}
if {$banks % 2 != 0} {
  error "expected an even number of banks, found $banks"
}

# Check that every place is taken once
set taken {}
foreach place $places {
  set key [lrange $place 1 2]
  if {[dict exists $taken $key]} {
    error "two macros at bank [lindex $key 0], row [lindex $key 1]"
  }
  dict set taken $key 1
}
if {[llength $places] != $banks * $rows} {
  error "found [llength $places] macros for $banks banks of $rows rows"
}

# Spread pairs of columns over the core, back to back with pins facing outward
# Pairs and rows are spaced evenly, so that every macro edge with pins faces a channel for the
# networks and the horizontal wires have a channel between each two rows.
set master [[lindex [lindex $places 0] 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set gap 1.0
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set pair_pitch [expr {double([$core dx]) / $dbu / ($banks / 2)}]
set row_pitch [expr {double([$core dy]) / $dbu / $rows}]
if {$pair_pitch < 2 * $width + $gap || $row_pitch < $height} {
  error "core too small for $banks columns of $rows macros"
}
puts [format "Placing %d macros in %d columns of %d, pair pitch %.1f um, row pitch %.1f um" \
  [llength $places] $banks $rows $pair_pitch $row_pitch]

# Place each macro
foreach place $places {
  lassign $place inst bank row
  set center_x [expr {$core_left + ($bank / 2 + 0.5) * $pair_pitch}]
  set y [expr {$core_bottom + ($row + 0.5) * $row_pitch - $height / 2.0}]
  if {$bank % 2 == 0} {
    set x [expr {$center_x - $gap / 2.0 - $width}]
    set orientation R0
  } else {
    set x [expr {$center_x + $gap / 2.0}]
    set orientation MY
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}
