# Block and unit timing at 384 MHz

set clk_name core_clock
set clk_period 2604

# Give a unit without a clock port a virtual clock for its port budgets
set clk_port [get_ports -quiet clk]
if {[llength $clk_port]} {
  create_clock -name $clk_name -period $clk_period $clk_port
} else {
  create_clock -name $clk_name -period $clk_period
}

# Clock uncertainty with an ideal clock
#
# Setup keeps 100 ps for the skew that the clock tree will add and for the
# jitter of the clock source, and hold keeps 30 ps for the skew. From clock
# tree synthesis on, syn/cts_uncertainty.tcl lowers both to the jitter and a
# margin, because the propagated clock then carries the skew itself.
set_clock_uncertainty -setup 100 [get_clocks $clk_name]
set_clock_uncertainty -hold 30 [get_clocks $clk_name]

# Pick the port budgets
#
# The ports of a whole block (bbl_llc, bbl_slice, bbl_acc_cache, bbl_mesi_tu) face
# routers, the DDR controller and the register block, which launch and
# capture every port in flops. They need only their clock-to-output or their
# setup plus wire, so inputs arrive and outputs are due at a fifth of the
# cycle from either edge. A unit keeps this budget on the ports that its block
# wires straight to block ports, listed by syn/block_ports.py in the file
# that BBL_BLOCK_PORTS names.
#
# The other ports of a unit face another unit of the same block, which shares
# the cycle with it. Outputs are due at 35% of the cycle (output delay 65%)
# and inputs arrive at 40%, which leaves 5% (130 ps) for the wire between the
# two units. The split follows the whole block's floorplan timing
# (make -C syn floorplan) and the synthesized units, in which a unit output
# settles at most 710 ps after the edge and an input reaches a flop at most
# 1,250 ps after it arrives.
set block_budget 0.2
set unit_input_budget 0.4
set unit_output_budget 0.65
set feedthrough_budget 0.3

set design [current_design]
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set block_inputs {}
set block_outputs {}
set unit_inputs {}
set unit_outputs {}

if {[lsearch -exact {bbl_llc bbl_slice bbl_acc_cache bbl_mesi_tu} $design] >= 0} {
  set block_inputs $data_inputs
  set block_outputs $data_outputs
} else {
  if {![info exists ::env(BBL_BLOCK_PORTS)] || ![file readable $::env(BBL_BLOCK_PORTS)]} {
    error "constraint.sdc: $design is a unit, and BBL_BLOCK_PORTS names no readable port list"
  }
  set port_lists [open $::env(BBL_BLOCK_PORTS)]
  eval [read $port_lists]
  close $port_lists
  set facing_inputs $block_inputs
  set facing_outputs $block_outputs
  set block_inputs {}
  set block_outputs {}

  # Sort every port bit by its bus name
  foreach port $data_inputs {
    set bus [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
    if {[lsearch -exact $facing_inputs $bus] >= 0} {
      lappend block_inputs $port
    } else {
      lappend unit_inputs $port
    }
  }
  foreach port $data_outputs {
    set bus [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
    if {[lsearch -exact $facing_outputs $bus] >= 0} {
      lappend block_outputs $port
    } else {
      lappend unit_outputs $port
    }
  }
}

# Time the ports against the design's own clock leaves
#
# The far side of every port hangs off the same clock tree as this design's
# flops, so port delays are taken from the clock arrival at one of its flops
# rather than at the clock port. They then follow the design's own insertion
# delay before and after clock tree synthesis.
# A unit without flops has no clock tree, so its ports are timed from the
# clock edge itself
set flops [get_cells -filter "ref_name =~ DFF*" *]
set leaf_args {}
if {[llength $flops]} {
  set leaf_args [list -reference_pin [get_pins -of_objects [lindex $flops 0] -filter "name == CLK"]]
}

# Set the setup budgets
foreach {ports share} [list $block_inputs $block_budget $unit_inputs $unit_input_budget] {
  if {[llength $ports]} {
    set_input_delay -max [expr {$clk_period * $share}] -clock $clk_name {*}$leaf_args $ports
  }
}
foreach {ports share} [list $block_outputs $block_budget $unit_outputs $unit_output_budget] {
  if {[llength $ports]} {
    set_output_delay -max [expr {$clk_period * $share}] -clock $clk_name {*}$leaf_args $ports
  }
}

# Hold: every port changes no sooner than 20 ps after the clock edge, which
# is less than the fastest clock-to-output of an ASAP7 flop and at least the
# hold of one. An output must therefore keep its value for 20 ps, and an
# input may change 20 ps after the edge.
set_input_delay -min 20 -clock $clk_name {*}$leaf_args $data_inputs
set_output_delay -min -20 -clock $clk_name {*}$leaf_args $data_outputs

# Drive every input from a BUFx2 and load every output with 3.898 fF, the
# driver and load that synthesis assumes (ABC_DRIVER_CELL, ABC_LOAD_IN_FF of
# the platform), so that port slews and the wire between units are timed
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 $data_outputs

# Give paths from an input straight to a unit output their own share
#
# The budgets leave little or nothing for a path that passes through a unit
# without a flop (a ready or credit return, or a bypass between units). Such
# a path gets 30% of the cycle, and the whole block's floorplan timing checks
# the chain it belongs to. The limit is a max delay, which counts from the
# input delay to the output delay like every port path, so both are added.
foreach {ports share} [list $block_inputs $block_budget $unit_inputs $unit_input_budget] {
  if {[llength $ports] && [llength $unit_outputs]} {
    set feedthrough_max [expr {$clk_period * ($share + $unit_output_budget + $feedthrough_budget)}]
    set_max_delay $feedthrough_max -from $ports -to $unit_outputs
  }
}
