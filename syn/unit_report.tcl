# Figures of a unit layout for scripts/pnr_table.py, taken at the end of
# global route and again after extraction on the routed units
source [file join [file dirname [info script]] slack.tcl]

# detailed routing leaves wires on the signal nets
set stage 5
foreach net [[ord::get_db_block] getNets] {
  if { ![$net isSpecial] && [$net getWire] != "NULL" } {
    set stage 6
    break
  }
}

set report [open $::env(REPORTS_DIR)/${stage}_mrt_unit.rpt w]
mrt_report_cells $report
mrt_report_slack $report
close $report

# worst paths for a look by hand
report_checks -path_delay max -corner WC -group_path_count 3 -format full -digits 0 \
  > $::env(REPORTS_DIR)/${stage}_mrt_paths.rpt
report_checks -path_delay min -corner BC -group_path_count 3 -format full -digits 0 \
  >> $::env(REPORTS_DIR)/${stage}_mrt_paths.rpt
