# Pin edges of the unit

# Take the edges that floorplan_size.tcl chose. Top and bottom keep the flow's
# PLACE_PINS_ARGS, which leave the macro columns' edges free.
set edges_path $::env(RESULTS_DIR)/2_pin_edges.txt
if {![file readable $edges_path]} {
  error "pin_edges: floorplan_size.tcl left no $edges_path"
}
set edges_file [open $edges_path]
set pin_edges [string trim [read $edges_file]]
close $edges_file
if {$pin_edges eq "all"} {
  set ::env(PLACE_PINS_ARGS) ""
}
puts "pin_edges: pins on [expr {$pin_edges eq "all" ? "all edges" : "top and bottom"}]"
