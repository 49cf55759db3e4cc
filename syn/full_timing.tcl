# Worst setup paths of the synthesized LLC

source $::env(SCRIPTS_DIR)/util.tcl

# Copy a netlist without the parameter values of its bbl_slice instances
#
# Yosys writes the parameters of a black box instance, and OpenSTA's Verilog
# reader rejects them. Returns the SETS value of every instance.
proc strip_slice_parameters {netlist copy} {
  set sets {}
  set in_parameters 0
  set source [open $netlist]
  set target [open $copy w]
  while {[gets $source line] >= 0} {
    if {[regexp {^(\s*bbl_slice)\s+#\($} $line -> head]} {
      set in_parameters 1
      set value ""
      puts $target $head
    } elseif {!$in_parameters} {
      puts $target $line
    } elseif {[regexp {^\s*\.SETS\(\d+'([bdh])([0-9a-fA-F_]+)\),?$} $line -> base digits]} {
      scan [string map {_ ""} $digits] [dict get {b %b d %d h %x} $base] value
    } elseif {[regexp {^\s*\)\s*(\S+\s*\($)} $line -> rest]} {
      if {$value eq ""} {
        error "full_timing: a bbl_slice instance in $netlist has no SETS parameter"
      }
      lappend sets $value
      puts $target "  $rest"
      set in_parameters 0
    }
  }
  close $source
  close $target
  return $sets
}

# Read the width of the tag_err_set output of module bbl_slice
proc slice_set_width {netlist} {
  set in_slice 0
  set file [open $netlist]
  while {[gets $file line] >= 0} {
    if {[regexp {^module\s+bbl_slice\s*\(} $line]} {
      set in_slice 1
    } elseif {$in_slice && [regexp {^\s*output\s+\[(\d+):0\]\s+tag_err_set;} $line -> msb]} {
      close $file
      return [expr {$msb + 1}]
    } elseif {$in_slice && [regexp {^endmodule} $line]} {
      break
    }
  }
  close $file
  error "full_timing: $netlist defines no bbl_slice with a tag_err_set output"
}

set netlists [list $::env(RESULTS_DIR)/1_2_yosys.v]

# Add the slice netlist when the LLC holds its slices as black boxes
#
# The slice is synthesized once, so its netlist must be built at the SETS that
# every instance in the LLC asks for. Its set index output tag_err_set is
# log2(SETS) bits wide.
if {[env_var_exists_and_non_empty BBL_SLICE_NETLIST]} {
  set slice_netlist $::env(BBL_SLICE_NETLIST)
  set top_copy $::env(OBJECTS_DIR)/1_2_yosys_no_parameters.v
  set instance_sets [strip_slice_parameters [lindex $netlists 0] $top_copy]
  if {[llength $instance_sets] == 0} {
    error "full_timing: the LLC netlist holds no bbl_slice instance"
  }
  if {[llength [lsort -unique $instance_sets]] != 1} {
    error "full_timing: the bbl_slice instances ask for different sizes (SETS $instance_sets)"
  }
  set sets [lindex $instance_sets 0]
  set width [slice_set_width $slice_netlist]
  if {(1 << $width) != $sets} {
    error "full_timing: the LLC asks for slices of $sets sets, but the slice netlist\
      has a $width-bit set index ([expr {1 << $width}] sets), so synthesize the slice at SETS=$sets"
  }
  puts "full_timing: [llength $instance_sets] slices of $sets sets from $slice_netlist"
  set netlists [list $slice_netlist $top_copy]
}

# Load the design as the flow's load_design does, from one or two netlists
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [env_var_or_empty ADDITIONAL_LEFS] {
  read_lef $lef
}
foreach netlist $netlists {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc
if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
  source $::env(PLATFORM_DIR)/derate.tcl
}
if {[env_var_exists_and_non_empty LAYER_PARASITICS_FILE]} {
  source $::env(LAYER_PARASITICS_FILE)
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
}
set_dont_use $::env(DONT_USE_CELLS)

# Count the cells, flops and macros of the linked design
set cells 0
set flops 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  } elseif {[regexp {^(DFF|SDF|ASYNC_DFF)} [$master getName]]} {
    incr flops
  }
}
puts "full_timing: linked netlist $cells cells, $flops flops, $macros macros"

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
