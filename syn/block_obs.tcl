# Detailed abstract of a finished block

# Read the routed block and write its obstructions shape by shape
read_db $::env(BLOCK_ODB)
puts "block_obs: writing $::env(BLOCK_LEF)"
write_abstract_lef -bloat_factor 0 $::env(BLOCK_LEF).part

# Rename it only when complete, so that a stopped run leaves no abstract
file rename -force $::env(BLOCK_LEF).part $::env(BLOCK_LEF)
puts "block_obs: done"
