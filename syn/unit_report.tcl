# Figures of a unit layout for scripts/pnr_table.py, taken after clock tree,
# at the end of global route and again after extraction on the routed units
source [file join [file dirname [info script]] slack.tcl]

# 4 after clock tree, 5 after global route, 6 once detailed routing has left
# wires on the signal nets
set stage 4
if { [grt::have_routes] } {
  set stage 5
}
foreach net [[ord::get_db_block] getNets] {
  if { ![$net isSpecial] && [$net getWire] != "NULL" } {
    set stage 6
    break
  }
}

# From the clock tree on the clocks are propagated and the reset nets are
# buffered, so recovery and removal are part of every figure here.
set sta_recovery_removal_checks_enabled 1

set report [open $::env(REPORTS_DIR)/${stage}_mrt_unit.rpt w]
mrt_report_cells $report
mrt_report_slack $report
close $report

# worst paths for a look by hand
report_checks -path_delay max -corner WC -group_path_count 3 -format full -digits 0 \
  > $::env(REPORTS_DIR)/${stage}_mrt_paths.rpt
report_checks -path_delay min -corner BC -group_path_count 3 -format full -digits 0 \
  >> $::env(REPORTS_DIR)/${stage}_mrt_paths.rpt
