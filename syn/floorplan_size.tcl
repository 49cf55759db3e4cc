# Core size from the unit's own cells

# The flow sizes the core from one utilization figure, which leaves no room
# for the 4 um halo around each macro in a unit with a dozen register files.
# The square core is therefore sized here so that the macro columns of
# macro_columns.tcl leave the standard cells BBL_STDCELL_SHARE percent of the
# rest and the pins fit on two edges, and the result is handed to the flow as
# CORE_UTILIZATION.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set stdcell_share [expr {$::env(BBL_STDCELL_SHARE) / 100.0}]

# Add up standard-cell area and list the macros in name order
set stdcell_area 0.0
set macro_area 0.0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {[$master isBlock]} {
    lappend macros [list [$inst getName] $width $height]
    set macro_area [expr {$macro_area + $width * $height}]
  } else {
    set stdcell_area [expr {$stdcell_area + $width * $height}]
  }
}
set macros [lsort -index 0 $macros]

# Return the width that the macro columns take in a core of the given height
proc columns_width {macros core_height halo_x halo_y} {
  set total 0.0
  set column_width 0.0
  set used [expr {$core_height - 2 * $halo_y}]
  set top $used
  foreach macro $macros {
    lassign $macro name width height
    if {$height > $used} {
      return -1
    }
    if {$top + $height > $used} {
      if {$column_width > 0} {
        set total [expr {$total + $column_width + 2 * $halo_x}]
      }
      set top 0.0
      set column_width 0.0
    }
    set top [expr {$top + $height}]
    set column_width [expr {max($column_width, $width)}]
  }
  if {$column_width > 0} {
    set total [expr {$total + $column_width + 2 * $halo_x}]
  }
  return $total
}

# Grow the core a micron at a time until the standard cells fit
set side [expr {ceil(sqrt($macro_area + $stdcell_area / $stdcell_share))}]
while {1} {
  set taken [columns_width $macros $side $halo_x $halo_y]
  if {$taken >= 0 && ($side - $taken) * $side * $stdcell_share >= $stdcell_area} {
    break
  }
  set side [expr {$side + 1}]
}

# Make the top and bottom edges long enough for every pin at two tracks
# apart, with a fifth to spare. A unit without macros whose pins would set
# its size that way spreads them over all four edges instead, because a core
# stretched for its pins leaves long wires between pins and cells.
set tech [ord::get_db_tech]
set pitch [expr {double(max([[$tech findLayer M4] getPitch], [[$tech findLayer M5] getPitch])) / $dbu}]
set pins [llength [$block getBTerms]]
set pin_side [expr {ceil(1.2 * $pins * 2 * $pitch / 2)}]
if {[llength $macros] == 0 && $pin_side > $side} {
  set pin_edges all
  set side [expr {max($side, ceil(1.2 * $pins * 2 * $pitch / 4))}]
} else {
  set pin_edges {top bottom}
  set side [expr {max($side, $pin_side)}]
}
set taken [columns_width $macros $side $halo_x $halo_y]

# Hand the pin edges to pin_edges.tcl, which runs before pin placement
set edges_file [open $::env(RESULTS_DIR)/2_pin_edges.txt w]
puts $edges_file $pin_edges
close $edges_file

# Leave two microns for the rounding of the core to whole rows and sites
set side [expr {$side + 2}]
set core_area [expr {$side * $side}]
set utilization [expr {100.0 * ($stdcell_area + $macro_area) / $core_area}]
set ::env(CORE_UTILIZATION) [format "%.2f" $utilization]

puts [format "floorplan_size: %d macros of %.0f um^2, standard cells %.0f um^2" \
  [llength $macros] $macro_area $stdcell_area]
puts [format "floorplan_size: core %.0f um square, macro columns %.0f um wide, CORE_UTILIZATION %s, pins on %s" \
  $side $taken $::env(CORE_UTILIZATION) [expr {$pin_edges eq "all" ? "all edges" : "top and bottom"}]]
