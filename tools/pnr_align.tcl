# =============================================================================
# pnr_align.tcl : port clock follows the clock tree
# =============================================================================

# Sourced by the flow after it reads the netlist. The setting is kept in the
# database, so every later step times the ports against clk_io with the
# insertion delay of the tree.
align_virtual_clocks -follow clk_io
