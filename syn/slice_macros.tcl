# RAM macros of the slice

# The data RAMs fill the west of the core in four tiers of two banks. Each
# bank is a row of eight macros in pairs whose pin edges face a channel
# between them, and the pairs stand back to back. The tag RAMs stand in four
# columns east of the data RAMs, with the state and SCT register files below
# them and the fill buffer above, paired the same way. The east of the core
# stays free for the logic and for the registers at the pins on the east edge.
# Every macro is placed FIRM, so the macro placer that runs after this script
# leaves it where it is. The placer sources this file in its own scope, so
# everything here lives in a namespace.
namespace eval slice_macros {
  # Distances in um
  variable edge_margin 4.0
  variable data_channel 20.0
  variable back_gap 2.0
  variable column_gap 10.0
  variable tag_channel 20.0
  variable stack_gap 20.0

  # Gap between macros stacked in a column, a whole number of M4 pitches.
  # Abutted tag RAMs left one M4 spacing violation at a pin next to each
  # abutment.
  variable level_gap 1.008

  # Place a macro with its lower left corner at (x, y) in um from the core
  # origin. The RAMs have their pins on the west edge, so MY turns them east.
  # The macro is then raised by less than a track pitch, so that its pins lie
  # on the tracks of their layer, because the router reaches a macro pin only
  # on a track. The macros stacked in a column and their gaps are whole
  # pitches high, so they are all raised alike and stay clear of each other.
  proc place_macro {inst x y pins} {
    set block [ord::get_db_block]
    set units [$block getDbUnitsPerMicron]
    set core [$block getCoreArea]
    $inst setPlacementStatus PLACED
    $inst setOrient [expr {$pins eq "east" ? "MY" : "R0"}]
    $inst setLocation 0 0
    set box [$inst getBBox]
    set location_x [expr {[$core xMin] + round($x * $units) - [$box xMin]}]
    set location_y [expr {[$core yMin] + round($y * $units) - [$box yMin]}]
    $inst setLocation $location_x $location_y
    foreach mterm [[$inst getMaster] getMTerms] {
      if {[$mterm getSigType] in {POWER GROUND}} {
        continue
      }
      set shape [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
      set rows [[$block findTrackGrid [$shape getTechLayer]] getGridY]
      set origin [lindex $rows 0]
      set step [expr {[lindex $rows 1] - $origin}]
      set pin_y [expr {[lindex [$inst getOrigin] 1] + ([$shape yMin] + [$shape yMax]) / 2}]
      set raise [expr {($origin - $pin_y) % $step}]
      $inst setLocation $location_x [expr {$location_y + $raise}]
      break
    }
    $inst setPlacementStatus FIRM
  }

  # Find the size of a macro in um
  proc macro_size {inst} {
    set units [[ord::get_db_block] getDbUnitsPerMicron]
    set master [$inst getMaster]
    return [list [expr {double([$master getWidth]) / $units}] [expr {double([$master getHeight]) / $units}]]
  }

  # Place macros as columns in pairs, the first column of a pair with its pins
  # east and the second with its pins west, stacked upward from y. Each item
  # ends with its instance. Returns the east edge of the last column in um.
  proc place_columns {items x y per_column channel} {
    variable back_gap
    variable level_gap
    lassign [macro_size [lindex $items 0 end]] width height
    set pitch [expr {$per_column > 1 ? $height + $level_gap : $height}]
    set index 0
    foreach item $items {
      set column [expr {$index / $per_column}]
      set pair [expr {$column / 2}]
      set side [expr {$column % 2}]
      set column_x [expr {$x + $pair * (2 * $width + $channel + $back_gap) + $side * ($width + $channel)}]
      place_macro [lindex $item end] $column_x [expr {$y + ($index % $per_column) * $pitch}] \
        [expr {$side == 0 ? "east" : "west"}]
      incr index
    }
    set pairs [expr {(($index + $per_column - 1) / $per_column + 1) / 2}]
    return [expr {$x + $pairs * (2 * $width + $channel) + ($pairs - 1) * $back_gap}]
  }

  proc run {} {
    variable level_gap
    variable edge_margin
    variable data_channel
    variable back_gap
    variable column_gap
    variable tag_channel
    variable stack_gap
    set block [ord::get_db_block]
    set units [$block getDbUnitsPerMicron]
    set core [$block getCoreArea]
    set core_width [expr {double([$core dx]) / $units}]
    set core_height [expr {double([$core dy]) / $units}]

    # Sort the macros into groups by instance name
    set groups [dict create data {} tag {} lookup_rf {} fill {}]
    foreach inst [$block getInsts] {
      if {![[$inst getMaster] isBlock]} {
        continue
      }
      set name [$inst getName]
      if {[regexp {u_data_array\.g_bank\\?\[([0-9]+)\\?\].*g_col\\?\[([0-9]+)\\?\]} $name -> bank column]} {
        dict lappend groups data [list $bank $column $inst]
      } elseif {[regexp {u_tag_array\.g_way\\?\[([0-9]+)\\?\].*g_row\\?\[([0-9]+)\\?\]} $name -> way row]} {
        dict lappend groups tag [list $row $way $inst]
      } elseif {[regexp {u_lookup\.(u_state_array|u_sct)\.} $name]} {
        dict lappend groups lookup_rf [list $name $inst]
      } elseif {[regexp {u_fill_buf\.} $name]} {
        dict lappend groups fill [list $name $inst]
      } else {
        utl::error FLW 930 "slice_macros: no place for macro $name"
      }
    }
    foreach {group count} {data 64 tag 64 lookup_rf 12 fill 24} {
      if {[llength [dict get $groups $group]] != $count} {
        utl::error FLW 931 "slice_macros: [llength [dict get $groups $group]] $group macros, the floorplan has room for $count"
      }
    }

    # Place the data RAMs, two banks to a tier, the tiers spread over the height
    set data [dict get $groups data]
    set data_height [lindex [macro_size [lindex $data 0 end]] 1]
    set tier_gap [expr {($core_height - 2 * $edge_margin - 4 * $data_height) / 3}]
    if {$tier_gap < 10} {
      utl::error FLW 932 "slice_macros: core of $core_height um too low for four tiers of data RAMs"
    }
    set data_east $edge_margin
    for {set tier 0} {$tier < 4} {incr tier} {
      set y [expr {$edge_margin + $tier * ($data_height + $tier_gap)}]
      set x $edge_margin
      foreach bank [list [expr {2 * $tier}] [expr {2 * $tier + 1}]] {
        set row {}
        foreach item $data {
          if {[lindex $item 0] == $bank} {
            lappend row $item
          }
        }
        set x [expr {[place_columns [lsort -integer -index 1 $row] $x $y 1 $data_channel] + $back_gap}]
      }
      set data_east [expr {max($data_east, $x - $back_gap)}]
    }

    # Place the tag RAMs, a column for each row of sets with the ways stacked
    set tags [lsort -integer -index 0 [lsort -integer -index 1 [dict get $groups tag]]]
    set tag_height [expr {16 * [lindex [macro_size [lindex $tags 0 end]] 1] + 15 * $level_gap}]
    set tag_x [expr {$data_east + $column_gap}]
    set tag_y [expr {($core_height - $tag_height) / 2}]
    set tag_east [place_columns $tags $tag_x $tag_y 16 $tag_channel]

    # Place the state and SCT register files below the tags, the fill buffer above
    set lookup_rf [lsort -dictionary -index 0 [dict get $groups lookup_rf]]
    set rf_height [expr {3 * [lindex [macro_size [lindex $lookup_rf 0 end]] 1] + 2 * $level_gap}]
    set rf_y [expr {$tag_y - $stack_gap - $rf_height}]
    set fill [lsort -dictionary -index 0 [dict get $groups fill]]
    set fill_y [expr {$tag_y + $tag_height + $stack_gap}]
    set fill_height [expr {6 * [lindex [macro_size [lindex $fill 0 end]] 1] + 5 * $level_gap}]
    if {$rf_y < $edge_margin || $fill_y + $fill_height > $core_height - $edge_margin} {
      utl::error FLW 933 "slice_macros: core of $core_height um too low for the tag column"
    }
    place_columns $lookup_rf $tag_x $rf_y 3 $tag_channel
    place_columns $fill $tag_x $fill_y 6 $tag_channel

    puts [format "slice_macros: data RAMs to x = %.1f um in tiers %.1f um apart, tag column to x = %.1f um, %.1f um free to the east" \
      $data_east $tier_gap $tag_east [expr {$core_width - $tag_east}]]
  }
}
slice_macros::run
