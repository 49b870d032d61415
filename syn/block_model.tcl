# Timing model of a finished block at one corner

# The two corners' models take about eight minutes each on the slice, so the
# layout driver writes them in two runs at once. MODEL_CORNER names the corner,
# and the run with MODEL_LEF set also writes the block's abstract.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time the routed wires with the propagated clock
if {![file exists $::env(RESULTS_DIR)/6_final.spef]} {
  utl::error FLW 920 "block_model: no 6_final.spef in $::env(RESULTS_DIR)"
}
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Leave the source latency out, because the model holds the block's own clock latency
set_clock_latency -source 0 [all_clocks]

# Write the model, then the abstract
set corner $::env(MODEL_CORNER)
set model $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$corner.lib
puts "block_model: writing $model"
write_timing_model -scene $corner $model
if {[info exists ::env(MODEL_LEF)] && $::env(MODEL_LEF) ne ""} {
  set lef $::env(RESULTS_DIR)/$::env(DESIGN_NAME).lef
  puts "block_model: writing $lef"
  write_abstract_lef -bloat_occupied_layers $lef
}
puts "block_model: done"
