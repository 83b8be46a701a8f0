# =============================================================================
# pnr_reset_pins_on.tcl : reset pins timed from the clock tree on
# =============================================================================

unset_path_exceptions -to [all_registers -async_pins]
