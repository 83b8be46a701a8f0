# =============================================================================
# pnr_blocks.tcl : unit blocks of the top in rows with channels
# =============================================================================

# Sourced twice. Before the floorplan it sizes the die around the blocks, and
# as the macro placement step it fixes them there. Blocks go in rows, tallest
# first, with a channel around each one for the wires between units, the top
# logic and the power grid. The unit abstracts block every routing layer
# they use over their whole area, so all other signal wires run in channels.

set block_channel 24.0
set block_row_grid 1.08

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Rows of blocks
# -----------------------------------------------------------------------------

proc snap_up {value grid} {
  return [expr {ceil($value / $grid - 1e-9) * $grid}]
}

set blocks {}
set block_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "BLOCK"} {
    continue
  }
  set width  [snap_up [expr {[$master getWidth] / double($dbu)}] $block_row_grid]
  set height [snap_up [expr {[$master getHeight] / double($dbu)}] $block_row_grid]
  lappend blocks [list [$inst getName] $width $height]
  set block_area [expr {$block_area + ($width + $block_channel) * ($height + $block_channel)}]
}
if {[llength $blocks] == 0} {
  error "no blocks in the design"
}
set blocks [lsort -index 0 $blocks]
set blocks [lsort -real -decreasing -index 2 $blocks]

# A row is filled up to the width of a square that holds every block with
# its channel, or the widest block.
set row_limit [expr {sqrt($block_area)}]
foreach entry $blocks {
  set row_limit [expr {max($row_limit, [lindex $entry 1] + $block_channel)}]
}

set rows {}
set row {}
set row_width 0.0
foreach entry $blocks {
  set width [expr {[lindex $entry 1] + $block_channel}]
  if {[llength $row] > 0 && $row_width + $width > $row_limit} {
    lappend rows $row
    set row {}
    set row_width 0.0
  }
  lappend row $entry
  set row_width [expr {$row_width + $width}]
}
lappend rows $row

# Each block's lower left corner inside the core, from the bottom row up.
set positions {}
set core_width  0.0
set y $block_channel
foreach row $rows {
  set x $block_channel
  set row_height 0.0
  foreach entry $row {
    lassign $entry name width height
    lappend positions [list $name $x $y]
    set x [expr {$x + $width + $block_channel}]
    set row_height [expr {max($row_height, $height)}]
  }
  set core_width [expr {max($core_width, $x)}]
  set y [expr {$y + $row_height + $block_channel}]
}
set core_height $y

# -----------------------------------------------------------------------------
# Die before the floorplan, blocks after it
# -----------------------------------------------------------------------------

if {[llength [$block getRows]] == 0} {
  set margin $::env(CORE_MARGIN)
  set core_width  [snap_up $core_width $block_row_grid]
  set core_height [snap_up $core_height $block_row_grid]
  set die_width   [expr {$core_width + 2 * $margin}]
  set die_height  [expr {$core_height + 2 * $margin}]
  set ::env(DIE_AREA)  [list 0 0 $die_width $die_height]
  set ::env(CORE_AREA) [list $margin $margin [expr {$margin + $core_width}] \
    [expr {$margin + $core_height}]]
  unset -nocomplain ::env(CORE_UTILIZATION)
  puts [format "die %.2f x %.2f um for %d blocks in %d rows" $die_width $die_height \
    [llength $blocks] [llength $rows]]
} else {
  set core    [$block getCoreArea]
  set core_lx [expr {[$core xMin] / double($dbu)}]
  set core_ly [expr {[$core yMin] / double($dbu)}]
  foreach entry $positions {
    lassign $entry name x y
    place_macro -macro_name $name -location [list [expr {$core_lx + $x}] \
      [expr {$core_ly + $y}]] -orientation R0
    [$block findInst $name] setPlacementStatus FIRM
    puts [format "block %-24s at %8.2f %8.2f um" $name [expr {$core_lx + $x}] \
      [expr {$core_ly + $y}]]
  }
}
