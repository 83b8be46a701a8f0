# =============================================================================
# pnr_top_pdn.tcl : top power grid in the channels and over the blocks
# =============================================================================

# The units bring their supplies up as M6 straps over the whole block. The
# top's own grid (rails on M1 and M2, straps on M5 and M6) stays in the
# channels, and M7 straps run across the die, so that each M7 strap over a
# block lands on the block's M6 straps.

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# -----------------------------------------------------------------------------
# Grid of the standard cells
# -----------------------------------------------------------------------------

define_pdn_grid -name {top} -voltage_domains {CORE}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12}  -spacing {0.072} -pitch {5.4}  -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4}  -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {1.000}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# -----------------------------------------------------------------------------
# Blocks
# -----------------------------------------------------------------------------

set block_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "BLOCK"} {
    dict set block_masters [$master getName] 1
  }
}

define_pdn_grid -macro -cells [dict keys $block_masters] -name {blocks} \
  -voltage_domains {CORE} -halo {2.0 2.0 2.0 2.0}
add_pdn_stripe -grid {blocks} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
  -offset {1.000}
add_pdn_connect -grid {blocks} -layers {M6 M7}
