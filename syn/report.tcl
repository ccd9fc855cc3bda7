# Post-synthesis timing of one unit, the worst of the WC and BC corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset net has no buffer tree before placement, so its one huge fanout
# would hide the data paths. The units are signed off against the reset
# budget of constraint.sdc in their layouts, which time reset after CTS.
set reset_ports [get_ports -quiet reset]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

set report_file $::env(SEC_REPORT_DIR)/timing.rpt
report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} \
  -digits 1 > $report_file
report_checks -path_delay max -digits 1

# Summary for synth.sh
# With no constrained path the worst slack is INF, which prints as a long
# number, so a worst slack of a clock period or more fails the run.
set period 0
foreach clock [all_clocks] {
  set period [expr { max($period, [get_property $clock period]) }]
}
set setup_slack [sta::worst_slack -max]
if { !($setup_slack < $period) } {
  error "timing: worst setup slack $setup_slack, no constrained path"
}

set summary [open $::env(SEC_REPORT_DIR)/summary.txt w]
puts $summary "worst_setup_slack_ps [format %.1f $setup_slack]"
puts $summary "cell_count [llength [get_cells *]]"
puts $summary "cell_area_um2 [sta::format_area [rsz::design_area] 1]"
close $summary
