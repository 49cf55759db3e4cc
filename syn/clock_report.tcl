# Clock arrival at macros and flops after clock tree synthesis

# Write the earliest and latest clock arrival at the macro clock pins and at
# the flops, at the slow corner, so that the skew between the two trees is
# on record for every unit
set report $::env(REPORTS_DIR)/4_clock_arrival.rpt
puts "clock_report: writing $report"
set out [open $report w]

set macro_pins {}
set flop_pins {}
foreach inst [get_cells *] {
  set master [get_property $inst ref_name]
  if {[string match fake* $master]} {
    foreach pin [get_pins -of_objects $inst -filter "is_clock == 1"] {
      lappend macro_pins $pin
    }
  } elseif {[string match DFF* $master]} {
    lappend flop_pins [get_pins -of_objects $inst -filter "name == CLK"]
  }
}

# Write one line per group of sinks
foreach {group pins} [list macros $macro_pins flops $flop_pins] {
  if {[llength $pins] == 0} {
    puts $out "clock $group sinks 0"
    continue
  }
  set arrivals [lsort -real [lmap pin $pins {get_property $pin arrival_max_rise}]]
  puts $out [format "clock %s sinks %d earliest %.1f latest %.1f" $group [llength $pins] \
    [lindex $arrivals 0] [lindex $arrivals end]]
}
close $out
