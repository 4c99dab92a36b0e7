# Time the resets from clock tree synthesis on

set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports] > 0} {
  puts "Timing the reset ports from here on"
  unset_path_exceptions -from $reset_ports
}
