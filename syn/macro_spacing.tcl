# Macro spacing after macro placement

# The macro placer can leave two of its RAMs closer than the halo, side by
# side or corner to corner, and even with their pin edges facing each other
# across a gap that no wire fits through. Each such RAM is moved by the least
# distance that clears the halo to every other macro, and its cell halo moves
# with it. RAMs stacked in one column, with equal left and right edges, may
# stand closer, because the router reaches their pins from the side. Macros
# placed FIRM by a floorplan script stay where they are.
namespace eval macro_spacing {
  variable block [ord::get_db_block]
  variable units [$block getDbUnitsPerMicron]
  variable core [$block getCoreArea]
  variable halo_x [expr {round([lindex $::env(MACRO_PLACE_HALO) 0] * $units)}]
  variable halo_y [expr {round([lindex $::env(MACRO_PLACE_HALO) 1] * $units)}]

  # Two pin edges that face each other need room for the wires of both
  variable facing_x [expr {2 * $halo_x}]
  variable macros [dict create]
  variable pitch_y [expr {[lindex [[$block findTrackGrid [[ord::get_db_tech] findLayer M4]] getGridY] 1]
    - [lindex [[$block findTrackGrid [[ord::get_db_tech] findLayer M4]] getGridY] 0]}]

  # Find the vertical edge of a RAM that carries its signal pins
  proc pin_edge {inst} {
    set box [$inst getBBox]
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
        continue
      }
      set pin [$iterm getBBox]
      if {[$pin xMin] == [$box xMin]} {
        return west
      }
      if {[$pin xMax] == [$box xMax]} {
        return east
      }
    }
    return none
  }

  # Check a box against another macro's box. Side by side, two pin edges
  # that face each other need twice the halo, one pin edge the halo, and two
  # backs may touch. Corner to corner, the macros keep the halo in x or in y.
  # Macros stacked in one column only must not overlap.
  proc too_close {box edge other_box other_edge} {
    variable halo_x
    variable halo_y
    variable facing_x
    lassign $box x_low y_low x_high y_high
    lassign $other_box other_x_low other_y_low other_x_high other_y_high
    set gap_x [expr {max($other_x_low - $x_high, $x_low - $other_x_high)}]
    set gap_y [expr {max($other_y_low - $y_high, $y_low - $other_y_high)}]
    if {$x_low == $other_x_low && $x_high == $other_x_high} {
      return [expr {$gap_y < 0}]
    }
    if {$gap_y >= 0} {
      return [expr {$gap_x < $halo_x && $gap_y < $halo_y}]
    }
    if {$x_high <= $other_x_low} {
      set pins [expr {($edge eq "east") + ($other_edge eq "west")}]
    } else {
      set pins [expr {($edge eq "west") + ($other_edge eq "east")}]
    }
    set need_x [lindex [list 0 $halo_x $facing_x] $pins]
    return [expr {$gap_x < $need_x}]
  }

  # Check a RAM at a trial box against the core and every other macro
  proc clear_at {inst box} {
    variable core
    variable macros
    lassign $box x_low y_low x_high y_high
    if {$x_low < [$core xMin] || $y_low < [$core yMin] || $x_high > [$core xMax] || $y_high > [$core yMax]} {
      return 0
    }
    set edge [dict get $macros $inst edge]
    dict for {other entry} $macros {
      if {$other ne $inst && [too_close $box $edge [dict get $entry box] [dict get $entry edge]]} {
        return 0
      }
    }
    return 1
  }

  # List the macros that a RAM stands too close to
  proc neighbours {inst} {
    variable macros
    set box [dict get $macros $inst box]
    set edge [dict get $macros $inst edge]
    set found {}
    dict for {other entry} $macros {
      if {$other ne $inst && [too_close $box $edge [dict get $entry box] [dict get $entry edge]]} {
        lappend found $other
      }
    }
    return $found
  }

  # Find the nearest clear place of a RAM. The trial places put one of its
  # edges a halo (or two) from an edge of another macro, in x, in y or both,
  # and the vertical moves are whole M4 pitches so that the pins stay on
  # their tracks.
  proc nearest_place {inst} {
    variable macros
    variable halo_x
    variable halo_y
    variable facing_x
    variable pitch_y
    lassign [dict get $macros $inst box] x_low y_low x_high y_high
    set width [expr {$x_high - $x_low}]
    set height [expr {$y_high - $y_low}]
    set xs [list $x_low]
    set ys [list $y_low]
    dict for {other entry} $macros {
      if {$other eq $inst} {
        continue
      }
      lassign [dict get $entry box] other_x_low other_y_low other_x_high other_y_high
      foreach gap [list $halo_x $facing_x] {
        lappend xs [expr {$other_x_high + $gap}] [expr {$other_x_low - $gap - $width}]
      }
      foreach y [list [expr {$other_y_high + $halo_y}] [expr {$other_y_low - $halo_y - $height}]] {
        set steps [expr {int(ceil(abs(double($y - $y_low)) / $pitch_y))}]
        lappend ys [expr {$y_low + ($y >= $y_low ? 1 : -1) * $steps * $pitch_y}]
      }
    }
    set trials {}
    foreach x [lsort -unique -integer $xs] {
      foreach y [lsort -unique -integer $ys] {
        lappend trials [list [expr {abs($x - $x_low) + abs($y - $y_low)}] $x $y]
      }
    }
    foreach trial [lsort -integer -index 0 $trials] {
      lassign $trial distance x y
      if {[clear_at $inst [list $x $y [expr {$x + $width}] [expr {$y + $height}]]]} {
        return $trial
      }
    }
    return {}
  }

  # Move a RAM and the cell halo that belongs to it
  proc move_to {inst x y} {
    variable block
    variable macros
    lassign [dict get $macros $inst box] x_low y_low x_high y_high
    set shift_x [expr {$x - $x_low}]
    set shift_y [expr {$y - $y_low}]
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] location_x location_y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$location_x + $shift_x}] [expr {$location_y + $shift_y}]
    $inst setPlacementStatus $status
    foreach blockage [$block getBlockages] {
      if {[$blockage getInstance] ne $inst} {
        continue
      }
      set halo [$blockage getBBox]
      set soft [$blockage isSoft]
      set moved [odb::dbBlockage_create $block [expr {[$halo xMin] + $shift_x}] [expr {[$halo yMin] + $shift_y}] \
        [expr {[$halo xMax] + $shift_x}] [expr {[$halo yMax] + $shift_y}] $inst]
      if {$soft} {
        $moved setSoft
      }
      odb::dbBlockage_destroy $blockage
    }
    set box [$inst getBBox]
    dict set macros $inst box [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  }

  # Move the placer's RAMs clear of each other
  proc legalize {} {
    variable block
    variable units
    variable macros

    # Collect every macro with its box and pin edge
    foreach inst [$block getInsts] {
      if {![[$inst getMaster] isBlock]} {
        continue
      }
      set box [$inst getBBox]
      set edge [pin_edge $inst]
      dict set macros $inst [dict create box [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] \
        edge $edge movable [expr {[$inst getPlacementStatus] eq "LOCKED"}]]
    }

    # Move the placer's RAMs until none stands too close, each time the one
    # whose nearest clear place is closest
    set moved_count 0
    set moves_left [expr {2 * [dict size $macros]}]
    while {$moves_left > 0} {
      set best {}
      dict for {inst entry} $macros {
        if {![dict get $entry movable]} {
          continue
        }
        set crowded [neighbours $inst]
        if {[llength $crowded] == 0} {
          continue
        }
        set place [nearest_place $inst]
        if {[llength $place] > 0 && ([llength $best] == 0 || [lindex $place 0] < [lindex $best 1 0])} {
          set best [list $inst $place $crowded]
        }
      }
      if {[llength $best] == 0} {
        break
      }
      lassign $best inst place crowded
      lassign $place distance x y
      lassign [dict get $macros $inst box] old_x old_y
      move_to $inst $x $y
      incr moved_count
      incr moves_left -1
      puts [format "macro_spacing: %s moved by (%.3f, %.3f) um, clear of %s" [$inst getName] \
        [expr {double($x - $old_x) / $units}] [expr {double($y - $old_y) / $units}] \
        [join [lmap other $crowded {$other getName}] ", "]]
    }

    # Stop on any RAM that is still too close
    set left 0
    dict for {inst entry} $macros {
      if {[dict get $entry movable] && [llength [neighbours $inst]] > 0} {
        utl::warn FLW 903 "macro_spacing: [$inst getName] still stands too close to [join [lmap other [neighbours $inst] {$other getName}] ", "]"
        incr left
      }
    }
    if {$left > 0} {
      utl::error FLW 904 "macro_spacing: $left macros could not be moved clear"
    }
    puts "macro_spacing: $moved_count macros moved"
  }
}
macro_spacing::legalize
