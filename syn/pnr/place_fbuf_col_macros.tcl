# Bank-column macro placement

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Find the set, store and slice of every macro
# The four sets of one slice share its write data, so each slice takes a column of the grid
# with the sets stacked in it, channel slices first.
set places {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_set\W*([0-9]+)} $name -> set_index] ||
      ![regexp {u_(ch|st)_ram} $name -> store]} {
    error "cannot tell the set and store of macro $name"
  }
  if {![regexp {g_slice\W*([0-9]+)} $name -> slice]} {
    set slice 0
  }
  lappend places [list $inst $store $slice $set_index]
}
if {[llength $places] == 0} {
  error "no macros to place"
}

# Number the grid columns
set ch_slices 0
set rows 0
foreach place $places {
  lassign $place inst store slice row
  if {$store eq "ch"} {
    set ch_slices [expr {max($ch_slices, $slice + 1)}]
  }
  set rows [expr {max($rows, $row + 1)}]
}
set grid {}
set columns 0
foreach place $places {
  lassign $place inst store slice row
  set column [expr {$store eq "ch" ? $slice : $ch_slices + $slice}]
  set key [list $column $row]
  if {[dict exists $grid $key]} {
    error "two macros at column $column, row $row"
  }
  dict set grid $key $inst
  set columns [expr {max($columns, $column + 1)}]
}
if {[llength $places] != $columns * $rows} {
  error "found [llength $places] macros for $columns columns of $rows rows"
}

# Space pairs of columns and the rows with equal channels, the outer ones included
set master [[lindex [lindex $places 0] 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set gap 1.0
set pairs [expr {($columns + 1) / 2}]
set pair_width [expr {2 * $width + $gap}]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set column_channel [expr {(double([$core dx]) / $dbu - $pairs * $pair_width) / ($pairs + 1)}]
set row_channel [expr {(double([$core dy]) / $dbu - $rows * $height) / ($rows + 1)}]
if {$column_channel < 10.0 || $row_channel < 10.0} {
  error "core too small for $columns columns of $rows macros"
}
puts [format "Placing %d macros in %d columns of %d, column channels %.1f um, row channels %.1f um" \
  [llength $places] $columns $rows $column_channel $row_channel]

# Place each macro, pins facing outward from its pair
dict for {key inst} $grid {
  lassign $key column row
  set pair_left [expr {$core_left + $column_channel + ($column / 2) * ($pair_width + $column_channel)}]
  set y [expr {$core_bottom + $row_channel + $row * ($height + $row_channel)}]
  if {$column % 2 == 0} {
    set x $pair_left
    set orientation R0
  } else {
    set x [expr {$pair_left + $width + $gap}]
    set orientation MY
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}
