# Synthesis of one top at the ASAP7 slow corner
# Usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUTPUT_DIR THREADS

lassign $argv top file_list sdc out threads
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells first, since the first library sets the time unit
foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}

# Read the macros that the RAM wrappers instantiate
foreach macro {fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256
               fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46} {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the sources of the file list
set list_file [open $file_list]
set sources [regsub -all -line {^\s*(#|//).*$} [read $list_file] {}]
close $list_file
read_rtl -top $top {*}$sources

# Build the buffer trees of wide nets into the netlist, so that its own timing
# is close to the layout's
set_thread_count $threads
set_design_rules -same_polarity
set_layout_estimate -figures {pin_trees 4 hand_over 0}
read_sdc $sdc

# Hold every net to the cells' own slew limit, as the layout's repair does. Only a limit
# on the design steers the buffering, and the libraries' limit alone is not kept.
set_max_transition 320 [current_design]
synthesize

# Write the netlist and the full reports
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 200000 -slack_max 0 -format end > $out/failing_endpoints.txt
report_checks -path_count 10000 -format end > $out/worst_endpoints.txt

# Name the unit of a pin: the instance under the top, and for slices and
# ingress ports the instance below that
proc unit_of {pin} {
  if {[regexp {^g_(slice|port)\[\d+\]\.u_\w+\.(u_\w+)[./]} $pin -> kind sub]} {
    return $kind.$sub
  }
  if {[regexp {^g_(slice|port)\[} $pin -> kind] || [regexp {^u_(\w+)[./]} $pin -> kind]} {
    return $kind
  }
  return [expr {[string first / $pin] < 0 ? "ports" : "top"}]
}

# Read a list of endpoints as {end slack start}
proc read_endpoints {name} {
  set file [open $name]
  set ends {}
  foreach line [split [read $file] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
      lappend ends [list $end $slack $start]
    }
  }
  close $file
  return $ends
}

# Sum the failing endpoints by unit
set ends [read_endpoints $out/failing_endpoints.txt]
foreach item $ends {
  lassign $item end slack
  set unit [unit_of $end]
  if {![info exists worst($unit)]} {
    lassign [list $slack $end 0 0.0] worst($unit) worst_end($unit) count($unit) tns($unit)
  }
  incr count($unit)
  set tns($unit) [expr {$tns($unit) + $slack}]
}

# Group the 20 worst paths by unit, one per register word
set keys {}
set key_units {}
foreach item [read_endpoints $out/worst_endpoints.txt] {
  lassign $item end slack start
  regsub -all {\[\d+\]} "$start -> $end" {[*]} key
  if {[info exists bits($key)]} {
    incr bits($key)
  } elseif {[llength $keys] < 20} {
    set unit [unit_of $end]
    if {$unit ni $key_units} {
      lappend key_units $unit
    }
    lappend keys $key
    lappend unit_keys($unit) $key
    lassign [list 1 $slack $end] bits($key) key_slack($key) key_end($key)
  }
}

# Count the macros apart from the standard cells
set macros [get_cells -quiet -filter "is_macro==true" *]
set macro_area 0.0
foreach macro $macros {
  set macro_area [expr {$macro_area + [get_property $macro area]}]
}
set file [open $out/results.txt]
set results [read $file]
close $file
regexp {\ncells (\d+)} $results -> cells
regexp {\narea (\S+)} $results -> area

# Write the summary
set summary [open $out/summary.txt w]
puts $summary [format "Top %s, clock period %s ps, ASAP7 RVT slow corner" $top \
  [get_property [lindex [all_clocks] 0] period]]
puts $summary [format "Cells %d, area %.0f um2: %d macros of %.0f um2, %d standard cells of %.0f um2" \
  $cells $area [llength $macros] $macro_area [expr {$cells - [llength $macros]}] \
  [expr {$area - $macro_area}]]
puts $summary "Netlist timing with an ideal clock and wires estimated by fan-out:"
puts $summary [format "Worst setup slack %.1f ps, total negative slack %.1f ps, %d failing endpoints\n" \
  [worst_slack] [total_negative_slack] [llength $ends]]
if {$ends eq {}} {
  puts $summary "Every endpoint meets the clock."
} else {
  puts $summary [format "%-26s %12s %14s %10s" unit "worst (ps)" "TNS (ps)" endpoints]
}
foreach item [lsort -real -index 0 [lmap unit [array names worst] {list $worst($unit) $unit}]] {
  set unit [lindex $item 1]
  puts $summary [format "%-26s %12.1f %14.1f %10d" $unit $worst($unit) $tns($unit) $count($unit)]
}
puts $summary "\n20 worst paths by unit, one per register word (slack in ps, bits among the 10000 worst):"
foreach unit $key_units {
  puts $summary "  $unit"
  foreach key $unit_keys($unit) {
    puts $summary [format "    %9.1f %5d  %s" $key_slack($key) $bits($key) $key]
  }
}
close $summary

# Report in full the 20 worst paths and the worst path of every failing unit
proc report_to {end file} {
  if {[string first / $end] < 0} {
    report_checks -to [get_ports $end] >> $file
  } else {
    report_checks -to [get_pins $end] >> $file
  }
}
foreach name {worst_paths unit_paths} {
  close [open $out/$name.txt w]
}
foreach key $keys {
  report_to $key_end($key) $out/worst_paths.txt
}
foreach unit [lsort [array names worst]] {
  report_to $worst_end($unit) $out/unit_paths.txt
}
