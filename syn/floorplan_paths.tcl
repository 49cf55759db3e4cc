# Worst setup paths after floorplan

# Leave out paths from the reset port, which is buffered only at placement
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst"} {
    lappend data_inputs $port
  }
}
set starts [concat [all_registers -clock_pins] $data_inputs]

set report $::env(REPORTS_DIR)/2_floorplan_paths.rpt
puts "floorplan_paths: writing $report"

# Write the ten worst endpoints, then the worst path in full
report_checks -path_delay max -from $starts -group_path_count 10 -endpoint_path_count 1 \
  -format end -digits 0 > $report
report_checks -path_delay max -from $starts -group_path_count 10 -endpoint_path_count 1 \
  -format summary -digits 0 >> $report
report_checks -path_delay max -from $starts -fields {fanout cap slew} -digits 0 >> $report
report_tns -digits 0 >> $report
report_wns -digits 0 >> $report

# Write the worst endpoints of each path class, so that the paths between
# units (flop to flop) are listed apart from the port paths
foreach {class from to} [list \
  "flop to flop" [all_registers -clock_pins] [all_registers -data_pins] \
  "input to flop" $data_inputs [all_registers -data_pins] \
  "flop to output" [all_registers -clock_pins] [all_outputs] \
  "input to output" $data_inputs [all_outputs]] {
  set out [open $report a]
  puts $out "\n==== $class"
  close $out
  if {[llength $from] == 0 || [llength $to] == 0} {
    set out [open $report a]
    puts $out "none: the unit has no such start or end"
    close $out
    continue
  }
  report_checks -path_delay max -from $from -to $to -group_path_count 5 -endpoint_path_count 1 \
    -format summary -digits 0 >> $report
}

# Write the worst path from the flops of each unit to the flops of the others.
# The netlist is flat, so a flop's unit is the first part of its name.
proc unit_of {pin} {
  set name [get_full_name $pin]
  if {[string first . $name] < 0} {
    return "(glue)"
  }
  return [lindex [split $name .] 0]
}
set launch [dict create]
set capture [dict create]
foreach pin [all_registers -clock_pins] {
  dict lappend launch [unit_of $pin] $pin
}
foreach pin [all_registers -data_pins] {
  dict lappend capture [unit_of $pin] $pin
}
set out [open $report a]
puts $out "\n==== between units"
close $out
foreach unit [lsort [dict keys $launch]] {
  set others {}
  dict for {other pins} $capture {
    if {$other ne $unit} {
      lappend others {*}$pins
    }
  }
  if {[llength $others]} {
    report_checks -path_delay max -from [dict get $launch $unit] -to $others \
      -group_path_count 1 -format summary -digits 0 >> $report
  }
}
