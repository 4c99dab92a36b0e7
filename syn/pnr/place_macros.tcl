# RAM macro placement

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Collect the macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# Stack them in two columns back to back, pins facing outward
set count [llength $macros]
set rows [expr {($count + 1) / 2}]
set master [[lindex $macros 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set gap 1.0
set center_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set bottom [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu - ($rows * $height + ($rows - 1) * $gap) / 2.0}]

# Place each macro
set index 0
foreach inst $macros {
  set column [expr {$index % 2}]
  set row [expr {$index / 2}]
  set y [expr {$bottom + $row * ($height + $gap)}]
  if {$column == 0} {
    set x [expr {$center_x - $gap / 2.0 - $width}]
    set orientation R0
  } else {
    set x [expr {$center_x + $gap / 2.0}]
    set orientation MY
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  incr index
}
