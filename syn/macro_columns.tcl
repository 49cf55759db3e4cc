# Macro columns at the core edges

# The flow's macro placer took over ten minutes on a unit with sixteen
# register files and then found no legal tiling (MPL-0003), so the macros are
# placed here and fixed. They stand in columns against the left and right
# edges of the core, in name order so that the macros of one array sit
# together, with their pins (on the macro's left side) turned towards the
# standard cells in the middle. Macros abut within a column, because they
# have no pins at top and bottom, and columns stand two halos apart, so no
# narrow channel is left for the power grid (PDN-0179).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set halo_x [expr {round($halo_x * $dbu)}]
set halo_y [expr {round($halo_y * $dbu)}]
set core [$block getCoreArea]
set row [lindex [$block getRows] 0]
set site_width [[$row getSite] getWidth]
set row_height [[$row getSite] getHeight]

# Collect the macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Round a coordinate up to the site grid and the row grid
proc snap {value origin pitch} {
  return [expr {$origin + (($value - $origin + $pitch - 1) / $pitch) * $pitch}]
}

# Fill columns from the left edge, then from the right edge, alternately
set left_x [expr {[$core xMin] + $halo_x}]
set right_x [expr {[$core xMax] - $halo_x}]
set left_y [expr {[$core yMin] + $halo_y}]
set right_y $left_y
set left_width 0
set right_width 0
set side left
set placed 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]

  # Start a new column on this side when the current one is full
  if {$side eq "left"} {
    if {$left_y + $height > [$core yMax] - $halo_y} {
      set left_x [expr {$left_x + $left_width + 2 * $halo_x}]
      set left_y [expr {[$core yMin] + $halo_y}]
      set left_width 0
    }
    set x [snap $left_x [$core xMin] $site_width]
    set y [snap $left_y [$core yMin] $row_height]
    set orient MY
    set left_y [expr {$y + $height}]
    set left_width [expr {max($left_width, $width)}]
  } else {
    if {$right_y + $height > [$core yMax] - $halo_y} {
      set right_x [expr {$right_x - $right_width - 2 * $halo_x}]
      set right_y [expr {[$core yMin] + $halo_y}]
      set right_width 0
    }
    set x [expr {[$core xMin] + (($right_x - $width - [$core xMin]) / $site_width) * $site_width}]
    set y [snap $right_y [$core yMin] $row_height]
    set orient R0
    set right_y [expr {$y + $height}]
    set right_width [expr {max($right_width, $width)}]
  }

  # Stop when the two sides meet
  if {$left_x + $left_width + $halo_x > $right_x - $right_width - $halo_x} {
    error "macro_columns: the macros do not fit in [expr {([$core xMax] - [$core xMin]) / $dbu}] um of core width"
  }

  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr placed
  set side [expr {$side eq "left" ? "right" : "left"}]
}
puts "macro_columns: placed $placed macros"

# Replace the flow's macro placer, which runs next, with a note. Every macro
# is fixed by now, and the placer stops on fixed macros with MPL-0006.
proc rtl_macro_placer {args} {
  puts "macro_columns: macros placed in columns, rtl_macro_placer $args not run"
}
