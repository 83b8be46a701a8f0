# =============================================================================
# pnr_top_floorplan.tcl : top die sized around its unit blocks
# =============================================================================

set script_dir [file dirname [info script]]
source [file join $script_dir pnr_reset_pins.tcl]
source [file join $script_dir pnr_blocks.tcl]
