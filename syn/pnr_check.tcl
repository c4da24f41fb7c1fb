# Final checks of one routed unit, written to pnr_check.txt in its reports.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set lines [list "unit $::env(FLOW_VARIANT) ($::env(DESIGN_NAME))"]
set failures {}

# ROUTING
set block [ord::get_db_block]
set nets 0
set open {}
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend open [$net getName]
  }
}
lappend lines "signal nets      $nets, unrouted [llength $open]"
if {$nets == 0 || [llength $open] > 0} {
  lappend failures "unrouted nets: [lrange $open 0 9]"
}

# The router writes one entry per violation left after its last round.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  lappend lines "router DRC       no report"
  lappend failures "no router DRC report"
} else {
  set stream [open $drc_file]
  set violations [regexp -all -line {^violation type:} [read $stream]]
  close $stream
  lappend lines "router DRC       $violations violations"
  if {$violations > 0} {
    lappend failures "$violations router DRC violations"
  }
}

# TIMING
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  lappend lines [format "%-16s setup %.1f ps, hold %.1f ps" "corner $corner" $setup $hold]
  if {$setup < 0} {
    lappend failures "negative setup slack at $corner"
  }
  if {$hold < 0} {
    lappend failures "negative hold slack at $corner"
  }
}
lappend lines "instances        [llength [$block getInsts]] (with fill and tap cells)"

if {[llength $failures] == 0} {
  lappend lines "result           pass"
} else {
  lappend lines "result           FAIL: [join $failures {; }]"
}
set report [open $::env(REPORTS_DIR)/pnr_check.txt w]
puts $report [join $lines "\n"]
close $report
puts [join $lines "\n"]
if {[llength $failures] > 0} {
  exit 1
}
