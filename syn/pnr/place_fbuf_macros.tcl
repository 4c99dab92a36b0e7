# Frame-store macro placement

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Find the set, bank and store of every macro
# Each bank's eight macros go in one column, channel stores in the lower half and state stores
# in the upper half, so that the four sets that share a bank's data nets sit one above the
# other and the channel stores sit nearest the bottom edge, where the ingress data enters.
set places {}
set banks 0
set rows 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_set\W*([0-9]+)} $name -> set_index] ||
      ![regexp {g_column\W*([0-9]+)} $name -> bank] ||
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

# Space pairs of columns and rows with equal channels, the outer ones included
# The outer channels carry the port wires as well as the macro pins that face them, so they
# are made as wide as the inner ones, which the even pitch of the earlier runs made twice as
# wide. The vertical channels run from the bottom edge to the top edge, so the ingress data
# runs up between the bank columns.
set master [[lindex [lindex $places 0] 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set gap 1.0
set pairs [expr {$banks / 2}]
set pair_width [expr {2 * $width + $gap}]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set column_channel [expr {(double([$core dx]) / $dbu - $pairs * $pair_width) / ($pairs + 1)}]
set row_channel [expr {(double([$core dy]) / $dbu - $rows * $height) / ($rows + 1)}]
if {$column_channel < 10.0 || $row_channel < 10.0} {
  error "core too small for $banks columns of $rows macros"
}
puts [format "Placing %d macros in %d columns of %d, column channels %.1f um, row channels %.1f um" \
  [llength $places] $banks $rows $column_channel $row_channel]

# Place each macro, pins facing outward from its pair
foreach place $places {
  lassign $place inst bank row
  set pair_left [expr {$core_left + $column_channel + ($bank / 2) * ($pair_width + $column_channel)}]
  set y [expr {$core_bottom + $row_channel + $row * ($height + $row_channel)}]
  if {$bank % 2 == 0} {
    set x $pair_left
    set orientation R0
  } else {
    set x [expr {$pair_left + $width + $gap}]
    set orientation MY
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}
