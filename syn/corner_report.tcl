# Slack per corner after routing

# The flow's own reports give the worst of all corners, so the setup and hold
# figures of each corner are written here for pnr_report.sh
if {![info exists ::env(CORNERS)] || $::env(CORNERS) eq ""} {
  error "corner_report: CORNERS is not set"
}

set report $::env(REPORTS_DIR)/6_corners.rpt
puts "corner_report: writing $report"
set out [open $report w]

# Write one line per corner and check
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set wns [sta::worst_slack $flag -corner $corner]
    set tns [sta::total_negative_slack $flag -corner $corner]
    puts $out [format "corner %s %s wns %.1f tns %.1f" $corner $check $wns $tns]
  }
}
close $out

# Count the signal nets between two or more pins that carry no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set out [open $report a]
puts $out "nets unrouted $unrouted"
close $out
