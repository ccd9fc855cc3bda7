# Routed timing per corner and unrouted nets of one unit, for pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics as in the flow's final report
set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "signoff: $spef not found"
}
read_spef $spef

# With no constrained path the worst slack is INF, which prints as a long
# number, so a worst slack of a clock period or more fails the run.
set period 0
foreach clock [all_clocks] {
  set period [expr { max($period, [get_property $clock period]) }]
}
proc constrained_slack { min_max corner period } {
  set slack [sta::worst_slack $min_max -corner $corner]
  if { !($slack < $period) } {
    error "signoff: worst $min_max slack $slack at $corner, no constrained path"
  }
  return [format %.1f $slack]
}

set summary [open $::env(REPORTS_DIR)/sec_signoff.txt w]
foreach corner $::env(CORNERS) {
  puts $summary "setup_slack_ps $corner [constrained_slack -max $corner $period]"
  puts $summary "hold_slack_ps $corner [constrained_slack -min $corner $period]"
}

# Nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"
close $summary

# Worst paths of each corner, for the reader
set paths $::env(REPORTS_DIR)/sec_signoff_paths.rpt
set file [open $paths w]
close $file
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -digits 1 >> $paths
  report_checks -path_delay min -corner $corner -digits 1 >> $paths
}
