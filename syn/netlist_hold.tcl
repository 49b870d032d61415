# Hold timing of a synthesized netlist at the fast corner

set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
set out $::env(HOLD_OUTPUT_DIR)

# Read the fast-corner cells and the macros
foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_FF_nldm_*.lib*] {
    read_liberty $lib
  }
}
foreach macro {fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256
               fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46} {
  read_liberty $lib_dir/$macro.lib
}

# Link the netlist and time it with an ideal clock
read_verilog $::env(HOLD_NETLIST)
link_design $::env(HOLD_TOP)
read_sdc $::env(HOLD_SDC)

# Write the worst hold slack, the failing endpoints and the worst paths
set failing [find_timing_paths -path_delay min -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1]
set summary [open $out/hold_summary.txt w]
puts $summary [format "Worst hold slack %.1f ps, %d failing hold endpoints (fast corner, ideal clock)" \
  [worst_slack -min] [llength $failing]]
close $summary
report_checks -path_delay min -slack_max 0 -group_path_count 100000 -endpoint_path_count 1 \
  -format end > $out/hold_failing_endpoints.txt
report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 > $out/hold_paths.txt
