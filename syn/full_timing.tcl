# Worst setup paths of the synthesized LLC

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Leave out paths from the reset port, which is buffered only at placement
set starts [all_registers -clock_pins]
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst"} {
    lappend starts $port
  }
}

set report $::env(REPORTS_DIR)/1_synth_paths.rpt
puts "full_timing: writing $report"

# Write the ten worst endpoints and the worst path in full, at the slow corner
report_checks -path_delay max -corner WC -from $starts -group_path_count 10 \
  -endpoint_path_count 1 -format end -digits 0 > $report
report_checks -path_delay max -corner WC -from $starts -fields {fanout cap slew} \
  -digits 0 >> $report

# Print the worst path on one line for the summary
set paths [find_timing_paths -path_delay max -corner WC -from $starts -group_path_count 1 \
  -sort_by_slack]
if {[llength $paths] == 0} {
  error "full_timing: no path found from the data pins"
}
set worst [lindex $paths 0]
puts [format "full_timing: worst slack %.0f ps from %s to %s" \
  [get_property $worst slack] \
  [get_full_name [get_property $worst startpoint]] \
  [get_full_name [get_property $worst endpoint]]]
