# Final layout figures

set figures_file [open $::env(REPORTS_DIR)/6_figures.rpt w]

# Slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
                    -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    set total 0.0
    set failing 0
    foreach path [find_timing_paths -corner $corner -path_delay $delay -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      set total [expr {$total + [get_property $path slack]}]
      incr failing
    }
    if {$worst eq ""} {
      set worst none
    }
    puts $figures_file [format "slack %s %s worst %s total %.2f failing %d" \
      $corner $check $worst $total $failing]
  }
}

# Count signal nets with pins but no wires
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures_file "unrouted_nets $unrouted"

# Count cells and macros, leaving out fill and tap cells
set physical_only [find_physical_only_masters]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $figures_file "cells $cells"
puts $figures_file "macros $macros"
puts $figures_file [format "cell_area %.1f" $area]
puts $figures_file [format "core_area %.1f" $core_area]

close $figures_file
