# =============================================================================
# pnr_macros.tcl : RAM macros in columns along the side edges
# =============================================================================

# Sourced by the macro placement step before the automatic placer, which then
# finds every macro fixed. The platform's RAMs have all their pins on the left
# edge (M4), so macros on the left side are mirrored to face the core, and
# each column is kept clear of the next by a channel for those pins' wires.

set column_channel 16.0

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# -----------------------------------------------------------------------------
# Macros, largest shape first
# -----------------------------------------------------------------------------

set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "BLOCK"} {
    continue
  }
  set width  [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  lappend macros [list [$master getName] [$inst getName] $width $height]
}
set macros [lsort -index 1 $macros]
set macros [lsort -index 0 $macros]
set macros [lsort -real -decreasing -index 3 $macros]

# -----------------------------------------------------------------------------
# Columns, filled from the bottom, the lighter side first
# -----------------------------------------------------------------------------

# Each side keeps its column's outer edge, widest macro and next free height.
set side_edge(left)    [expr {$core_lx + $halo_x}]
set side_edge(right)   [expr {$core_ux - $halo_x}]
set side_width(left)   0.0
set side_width(right)  0.0
set side_height(left)  [expr {$core_ly + $halo_y}]
set side_height(right) [expr {$core_ly + $halo_y}]
set side_area(left)    0.0
set side_area(right)   0.0

foreach macro $macros {
  lassign $macro master name width height
  set side [expr {$side_area(left) <= $side_area(right) ? "left" : "right"}]

  if {$side_height($side) + $height + $halo_y > $core_uy} {
    set step [expr {$side_width($side) + 2 * $halo_x + $column_channel}]
    if {$side eq "left"} {
      set side_edge(left) [expr {$side_edge(left) + $step}]
    } else {
      set side_edge(right) [expr {$side_edge(right) - $step}]
    }
    set side_width($side)  0.0
    set side_height($side) [expr {$core_ly + $halo_y}]
  }
  if {$side_edge(right) - $side_edge(left) < 4 * $column_channel} {
    error "macro columns meet in the middle of the core, widen the core"
  }

  if {$side eq "left"} {
    set x      $side_edge(left)
    set orient MY
  } else {
    set x      [expr {$side_edge(right) - $width}]
    set orient R0
  }
  place_macro -macro_name $name -location [list $x $side_height($side)] \
    -orientation $orient
  [$block findInst $name] setPlacementStatus FIRM

  set side_height($side) [expr {$side_height($side) + $height + 2 * $halo_y}]
  set side_width($side)  [expr {max($side_width($side), $width)}]
  set side_area($side)   [expr {$side_area($side) + $width * $height}]
}

puts "placed [llength $macros] macros, columns end at x $side_edge(left) and $side_edge(right) um"
