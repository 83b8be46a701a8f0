# =============================================================================
# pnr_signoff_timing.tcl : worst slack of every path group at each corner
# =============================================================================

# Appends one section per check and corner to $::env(REPORTS_DIR)/6_signoff.rpt.
# Each holds the worst slack of every path group (asynchronous, clk, clk_io
# and any other), then the worst path of each group, which
# syn/pnr_report.py checks against the table.

set report_file $::env(REPORTS_DIR)/6_signoff.rpt

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report_file a]
    puts $channel "section ${check}_$corner"
    close $channel

    sta::redirect_file_append_begin $report_file
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format slack_only -digits 1
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -fields {fanout} -digits 1
    sta::redirect_file_end

    set channel [open $report_file a]
    puts $channel "end ${check}_$corner"
    close $channel
  }
}
