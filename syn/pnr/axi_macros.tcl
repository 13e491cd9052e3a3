# ============================================================================
# axi_macros.tcl : register-file macros in columns along the core's edge
# ============================================================================

# Every pin of the register file lies on M4 at the macro's left edge. Where
# the flow's macro placer chose the positions, the router left shorts and
# spacing faults at the pins of some macros, each with an M5 track close to
# its pin edge. The macros are therefore placed unmirrored, with the left
# edge 8 nm right of an M5 track, an offset at which every pin was routed
# cleanly. M5 tracks lie at 12 nm plus multiples of 48 nm on this platform,
# and the pins fall on M4 tracks where the macro's lower edge is a multiple
# of 48 nm.
set track_offset 0.012
set track_pitch  0.048
set edge_offset  0.008
set row_pitch    0.048

# Columns stand at the right edge of the core with the pins facing left, and
# each column leaves a channel for the pins of the column to its right.
set margin  2.0
set gap     2.0
set channel 4.0

proc snap_down {value origin pitch} {
  set snapped [expr {$origin + floor(($value - $origin) / $pitch) * $pitch}]
  return [expr {round($snapped * 1000.0) / 1000.0}]
}

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
set block  [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

set core        [$block getCoreArea]
set core_left   [ord::dbu_to_microns [$core xMin]]
set core_right  [ord::dbu_to_microns [$core xMax]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_top    [ord::dbu_to_microns [$core yMax]]

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
set index 0
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set width  [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set per_column [expr {int(($core_top - $core_bottom - 2 * $margin + $gap) / ($height + $gap))}]
  if {$per_column < 1} {
    error "axi_macros.tcl: the core is lower than one macro"
  }

  set column [expr {$index / $per_column}]
  set row    [expr {$index % $per_column}]
  set x [expr {$core_right - $margin - ($column + 1) * $width - $column * $channel}]
  set x [snap_down $x [expr {$track_offset + $edge_offset}] $track_pitch]
  set y [snap_down [expr {$core_bottom + $margin + $row * ($height + $gap)}] 0.0 $row_pitch]
  if {$x < $core_left + $margin} {
    error "axi_macros.tcl: the macros do not fit in the core"
  }

  place_macro -macro_name $name -location [list $x $y] -orientation R0
  $inst setPlacementStatus LOCKED
  incr index
}
