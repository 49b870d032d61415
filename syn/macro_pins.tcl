# Macro pins clear of the vertical tracks

# Shift each macro right by the least amount that leaves no M5 track over its
# edge pins. A track through a pin makes the router drop a via onto it beside
# the macro's own M4 supply rails, and that spacing cannot be cleared later.
set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set tracks [$grid getGridX]
set origin [lindex $tracks 0]
set step [expr {[lindex $tracks 1] - $origin}]

# Test whether a track falls within a pin's span
proc track_inside {low high origin step} {
  set first [expr {$origin + int(ceil(double($low - $origin) / $step)) * $step}]
  return [expr {$first <= $high}]
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Collect the spans of the signal pins
  set spans {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    lappend spans [list [$box xMin] [$box xMax]]
  }

  # Find the least shift that clears every span
  set shift -1
  for {set candidate 0} {$candidate < $step} {incr candidate} {
    set clear 1
    foreach span $spans {
      lassign $span low high
      if {[track_inside [expr {$low + $candidate}] [expr {$high + $candidate}] $origin $step]} {
        set clear 0
        break
      }
    }
    if {$clear} {
      set shift $candidate
      break
    }
  }
  if {$shift < 0} {
    utl::warn FLW 901 "[$inst getName]: no shift clears the M5 tracks from its pins"
    continue
  }

  # Move the macro and keep its placement status
  if {$shift > 0} {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
  }
  puts "macro_pins: [$inst getName] shifted by $shift database units"
}
