# Hard blocks in the corners of the core

# Each block has its pins on its east edge. The blocks fill the four corners in
# the order of their instance names (south-west, north-west, south-east,
# north-east) and are mirrored so that every pin edge faces the central channel
# and the same pins of each block lie nearest the middle of the core. The
# macros that are not blocks are left to the macro placer, in the channel.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
# The placer script sources this file in its own scope, so names here must not
# reuse its variables (halo_x and halo_y among them)
lassign $::env(MACRO_PLACE_HALO) block_halo_x block_halo_y
set block_halo_x [expr {round($block_halo_x * $units)}]
set block_halo_y [expr {round($block_halo_y * $units)}]

# Find the block instances
set blocks {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] in $::env(BLOCK_MASTERS)} {
    lappend blocks [list [$inst getName] $inst]
  }
}
set blocks [lsort -dictionary -index 0 $blocks]
if {[llength $blocks] != 4} {
  utl::error FLW 910 "block_place: [llength $blocks] hard blocks, the floorplan has room for 4"
}

# Find the distance from a point to the nearest track of a grid
proc track_offset {value origin step} {
  return [expr {($value - $origin) % $step}]
}

set m4_grid [$block findTrackGrid [[ord::get_db_tech] findLayer M4]]
set m4_rows [$m4_grid getGridY]
set m4_origin [lindex $m4_rows 0]
set m4_step [expr {[lindex $m4_rows 1] - $m4_origin}]

set corners {
  {west south R0}
  {west north MX}
  {east south MY}
  {east north R180}
}
foreach item $blocks corner $corners {
  set inst [lindex $item 1]
  lassign $corner side level orient

  # Mirror the block, then move its box into the corner, a halo from the edges
  $inst setPlacementStatus PLACED
  $inst setOrient $orient
  $inst setLocation 0 0
  set box [$inst getBBox]
  set width [$box getDX]
  set height [$box getDY]
  set x [expr {$side eq "west" ? [$core xMin] + $block_halo_x : [$core xMax] - $block_halo_x - $width}]
  set y [expr {$level eq "south" ? [$core yMin] + $block_halo_y : [$core yMax] - $block_halo_y - $height}]
  $inst setLocation [expr {$x - [$box xMin]}] [expr {$y - [$box yMin]}]

  # Shift the block toward the middle until its M4 pins lie on the core's M4
  # tracks, which the mirroring may have moved them off
  set pin_y {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {POWER GROUND}} {
      set pin [$iterm getBBox]
      set pin_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
      break
    }
  }
  if {$pin_y ne {}} {
    set offset [track_offset $pin_y $m4_origin $m4_step]
    if {$offset != 0} {
      set shift [expr {$level eq "south" ? $m4_step - $offset : -$offset}]
      lassign [$inst getLocation] inst_x inst_y
      $inst setLocation $inst_x [expr {$inst_y + $shift}]
    }
  }
  $inst setPlacementStatus FIRM

  # Keep standard cells a halo away from the block
  set box [$inst getBBox]
  odb::dbBlockage_create $block \
    [expr {max([$core xMin], [$box xMin] - $block_halo_x)}] [expr {max([$core yMin], [$box yMin] - $block_halo_y)}] \
    [expr {min([$core xMax], [$box xMax] + $block_halo_x)}] [expr {min([$core yMax], [$box yMax] + $block_halo_y)}] \
    $inst
  puts [format "block_place: %s %s at (%.3f, %.3f) to (%.3f, %.3f), pins toward the %s" \
    [$inst getName] $orient [expr {double([$box xMin]) / $units}] [expr {double([$box yMin]) / $units}] \
    [expr {double([$box xMax]) / $units}] [expr {double([$box yMax]) / $units}] \
    [expr {$side eq "west" ? "east" : "west"}]]
}
