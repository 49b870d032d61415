# Macro pins clear of the vertical tracks

# Shift each macro sideways so that its edge pins lie midway between two M5
# tracks. A track through or beside a pin makes the router drop a via onto it
# next to the macro's own M4 supply rails, and that spacing cannot be cleared.
set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set tracks [$grid getGridX]
set origin [lindex $tracks 0]
set step [expr {[lindex $tracks 1] - $origin}]
set rows_y [[$block findTrackGrid [[ord::get_db_tech] findLayer M4]] getGridY]
set step_y [expr {[lindex $rows_y 1] - [lindex $rows_y 0]}]
set core [$block getCoreArea]
set margin [expr {2 * [$block getDbUnitsPerMicron]}]

# Find the distance from a point to the nearest track
proc track_distance {x origin step} {
  set offset [expr {($x - $origin) % $step}]
  return [expr {min($offset, $step - $offset)}]
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Collect the centres of the signal pins, doubled to stay in whole units
  set centres {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    lappend centres [expr {[$box xMin] + [$box xMax]}]
  }

  # Find the smallest shift that keeps every pin farthest from the tracks and
  # overlaps no other macro, to the right if one will do, else to the left
  set box [$inst getBBox]
  set best_shift 0
  set best_distance -1
  foreach direction {1 -1} {
    if {$best_distance >= 0} {
      break
    }
    for {set step_count 0} {$step_count < $step} {incr step_count} {
      set shift [expr {$direction * $step_count}]
      set distance [expr {2 * $step}]
      foreach centre $centres {
        set distance [expr {min($distance, \
          [track_distance [expr {$centre + 2 * $shift}] [expr {2 * $origin}] [expr {2 * $step}]])}]
      }
      if {$distance <= $best_distance} {
        continue
      }
      set overlap 0
      foreach other [$block getInsts] {
        if {$other eq $inst || ![[$other getMaster] isBlock]} {
          continue
        }
        set other_box [$other getBBox]
        if {[$box xMin] + $shift < [$other_box xMax] && [$box xMax] + $shift > [$other_box xMin]
            && [$box yMin] < [$other_box yMax] && [$box yMax] > [$other_box yMin]} {
          set overlap 1
          break
        }
      }
      if {!$overlap} {
        set best_distance $distance
        set best_shift $shift
      }
    }
  }

  # Move the macro and keep its placement status
  if {$best_shift != 0} {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $best_shift}] $y
    $inst setPlacementStatus $status
  }
  puts [format "macro_pins: %s shifted by %d units, pins %.1f units from the tracks" \
    [$inst getName] $best_shift [expr {$best_distance / 2.0}]]
}

# Lift the macros that sit on the bottom of the core by 2 um, in whole M4
# pitches so that their pins stay on the tracks, and push up the macros stacked
# above them and any that the lift would touch. A pin next to a supply rail at the core edge can be reached from
# one side only.
proc move_up {inst lift} {
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation $x [expr {$y + $lift}]
  $inst setPlacementStatus $status
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [[$inst getBBox] yMin] $inst]
  }
}
foreach item [lsort -integer -index 0 $macros] {
  set inst [lindex $item 1]
  set box [$inst getBBox]
  set gap [expr {[$box yMin] - [$core yMin]}]
  if {$gap >= $margin} {
    continue
  }
  set lift [expr {int(ceil(double($margin - $gap) / $step_y)) * $step_y}]
  set column [list $inst]
  foreach other $macros {
    set other_inst [lindex $other 1]
    set other_box [$other_inst getBBox]
    if {$other_inst ne $inst && [$other_box yMin] >= [$box yMin]
        && [$other_box xMin] < [$box xMax] && [$other_box xMax] > [$box xMin]} {
      lappend column $other_inst
    }
  }
  set grown 1
  while {$grown} {
    set grown 0
    foreach other $macros {
      set other_inst [lindex $other 1]
      if {$other_inst in $column} {
        continue
      }
      set other_box [$other_inst getBBox]
      foreach member $column {
        set member_box [$member getBBox]
        if {[$other_box xMin] < [$member_box xMax] && [$other_box xMax] > [$member_box xMin]
            && [$other_box yMin] < [$member_box yMax] + $lift
            && [$other_box yMax] > [$member_box yMin] + $lift} {
          lappend column $other_inst
          set grown 1
          break
        }
      }
    }
  }
  set top 0
  foreach member $column {
    set top [expr {max($top, [[$member getBBox] yMax])}]
  }
  if {$top + $lift > [$core yMax]} {
    utl::warn FLW 901 "[$inst getName]: no room to lift it off the core edge"
    continue
  }
  foreach member $column {
    move_up $member $lift
  }
  puts "macro_pins: [$inst getName] and [expr {[llength $column] - 1}] macros above it lifted by $lift units"
}
