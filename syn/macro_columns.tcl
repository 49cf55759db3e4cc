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

# Collect the macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Round a coordinate up to a grid
proc snap {value origin pitch} {
  return [expr {$origin + (($value - $origin + $pitch - 1) / $pitch) * $pitch}]
}

# Find the track grid that a macro's signal pins sit on
#
# The register files have a pin one track wide on every second M4 track.
# Macros stacked on the row grid left these pins up to 42 nm off the tracks,
# and the router could not reach some of them (DRT-0255 in bbl_ingress). A
# macro is therefore placed at a height that puts the centre of its first
# signal pin on a track, which puts every pin of these macros on one.
proc pin_track {block master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getDirection] ne "HORIZONTAL"} {
          continue
        }
        set grid [$block findTrackGrid $layer]
        if {$grid eq "NULL"} {
          error "macro_columns: no tracks on [$layer getName] for [$master getName]"
        }
        set tracks [$grid getGridY]
        set pin_y [expr {([$box yMin] + [$box yMax]) / 2}]
        return [list $pin_y [lindex $tracks 0] [expr {[lindex $tracks 1] - [lindex $tracks 0]}]]
      }
    }
  }
  error "macro_columns: [$master getName] has no signal pin on a horizontal layer"
}

# Round a macro's height up so that its pins sit on tracks
proc snap_pins {value block master} {
  lassign [pin_track $block $master] pin_y origin pitch
  return [expr {[snap [expr {$value + $pin_y}] $origin $pitch] - $pin_y}]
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
    set y [snap_pins $left_y $block $master]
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
    set y [snap_pins $right_y $block $master]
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
