# Hold repair on the routed wires

# Repair hold on extracted wires after detailed routing and route the touched
# nets again. A hard block's timing model asks for up to about 450 ps of hold
# at its inputs at BC, and the repairs on estimated wires before routing can
# leave some of those ends a few ps short, also with a larger margin. Setup is
# repaired only where the clock misses by less than a tenth of its period.
# The route step does not keep the flow's hold margin, so pnr.sh passes it
puts "pnr_routed_hold: repair on routed wires, hold margin $::env(PNR_HOLD_MARGIN) ps"
repair_routed_timing -hold_margin $::env(PNR_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] -repair_args -within_reach
