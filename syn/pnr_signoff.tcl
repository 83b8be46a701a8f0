# =============================================================================
# pnr_signoff.tcl : routed nets and slack at each corner
# =============================================================================

# Runs after the final report, on the extracted parasitics of the routed
# design, and writes one file for syn/pnr_report.py. The timing sections
# come from pnr_signoff_timing.tcl, which needs only the timer.

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report_file w]

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------

# A signal net with a driver and at least one load must carry a wire.
set signal_nets 0
set routed_nets 0
set unrouted    {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } else {
    lappend unrouted [$net getName]
  }
}

puts $channel "section routed_nets"
puts $channel "signal_nets $signal_nets"
puts $channel "routed_nets $routed_nets"
foreach name [lrange $unrouted 0 19] {
  puts $channel "unrouted $name"
}
puts $channel "end routed_nets"
close $channel

# -----------------------------------------------------------------------------
# Slack at each corner
# -----------------------------------------------------------------------------

source [file join [file dirname [info script]] pnr_signoff_timing.tcl]
