# Boundary registers at their pins

# Every port of a hard block runs flop to flop to its neighbour, so its own
# register must stand at its pin, or the wire inside the block eats the short
# port budget. This runs after pin placement and before global placement. For
# each port it finds the registers that the port drives or that drive it, and
# when there are at most BOUNDARY_MAX_REGISTERS of them (2 by default) places
# them FIRM on the free sites nearest the pin, so that the placer puts the
# logic around them. The slot of each register is as wide as the widest flop,
# so that a later resize still fits. A port whose path reaches more registers,
# or a macro, is left to the placer and listed in REPORTS_DIR/boundary_flops.rpt.
namespace eval boundary_flops {
  variable register_pattern {^(DFF|DHL|DLL|ASYNC_DFF)}
  variable buffer_pattern {^(BUF|HB|INV)}

  # Find the registers on the path of a port, and the cells between
  proc port_cells {port} {
    variable register_pattern
    variable buffer_pattern
    set sta_port [get_ports [$port getName]]
    if {[$port getIoType] eq "INPUT"} {
      set ends [get_fanout -from $sta_port -endpoints_only -only_cells -flat]
      set all [get_fanout -from $sta_port -only_cells -flat]
    } else {
      set ends [get_fanin -to $sta_port -startpoints_only -only_cells -flat]
      set all [get_fanin -to $sta_port -only_cells -flat]
    }
    set registers {}
    set macros 0
    foreach cell $ends {
      set inst [sta::sta_to_db_inst $cell]
      if {$inst eq "NULL" || $inst eq ""} {
        continue
      }
      if {[[$inst getMaster] isBlock]} {
        incr macros
      } elseif {[regexp $register_pattern [[$inst getMaster] getName]]} {
        lappend registers $inst
      }
    }
    set logic 0
    foreach cell $all {
      set inst [sta::sta_to_db_inst $cell]
      if {$inst eq "NULL" || $inst eq ""} {
        continue
      }
      set master [$inst getMaster]
      if {![$master isBlock] && ![regexp $register_pattern [$master getName]]
          && ![regexp $buffer_pattern [$master getName]]} {
        incr logic
      }
    }
    return [list $registers $macros $logic]
  }

  # Collect the free intervals of every row, in sites, keyed by row bottom
  proc free_rows {block} {
    set rows [dict create]
    foreach row [$block getRows] {
      set box [$row getBBox]
      dict lappend rows [$box yMin] [list [$box xMin] [$box xMax] [[$row getSite] getWidth] [$row getOrient]]
    }
    set taken [dict create]
    set height [[[lindex [$block getRows] 0] getSite] getHeight]
    set row_low [tcl::mathfunc::min {*}[dict keys $rows]]
    set boxes {}
    foreach inst [$block getInsts] {
      if {[$inst isFixed]} {
        lappend boxes [$inst getBBox]
      }
    }
    foreach blockage [$block getBlockages] {
      lappend boxes [$blockage getBBox]
    }
    foreach box $boxes {
      set first [expr {int(floor(double([$box yMin] - $row_low) / $height))}]
      set last [expr {int(floor(double([$box yMax] - 1 - $row_low) / $height))}]
      for {set index $first} {$index <= $last} {incr index} {
        set y [expr {$row_low + $index * $height}]
        if {[dict exists $rows $y]} {
          dict lappend taken $y [list [$box xMin] [$box xMax]]
        }
      }
    }
    return [list $rows $taken $height]
  }

  # Find the free slot of a width nearest to the east end of a row, at most
  # depth from the core edge; returns its left x or -1
  proc east_slot {segments taken width edge depth} {
    set best -1
    foreach segment $segments {
      lassign $segment low high site
      set x [expr {min($high, $edge) - $width}]
      set x [expr {$low + (($x - $low) / $site) * $site}]
      while {$x >= $low && $x >= $edge - $depth} {
        set clash {}
        foreach interval $taken {
          lassign $interval taken_low taken_high
          if {$taken_low < $x + $width && $taken_high > $x} {
            set clash $taken_low
            break
          }
        }
        if {$clash eq {}} {
          if {$x > $best} {
            set best $x
          }
          break
        }
        set x [expr {$clash - $width}]
        set x [expr {$low + (int(floor(double($x - $low) / $site))) * $site}]
      }
    }
    return $best
  }

