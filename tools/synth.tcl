# Synthesis and timing at the slow corner

proc setting {name args} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  if {[llength $args] == 0} {
    puts stderr "synth: $name is not set"
    exit 1
  }
  return [lindex $args 0]
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILE_LIST]
set sdc [setting SYNTH_SDC]
set out_dir [setting SYNTH_OUT]
set libs [setting SYNTH_LIBS]
set lefs [setting SYNTH_LEFS {}]
set params [setting SYNTH_PARAMS {}]
set defines [setting SYNTH_DEFINES {}]
set dont_use [setting SYNTH_DONT_USE {}]
set threads [setting SYNTH_THREADS 1]
set path_count [setting SYNTH_PATHS 10]
set memory_max_bits [setting SYNTH_MEMORY_MAX_BITS 4096]
set by_module [setting SYNTH_BY_MODULE 0]
set focus [setting SYNTH_FOCUS {}]
set fanout_min [setting SYNTH_FANOUT_MIN 500]

file mkdir $out_dir
set start [clock seconds]

proc progress {text} {
  puts "synth: [expr {[clock seconds] - $::start}] s: $text"
  flush stdout
}

# Split the file list into sources and include folders
set sources {}
set includes {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend includes {*}[split [string trimright $dir +] +]
  } else {
    lappend sources $line
  }
}
close $list_file

# Read the cells, standard cells first for their time unit
progress "reading [llength $libs] libraries"
foreach lib $libs {
  read_liberty $lib
}
foreach lef $lefs {
  read_lef $lef
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# Read the design
set rtl_options [list -top $top]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach define $defines {
  lappend rtl_options -define $define
}
foreach param $params {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}$sources

# Group the cells by instance
# Logic is still optimized across module borders, so the netlist is the same as a flat run's, and
# every cell name begins with the path of its instance.
if {$by_module} {
  set_keep_hierarchy -all -across
}

# Keep every register in its own polarity, so equivalence checks can pair them
set_design_rules -same_polarity
set_memory_limit $memory_max_bits
set_thread_count $threads

progress "linking $top ([llength $sources] files)"
link_design
read_sdc $sdc

progress "synthesizing"
synthesize

# Write the netlist and the reports
progress "writing results to $out_dir"
if {$by_module} {
  write_netlist -flat -paths $out_dir/$top.v
} else {
  write_netlist $out_dir/$top.v
}
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_wns > $out_dir/wns.txt
report_tns > $out_dir/tns.txt
report_checks -path_count $path_count -format full > $out_dir/paths.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/violators.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt
report_memories > $out_dir/memories.txt
write_register_record $out_dir/registers.txt

# Write the netlist slacks for the pass check
# A design without a timed path has a worst slack of 1e30, which is written as none.
set failing 0
set violator_file [open $out_dir/violators.txt]
foreach line [split [read $violator_file] "\n"] {
  if {[regexp {^Endpoint .*, slack (\S+),} $line -> slack] && $slack < 0} {
    incr failing
  }
}
close $violator_file
set worst [worst_slack]
set slack_file [open $out_dir/slack.txt w]
if {$worst >= 1e29} {
  puts $slack_file "worst_slack none"
} else {
  puts $slack_file [format "worst_slack %.4f" $worst]
}
puts $slack_file [format "total_negative_slack %.4f" [total_negative_slack]]
puts $slack_file "failing_endpoints $failing"
close $slack_file

# Count the loads of every register through buffers and inverters
proc net_loads {net} {
  if {[info exists ::net_load_count($net)]} {
    return $::net_load_count($net)
  }
  set count 0
  set pins [$net pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {![$pin is_load] || [$pin is_top_level_port]} {
      if {[$pin is_load]} {
        incr count
      }
      continue
    }
    set cell [$pin instance]
    if {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
      set outputs [$cell pin_iterator]
      while {[$outputs has_next]} {
        set output [$outputs next]
        if {[$output is_driver]} {
          set next [$output net]
          if {$next ne ""} {
            incr count [net_loads $next]
          }
        }
      }
      $outputs finish
    } else {
      incr count
    }
  }
  $pins finish
  set ::net_load_count($net) $count
  return $count
}

progress "counting register loads"
set fanout_rows {}
foreach pin [all_registers -output_pins] {
  set net [$pin net]
  if {$net eq ""} {
    continue
  }
  set count [net_loads $net]
  if {$count >= $fanout_min} {
    lappend fanout_rows [list $count [get_full_name $pin]]
  }
}
set fanout_file [open $out_dir/fanout.txt w]
puts $fanout_file "Register outputs with $fanout_min or more loads, counted through buffers and inverters"
foreach row [lsort -integer -decreasing -index 0 $fanout_rows] {
  puts $fanout_file [format "%8d  %s" {*}$row]
}
close $fanout_file

# Worst paths from and to the registers of the focus pattern
if {$focus ne ""} {
  set focus_cells [get_cells -hierarchical $focus]
  if {[llength $focus_cells] == 0} {
    puts stderr "synth: no cell matches SYNTH_FOCUS $focus"
    exit 1
  }
  report_checks -from $focus_cells -path_count $path_count -format full > $out_dir/focus_from.txt
  report_checks -to $focus_cells -path_count $path_count -format full > $out_dir/focus_to.txt
}

report_results
progress "done"
