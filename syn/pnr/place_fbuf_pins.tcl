# Frame-store pin regions

# Bring the ingress data in at the bottom edge
# The channel stores fill the lower half of every bank column, so the ingress data runs up the
# channels between the columns and over the macros. The earlier runs left these pins to the
# pin placer and ran short of tracks between the die edge and the macros where they entered.
set names {}
foreach port [get_ports ch_wr_data*] {
  lappend names [get_full_name $port]
}
if {[llength $names] == 0} {
  error "no ch_wr_data ports to place"
}
puts "Placing [llength $names] ch_wr_data pins on the bottom edge"
set_io_pin_constraint -pin_names $names -region bottom:*
