# Power grid of a layout with hard blocks

# Connect the supplies
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Build the cell grid with M7 straps on top
# The blocks expose their supply straps on M6 and keep M7 free around their
# own M7 wires, so the M7 straps of this grid run over them and drop vias
# onto those straps where M7 is free.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# Find the hard blocks, the macros with supply pins on M6
set block_masters {}
set ram_masters {}
foreach macro [find_macros] {
  set master [$macro getMaster]
  set on_m6 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "M6"} {
          set on_m6 1
        }
      }
    }
  }
  if {$on_m6} {
    dict set block_masters [$master getName] 1
  } else {
    dict set ram_masters [$master getName] 1
  }
}
puts "pdn_blocks: [dict size $block_masters] block masters, [dict size $ram_masters] RAM masters"

# Drop the M7 straps onto the blocks' M6 straps
if {[dict size $block_masters] > 0} {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro \
    -cells [dict keys $block_masters] -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
}

# Connect the RAM macros on M4 and M5
define_pdn_grid -name {rams} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {rams} -layers {M4 M5}
define_pdn_grid -name {rams_turned} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {rams_turned} -layers {M4 M5}
