# =============================================================================
# synth.tcl : slow-corner synthesis and timing report
# =============================================================================

# usage: gatesyn tools/synth.tcl TOP OUT_DIR SDC LIB_DIR LIST.f [LIST.f ..]
# Defines come from SYN_DEFINES and the macro shapes from ASAP7_MACROS in the
# environment, and parameters of the top (NAME=VALUE) from SYN_PARAMETERS.
# SYN_BLACKBOX names modules that stay black boxes. SYN_SLACK_GATE=0
# reports a negative slack without failing, for a netlist that layout repairs
# and judges.

lassign $argv top out_dir sdc_file lib_dir
set lists [lrange $argv 4 end]

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

set sources  {}
set incdirs  {}

proc expand_env {text} {
  return [regsub -all {\$\{?([A-Za-z_][A-Za-z0-9_]*)\}?} $text {$::env(\1)} ]
}

proc read_list {path} {
  global sources incdirs
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word [split [string trim $line]] {
      if {$word ne ""} {
        lappend words [subst -nocommands -nobackslashes [expand_env $word]]
      }
    }
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] { lappend incdirs $dir }
    } elseif {[regexp {^\+define\+(.*)$} $word -> names]} {
      foreach name [split [string trimright $names +] +] { lappend ::list_defines $name }
    } elseif {$word eq "-f" || $word eq "-F"} {
      incr index
      read_list [lindex $words $index]
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      error "unsupported option in $path: $word"
    } else {
      if {![file exists $word]} { error "missing source in $path: $word" }
      lappend sources $word
    }
  }
}

set list_defines {}
foreach list_file $lists { read_list $list_file }

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# Standard cells first because the first library sets the time unit (ps).
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs {}
foreach macro $::env(ASAP7_MACROS) {
  lappend macro_libs $lib_dir/$macro.lib
}
foreach lib [concat $cell_libs $macro_libs] {
  if {![file exists $lib]} { error "missing library $lib" }
}

read_liberty {*}$cell_libs
read_liberty {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set rtl_options [list -top $top]
foreach dir $incdirs { lappend rtl_options -include $dir }
set defines $list_defines
if {[info exists ::env(SYN_DEFINES)]} {
  lappend defines {*}$::env(SYN_DEFINES)
}
foreach name $defines { lappend rtl_options -define $name }

# A unit laid out with other than its default parameters
if {[info exists ::env(SYN_PARAMETERS)]} {
  foreach setting $::env(SYN_PARAMETERS) { lappend rtl_options -parameter $setting }
}

# Units that are laid out on their own stay black boxes, one for each set of
# parameters, so that the netlist instantiates each unit by its own name.
if {[info exists ::env(SYN_BLACKBOX)] && $::env(SYN_BLACKBOX) ne ""} {
  foreach module $::env(SYN_BLACKBOX) { lappend rtl_options -blackbox $module }
  lappend rtl_options -boxes_by_parameters
}

# Registers keep their polarity so that the equivalence check can pair them.
set_design_rules -same_polarity
set_reset_inputs rst_ni
read_rtl {*}$rtl_options {*}$sources
read_sdc $sdc_file

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------

set_thread_count [expr {[info exists ::env(SYN_THREADS)] ? $::env(SYN_THREADS) : 2}]

# Nets into four or more register and macro data pins get their buffers here
# rather than in layout, so the ideal-clock timing sees them. The aim of nine
# tenths of the period leaves room for the wider nets that layout buffers,
# which the ideal-clock check times unbuffered.
set_layout_estimate -figures {pin_trees 4 aim 0.90}
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

report_results                           > $out_dir/results.rpt
report_estimate                          > $out_dir/estimate.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_checks -path_count 10             > $out_dir/timing.rpt
report_cell_usage                        > $out_dir/cells.rpt
report_checks -slack_max 0 -path_count 1000000 -format end > $out_dir/violations.rpt

# Gate on the lower of the ideal-clock slack and the layout estimate.
set ideal_slack [worst_slack -max]
set channel [open $out_dir/estimate.rpt r]
set estimate_text [read $channel]
close $channel
if {![regexp {slack (-?[0-9.]+)} $estimate_text -> estimate_slack]} {
  error "no slack found in $out_dir/estimate.rpt"
}
set period [get_property [get_clocks clk] period]
set channel [open $out_dir/violations.rpt r]
set violations [regexp -all -line {^Endpoint } [read $channel]]
close $channel
puts [format "period %.1f ps, worst setup slack %.1f ps (ideal clock), %.1f ps (layout estimate)" \
  $period $ideal_slack $estimate_slack]
puts "endpoints with negative slack (ideal clock): $violations"
set slack_gate [expr {[info exists ::env(SYN_SLACK_GATE)] ? $::env(SYN_SLACK_GATE) : 1}]
if {$ideal_slack < 0 || $estimate_slack < 0} {
  puts "setup slack is negative"
  if {$slack_gate} {
    exit 1
  }
}
