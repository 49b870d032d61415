# Failing paths of a finished layout, by start and end

# Writes REPORTS_DIR/STAGE_failing_paths.rpt with one line for each group of
# failing endpoints whose start and end differ only in bit indices, worst
# first, and the full report of the worst path of the first PATHS_DETAIL
# groups. PATHS_SLACK (0 by default) is the slack in ps below which a path is
# listed, PATHS_CORNERS (WC BC by default) the corners, and PATHS_STAGE
# (6_final by default) the stage whose database is timed.
source $::env(SCRIPTS_DIR)/load.tcl
set stem [expr {[info exists ::env(PATHS_STAGE)] ? $::env(PATHS_STAGE) : "6_final"}]
load_design $stem.odb [file tail [lindex [find_sdc_file $stem.odb] 1]]

# Time the routed wires, or before routing the placed ones
if {[file exists $::env(RESULTS_DIR)/$stem.spef]} {
  read_spef $::env(RESULTS_DIR)/$stem.spef
} else {
  puts "failing_paths: no $stem.spef, wires estimated from the placement"
  estimate_parasitics -placement
}

# Keep the clock ideal before the clock tree is built
if {[regexp {^[123]_} $stem]} {
  puts "failing_paths: $stem has no clock tree, so the clock is ideal"
} else {
  set_propagated_clock [all_clocks]
}

set slack_limit [expr {[info exists ::env(PATHS_SLACK)] ? $::env(PATHS_SLACK) : 0}]
set corners [expr {[info exists ::env(PATHS_CORNERS)] ? $::env(PATHS_CORNERS) : "WC BC"}]
set detail_count [expr {[info exists ::env(PATHS_DETAIL)] ? $::env(PATHS_DETAIL) : 12}]
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]

# Name a group by its pin or port with the bit indices left out
proc group_name {pin} {
  set name [get_full_name $pin]
  regsub -all {\\?\[[0-9]+\\?\]} $name {} name
  regsub -all {\$_[A-Z0-9_]+_} $name {} name
  return $name
}

# Find the location of a pin's instance or port, in um
proc pin_location {pin} {
  global block units
  set db_pin [sta::sta_to_db_pin $pin]
  if {$db_pin ne "NULL"} {
    set box [[$db_pin getInst] getBBox]
  } else {
    set db_port [sta::sta_to_db_port [get_ports [get_full_name $pin]]]
    set box [$db_port getBBox]
  }
  return [list [expr {([$box xMin] + [$box xMax]) / 2.0 / $units}] \
    [expr {([$box yMin] + [$box yMax]) / 2.0 / $units}]]
}

# Split a path's delay into logic, buffers and wire, and count its gates
proc path_shares {path_end} {
  set logic 0.0
  set buffers 0.0
  set wire 0.0
  set gates 0
  set buffer_count 0
  set previous {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {$previous ne {}} {
      set step [expr {$arrival - $previous}]
      if {[get_property $pin direction] eq "input"} {
        set wire [expr {$wire + $step}]
      } else {
        set cell [lindex [get_cells -quiet -of_objects $pin] 0]
        set master [expr {$cell ne {} ? [get_property $cell ref_name] : {}}]
        if {[regexp {^(BUF|HB|INV)} $master]} {
          set buffers [expr {$buffers + $step}]
          incr buffer_count
        } else {
          set logic [expr {$logic + $step}]
          incr gates
        }
      }
    }
    set previous $arrival
  }
  return [list $logic $buffers $wire $gates $buffer_count]
}

set report_file $::env(REPORTS_DIR)/${stem}_failing_paths.rpt
set report [open $report_file w]
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -path_delay $delay -corner $corner -slack_max $slack_limit \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    puts "failing_paths: $check at $corner, [llength $path_ends] endpoints"

    # Group the endpoints, keeping the worst path of each group
    set groups [dict create]
    foreach path_end $path_ends {
      set key [list [group_name [get_property $path_end startpoint]] [group_name [get_property $path_end endpoint]]]
      if {[dict exists $groups $key]} {
        dict set groups $key count [expr {[dict get $groups $key count] + 1}]
      } else {
        dict set groups $key [dict create count 1 worst $path_end]
      }
    }

    puts $report "$check at $corner: [llength $path_ends] endpoints in [dict size $groups] groups"
    puts $report [format "%9s %9s  %-23s %6s %7s %11s  %s -> %s" slack_ps endpoints \
      "logic/buffers/wire_ps" gates buffers distance start end]
    set order {}
    dict for {key group} $groups {
      lappend order [list [get_property [dict get $group worst] slack] $key]
    }
    set rank 0
    foreach item [lsort -real -index 0 $order] {
      set key [lindex $item 1]
      set group [dict get $groups $key]
      set path_end [dict get $group worst]
      lassign [path_shares $path_end] logic buffers wire gates buffer_count
      set start_pin [get_property $path_end startpoint]
      set end_pin [get_property $path_end endpoint]
      lassign [pin_location $start_pin] x0 y0
      lassign [pin_location $end_pin] x1 y1
      set distance [expr {abs($x1 - $x0) + abs($y1 - $y0)}]
      puts $report [format "%9.1f %9d  %7.0f/%7.0f/%7.0f %6d %7d %8.0f um  %s -> %s" \
        [lindex $item 0] [dict get $group count] $logic $buffers $wire $gates $buffer_count \
        $distance [lindex $key 0] [lindex $key 1]]
      incr rank
    }
    puts $report ""

    # Report the worst path of the first groups in full
    set rank 0
    foreach item [lsort -real -index 0 $order] {
      if {$rank >= $detail_count} {
        break
      }
      set path_end [dict get [dict get $groups [lindex $item 1]] worst]
      set start_pin [get_property $path_end startpoint]
      set end_pin [get_property $path_end endpoint]
      puts $report "== $check at $corner, group [expr {$rank + 1}]"
      close $report
      report_checks -path_delay $delay -corner $corner -from $start_pin -to $end_pin \
        -fields {fanout cap slew} -digits 1 >> $report_file
      set report [open $report_file a]
      incr rank
    }
  }
}
close $report
puts "failing_paths: done"
