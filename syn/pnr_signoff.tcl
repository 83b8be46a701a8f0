# =============================================================================
# pnr_signoff.tcl : routed nets and slack at each corner
# =============================================================================

# Runs after the final report, on the extracted parasitics of the routed
# design, and writes one file for syn/pnr_report.py.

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
# Worst path at each corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report_file a]
    puts $channel "section ${check}_$corner"
    close $channel
    sta::redirect_file_append_begin $report_file
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -fields {fanout} -digits 1
    sta::redirect_file_end
    set channel [open $report_file a]
    puts $channel "end ${check}_$corner"
    close $channel
  }
}
