# Sign-off figures of a finished layout

set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Count cells and macros
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP CORE_SPACER}} {
    incr cells
  }
}
puts $signoff_file "cells $cells"
puts $signoff_file "macros $macros"
puts $signoff_file "design_area_um2 [sta::format_area [rsz::design_area] 1]"

# Count signal nets without wires
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_file "signal_nets $signal_nets"
puts $signoff_file "unrouted_nets $unrouted"

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    set failing [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]
    puts $signoff_file [format "%s_slack_ps %s %.1f" $check $corner $slack]
    puts $signoff_file [format "%s_failing_endpoints %s %d" $check $corner [llength $failing]]
  }
}
close $signoff_file

# List ports without minimum and maximum delays, and untimed endpoints
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  > $::env(REPORTS_DIR)/6_check_setup.rpt
