# Macro pin edges after macro placement

# The RAM macros have every signal pin on one vertical edge, on every other M4
# track, with the macro's own M4 supply rails ending 0.1 um inside that edge. A
# via dropped onto a pin lands next to the rail ends, and a pin edge that faces
# the core boundary or another macro across a narrow gap has no room to fan
# out. So the placer's RAMs are first moved clear of each other, a macro whose
# pin edge faces such a gap is flipped to face the wider side, the pins are
# aligned off the M5 tracks, and an M5 routing blockage along each pin edge
# makes the router leave every pin on M4 and take its via up outside the
# blockage.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Width of the M5 blockage outside each pin edge (um)
set channel_depth 1.0

# Find the vertical edges of a macro that carry signal pins
proc pin_edges {inst} {
  set box [$inst getBBox]
  set edges {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      dict lappend edges west [$pin yMin] [$pin yMax]
    } elseif {[$pin xMax] == [$box xMax]} {
      dict lappend edges east [$pin yMin] [$pin yMax]
    }
  }
  return $edges
}

# Flip a macro about its vertical axis in place
proc flip_in_place {inst} {
  set old [$inst getBBox]
  set old_x [$old xMin]
  set old_y [$old yMin]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  set orient [$inst getOrient]
  set flipped [dict get {R0 MY MY R0 MX R180 R180 MX} $orient]
  $inst setOrient $flipped
  set new [$inst getBBox]
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $old_x - [$new xMin]}] [expr {$y + $old_y - [$new yMin]}]
  $inst setPlacementStatus $status
  return $flipped
}

# Find the free room in front of a vertical edge of a macro, up to the core
# boundary or the nearest macro beside it
proc edge_room {block core inst edge} {
  set box [$inst getBBox]
  if {$edge eq "west"} {
    set room [expr {[$box xMin] - [$core xMin]}]
  } else {
    set room [expr {[$core xMax] - [$box xMax]}]
  }
  foreach other [$block getInsts] {
    if {$other eq $inst || ![[$other getMaster] isBlock]} {
      continue
    }
    set other_box [$other getBBox]
    if {[$other_box yMin] >= [$box yMax] || [$other_box yMax] <= [$box yMin]} {
      continue
    }
    if {$edge eq "west" && [$other_box xMax] <= [$box xMin]} {
      set room [expr {min($room, [$box xMin] - [$other_box xMax])}]
    } elseif {$edge eq "east" && [$other_box xMin] >= [$box xMax]} {
      set room [expr {min($room, [$other_box xMin] - [$box xMax])}]
    }
  }
  return $room
}

# Mirror the cell halo of a macro after a flip
proc mirror_halo {block inst} {
  set box [$inst getBBox]
  foreach blockage [$block getBlockages] {
    if {[$blockage getInstance] ne $inst} {
      continue
    }
    set halo [$blockage getBBox]
    set left [expr {[$box xMin] - [$halo xMin]}]
    set right [expr {[$halo xMax] - [$box xMax]}]
    set soft [$blockage isSoft]
    set x_low [expr {[$box xMin] - $right}]
    set x_high [expr {[$box xMax] + $left}]
    set y_low [$halo yMin]
    set y_high [$halo yMax]
    odb::dbBlockage_destroy $blockage
    set mirrored [odb::dbBlockage_create $block $x_low $y_low $x_high $y_high $inst]
    if {$soft} {
      $mirrored setSoft
    }
  }
}

# Clear the placer's RAMs of each other
source [file join [file dirname [info script]] macro_spacing.tcl]

# Turn a pin edge that faces a narrow gap toward the wider gap on the other side
set needed_room [expr {round(4 * $channel_depth * $units)}]
set flipped_count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set edges [dict keys [pin_edges $inst]]
  if {[llength $edges] != 1} {
    continue
  }
  set other_edge [expr {$edges eq "west" ? "east" : "west"}]
  set pin_room [edge_room $block $core $inst $edges]
  set other_room [edge_room $block $core $inst $other_edge]
  if {$pin_room < $needed_room && $other_room > $pin_room} {
    set orient [flip_in_place $inst]
    mirror_halo $block $inst
    incr flipped_count
    puts [format "macro_edges: %s flipped to %s, %.1f um in front of its pins instead of %.1f" \
      [$inst getName] $orient [expr {double($other_room) / $units}] [expr {double($pin_room) / $units}]]
  }
}
puts "macro_edges: $flipped_count macros flipped"

# Align the pins midway between the M5 tracks
source [file join [file dirname [info script]] macro_pins.tcl]

# Block M5 along each pin edge, from 0.1 um inside the macro to the channel
set m5 [[ord::get_db_tech] findLayer M5]
set depth [expr {round($channel_depth * $units)}]
set inside [expr {round(0.1 * $units)}]
set blockages 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  dict for {edge spans} [pin_edges $inst] {
    set low [tcl::mathfunc::min {*}$spans]
    set high [tcl::mathfunc::max {*}$spans]
    if {$edge eq "west"} {
      set x_low [expr {max([$core xMin], [$box xMin] - $depth)}]
      set x_high [expr {[$box xMin] + $inside}]
    } else {
      set x_low [expr {[$box xMax] - $inside}]
      set x_high [expr {min([$core xMax], [$box xMax] + $depth)}]
    }
    set room [edge_room $block $core $inst $edge]
    if {$room < 2 * $depth} {
      utl::warn FLW 902 "[$inst getName]: only [expr {double($room) / $units}] um in front of its $edge pin edge"
    }
    odb::dbObstruction_create $block $m5 $x_low $low $x_high $high
    incr blockages
  }
}
puts "macro_edges: $blockages M5 blockages along macro pin edges, $channel_depth um deep"