  proc run {} {
    set block [ord::get_db_block]
    set units [$block getDbUnitsPerMicron]
    set core [$block getCoreArea]
    set max_registers [expr {[info exists ::env(BOUNDARY_MAX_REGISTERS)] ? $::env(BOUNDARY_MAX_REGISTERS) : 2}]
    set depth [expr {round(30 * $units)}]
    set site [[[lindex [$block getRows] 0] getSite] getWidth]
    set gap [expr {int(ceil(0.5 * $units / $site)) * $site}]

    # Reserve the widest flop for every register, and a gap of whole sites
    set slot_width 0
    foreach lib [[ord::get_db] getLibs] {
      foreach master [$lib getMasters] {
        if {[regexp {^DFFHQN} [$master getName]]} {
          set slot_width [expr {max($slot_width, [$master getWidth])}]
        }
      }
    }

    lassign [free_rows $block] rows taken height
    set row_ys [lsort -integer [dict keys $rows]]
    set row_low [lindex $row_ys 0]

    # Order the ports along the edge
    set ports {}
    foreach port [$block getBTerms] {
      if {[$port getSigType] in {POWER GROUND CLOCK} || [$port getName] eq "i_clk"} {
        continue
      }
      set box [$port getBBox]
      lappend ports [list [expr {([$box yMin] + [$box yMax]) / 2}] [expr {([$box xMin] + [$box xMax]) / 2}] $port]
    }
    set ports [lsort -integer -index 0 $ports]

    set report [open $::env(REPORTS_DIR)/boundary_flops.rpt w]
    puts $report [format "%-24s %9s %7s %6s %6s  %s" port registers macros logic moved_um note]
    set placed [dict create]
    set moved 0
    set left 0
    set with_logic 0
    set distances {}
    foreach item $ports {
      lassign $item pin_y pin_x port
      lassign [port_cells $port] registers macros logic
      set name [$port getName]
      if {$logic > 0} {
        incr with_logic
      }
      if {[llength $registers] == 0 || [llength $registers] > $max_registers || $macros > 0} {
        incr left
        set note [expr {[llength $registers] == 0 && $macros == 0 ? "no register" : "left to the placer"}]
        puts $report [format "%-24s %9d %7d %6d %6s  %s" $name [llength $registers] $macros $logic - $note]
        continue
      }
      foreach inst $registers {
        if {[dict exists $placed [$inst getName]]} {
          continue
        }

        # Search the rows outward from the pin for the slot nearest to it
        set pin_row [expr {$row_low + (($pin_y - $row_low) / $height) * $height}]
        set best {}
        set best_cost {}
        for {set step 0} {$step < 400} {incr step} {
          foreach y [list [expr {$pin_row - $step * $height}] [expr {$pin_row + $step * $height}]] {
            if {![dict exists $rows $y]} {
              continue
            }
            set row_taken [expr {[dict exists $taken $y] ? [dict get $taken $y] : {}}]
            set x [east_slot [dict get $rows $y] $row_taken [expr {$slot_width + $gap}] $pin_x $depth]
            if {$x < 0} {
              continue
            }
            set cost [expr {abs($pin_x - $x) + abs($pin_y - $y)}]
            if {$best_cost eq {} || $cost < $best_cost} {
              set best [list $x $y]
              set best_cost $cost
            }
          }
          if {$best_cost ne {} && $step * $height > $best_cost} {
            break
          }
        }
        if {$best eq {}} {
          utl::error FLW 940 "boundary_flops: no free site within [expr {$depth / $units}] um of pin $name"
        }
        lassign $best x y
        dict lappend taken $y [list $x [expr {$x + $slot_width + $gap}]]

        # Place the register in the row's orientation, its slot east of the gap
        set orient [lindex [lindex [dict get $rows $y] 0] 3]
        set box [$inst getBBox]
        set old_x [expr {([$box xMin] + [$box xMax]) / 2}]
        set old_y [expr {([$box yMin] + [$box yMax]) / 2}]
        $inst setPlacementStatus PLACED
        $inst setOrient $orient
        $inst setLocation 0 0
        set box [$inst getBBox]
        $inst setLocation [expr {$x + $gap - [$box xMin]}] [expr {$y - [$box yMin]}]
        $inst setPlacementStatus FIRM
        dict set placed [$inst getName] 1
        set distance [expr {double(abs($old_x - $pin_x) + abs($old_y - $pin_y)) / $units}]
        lappend distances [expr {double($best_cost) / $units}]
        incr moved
        puts $report [format "%-24s %9d %7d %6d %6.0f  %s to %.1f um from its pin" $name [llength $registers] \
          $macros $logic $distance [$inst getName] [expr {double($best_cost) / $units}]]
      }
    }
    close $report
    set worst [expr {[llength $distances] > 0 ? [tcl::mathfunc::max {*}$distances] : 0}]
    puts [format "boundary_flops: %d registers placed at their pins, at most %.1f um away, %d ports left to the placer, %d ports with logic on the path (REPORTS_DIR/boundary_flops.rpt)" \
      $moved $worst $left $with_logic]
  }
}
boundary_flops::run
