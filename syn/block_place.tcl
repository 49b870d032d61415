# Hard blocks in the corners of the core

# Each block has its pins on its east edge, on more than one layer. The blocks
# fill the four corners in the order of their instance names (south-west,
# north-west, south-east, north-east), and the east column is mirrored about
# its vertical axis so that every pin edge faces the central channel. No block
# is mirrored about a horizontal axis, because that would move its pins on M4
# and M6 off the tracks of one of the two layers whatever the block's height.
# The macros that are not blocks are left to the macro placer, in the channel.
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

# Find the horizontal track grid (origin and step) of each layer that
# carries block pins, and the centre of one pin on it in the block's own
# coordinates, which no orientation used here turns upside down
proc block_pin_grids {block inst} {
  set grids [dict create]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {[dict exists $grids [$layer getName]]} {
          continue
        }
        set rows [[$block findTrackGrid $layer] getGridY]
        set origin [lindex $rows 0]
        set centre [expr {([$box yMin] + [$box yMax]) / 2}]
        dict set grids [$layer getName] [list $origin [expr {[lindex $rows 1] - $origin}] $centre]
      }
    }
  }
  return $grids
}

set corners {
  {west south R0}
  {west north R0}
  {east south MY}
  {east north MY}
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

  # Shift the block toward the middle by the least distance that puts a pin
  # of each pin layer on that layer's tracks
  set grids [block_pin_grids $block $inst]
  set limit 1
  dict for {layer grid} $grids {
    set limit [expr {$limit * [lindex $grid 1]}]
  }
  set found 0
  lassign [$inst getLocation] inst_x inst_y
  set origin_y [lindex [$inst getOrigin] 1]
  for {set shift 0} {$shift < $limit && !$found} {incr shift} {
    set signed [expr {$level eq "south" ? $shift : -$shift}]
    set found 1
    dict for {layer grid} $grids {
      lassign $grid origin step centre
      set y [expr {$origin_y + $centre + $signed}]
      if {($y - $origin) % $step != 0} {
        set found 0
        break
      }
    }
  }
  if {!$found} {
    utl::error FLW 911 "block_place: no shift puts the pins of [$inst getName] on the tracks of [dict keys $grids]"
  }
  $inst setLocation $inst_x [expr {$inst_y + $signed}]
  $inst setPlacementStatus FIRM

  # Keep standard cells a halo away from the block. The halo is soft, because
  # the tap and end cells of the rows beside the block lie inside it, and the
  # detailed placer refuses fixed cells under a hard blockage.
  set box [$inst getBBox]
  set halo [odb::dbBlockage_create $block \
    [expr {max([$core xMin], [$box xMin] - $block_halo_x)}] [expr {max([$core yMin], [$box yMin] - $block_halo_y)}] \
    [expr {min([$core xMax], [$box xMax] + $block_halo_x)}] [expr {min([$core yMax], [$box yMax] + $block_halo_y)}] \
    $inst]
  $halo setSoft
  puts [format "block_place: %s %s at (%.3f, %.3f) to (%.3f, %.3f), pins toward the %s" \
    [$inst getName] $orient [expr {double([$box xMin]) / $units}] [expr {double([$box yMin]) / $units}] \
    [expr {double([$box xMax]) / $units}] [expr {double([$box yMax]) / $units}] \
    [expr {$side eq "west" ? "east" : "west"}]]
}
