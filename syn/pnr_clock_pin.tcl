# =============================================================================
# pnr_clock_pin.tcl : clock input at the middle of the bottom edge
# =============================================================================

# Sourced at the end of the floorplan, before the pins are placed. The pin
# placer would put clk_i at a corner, so the tree must span the whole die
# from there. At the middle of an edge the longest branch is a quarter
# shorter, and the insertion delay and its spread between corners shrink
# with it. The bottom edge is clear of the RAM columns on the sides.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]

# on a track of M5, the vertical pin layer
set track_offset 0.012
set track_pitch  0.048
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set x [expr {$track_offset + $track_pitch * round(($middle - $track_offset) / $track_pitch)}]

place_pin -pin_name clk_i -layer M5 -location [list $x [expr {[$die yMin] / double($dbu)}]] \
  -force_to_die_boundary
