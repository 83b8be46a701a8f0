# =============================================================================
# report_case.tcl : timing sections of a small case for pnr_report.py
# =============================================================================

# REPORTS_DIR=DIR CORNERS="WC BC" sta -no_init -exit syn/report_case/report_case.tcl
# then python3 syn/pnr_report.py DIR. The case is timed unplaced with ideal
# clocks. It is not routed, so the script writes a routed_nets section that
# counts every net as routed and an empty router DRC report, and only the
# timing sections are measured.

set here [file dirname [file normalize [info script]]]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# -----------------------------------------------------------------------------
# Libraries at the two corners
# -----------------------------------------------------------------------------

define_corners WC BC
foreach {corner kit} {WC SS BC FF} {
  foreach group [list AO_RVT_${kit}_nldm_211120.lib.gz INVBUF_RVT_${kit}_nldm_220122.lib.gz \
                   OA_RVT_${kit}_nldm_211120.lib.gz SEQ_RVT_${kit}_nldm_220123.lib \
                   SIMPLE_RVT_${kit}_nldm_211120.lib.gz] {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$group
  }
}

# -----------------------------------------------------------------------------
# Netlist and constraints
# -----------------------------------------------------------------------------

read_verilog $here/report_case.v
link_design report_case

# register r2 to out_o through 80 buffers
for {set index 0} {$index < 80} {incr index} {
  set next [expr {$index + 1}]
  make_instance out_buf$index BUFx2_ASAP7_75t_R
  connect_pin chain$index out_buf$index/A
  if {$next < 80} {
    make_net chain$next
    connect_pin chain$next out_buf$index/Y
  } else {
    connect_pin out_o out_buf$index/Y
  }
}

read_sdc $here/../thc_top.sdc

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

set nets [llength [get_nets *]]
set channel [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $channel "section routed_nets"
puts $channel "signal_nets $nets"
puts $channel "routed_nets $nets"
puts $channel "end routed_nets"
close $channel
close [open $::env(REPORTS_DIR)/5_route_drc.rpt w]

source $here/../pnr_signoff_timing.tcl
