# =============================================================================
# pnr_reset_pins.tcl : reset pins untimed before placement
# =============================================================================

# The reset synchronizer drives every register's clear or preset through one
# net that has no buffers until placement repairs it. Its recovery and
# removal checks are left out until then, so that the early repairs work on
# data paths. pnr_reset_pins_on.tcl takes the exception back before the
# clock tree.
set_false_path -to [all_registers -async_pins]
