# Worst setup paths of the synthesized LLC

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set_dont_use $::env(DONT_USE_CELLS)

set report $::env(REPORTS_DIR)/1_synth_paths.rpt
puts "full_timing: writing $report"

# Record the worst slack of the netlist as synthesized
set raw [find_timing_paths -path_delay max -corner WC -group_path_count 1 -sort_by_slack]
if {[llength $raw] == 0} {
  error "full_timing: no path found"
}
puts [format "full_timing: unbuffered netlist worst slack %.0f ps" \
  [get_property [lindex $raw 0] slack]]

# Buffer fanout, slew and capacitance before timing
#
# Synthesis leaves every high-fanout net unbuffered, so the raw netlist shows
# nets of over a hundred loads with slews of several nanoseconds that
# placement always repairs. repair_design inserts the buffer trees and sizes
# drivers from pin loads alone. The cells are not placed, so no wire is
# counted, and no timing-driven repair (repair_timing) is run. Every path is
# timed after it, the reset port's included.
puts "full_timing: repair_design -pre_placement (fanout, slew and cap buffering, no wires)"
set cells_before [sta::network_leaf_instance_count]
set repair_start [clock seconds]
repair_design -pre_placement
puts [format "full_timing: repair_design added %d cells in %d s" \
  [expr {[sta::network_leaf_instance_count] - $cells_before}] \
  [expr {[clock seconds] - $repair_start}]]

# Write the ten worst endpoints and the worst path in full, at the slow corner
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -format end -digits 0 > $report
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 0 >> $report

# Count the failing endpoints
set failing [llength [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0]]
puts "full_timing: $failing failing endpoints"

# Print the worst path on one line for the summary
set paths [find_timing_paths -path_delay max -corner WC -group_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  error "full_timing: no path found"
}
set worst [lindex $paths 0]
puts [format "full_timing: worst slack %.0f ps from %s to %s" \
  [get_property $worst slack] \
  [get_full_name [get_property $worst startpoint]] \
  [get_full_name [get_property $worst endpoint]]]
