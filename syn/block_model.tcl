# Timing model of a finished block at one corner

# The two corners' models take about eight minutes each on the slice, so the
# layout driver writes them in two runs at once. MODEL_CORNER names the corner,
# and the run with MODEL_LEF set also writes the block's abstract. MODEL_STAGE
# (6_final by default) names the stage whose database is modelled, and
# MODEL_DIR (RESULTS_DIR by default) the folder of the model and abstract.
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(MODEL_STAGE)] && $::env(MODEL_STAGE) ne "" ? $::env(MODEL_STAGE) : "6_final"}]
set model_dir [expr {[info exists ::env(MODEL_DIR)] && $::env(MODEL_DIR) ne "" ? $::env(MODEL_DIR) : $::env(RESULTS_DIR)}]
load_design $stage.odb [file tail [lindex [find_sdc_file $stage.odb] 1]]

# Time the routed wires with the propagated clock. A stage before routing is
# timed with wires estimated from the placement.
if {[file exists $::env(RESULTS_DIR)/$stage.spef]} {
  read_spef $::env(RESULTS_DIR)/$stage.spef
} elseif {$stage eq "6_final"} {
  utl::error FLW 920 "block_model: no 6_final.spef in $::env(RESULTS_DIR)"
} else {
  puts "block_model: $stage has no routed wires, so they are estimated from the placement"
  estimate_parasitics -placement
}
set_propagated_clock [all_clocks]

# Leave the source latency out, because the model holds the block's own clock latency
set_clock_latency -source 0 [all_clocks]

# Write the model, then the abstract
set corner $::env(MODEL_CORNER)
set model $model_dir/$::env(DESIGN_NAME)_$corner.lib
puts "block_model: writing $model"
write_timing_model -scene $corner $model
if {[info exists ::env(MODEL_LEF)] && $::env(MODEL_LEF) ne ""} {
  set lef $model_dir/$::env(DESIGN_NAME).lef
  puts "block_model: writing $lef"
  write_abstract_lef -bloat_occupied_layers $lef
}
puts "block_model: done"
