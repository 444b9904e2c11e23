# Slack and reset domain crossings of mrt_top after floorplan, setup at the
# slow corner and hold at the fast one, with ideal clocks and no wire parasitics
source [file join [file dirname [info script]] slack.tcl]
source [file join [file dirname [info script]] reset_crossings.tcl]

mrt_read_corners
read_db $::env(RESULTS_DIR)/2_1_floorplan.odb
read_sdc $::env(RESULTS_DIR)/2_1_floorplan.sdc

# The reset nets are unbuffered until placement, so recovery and removal are
# left out of every figure here and timed in the unit layouts.
set sta_recovery_removal_checks_enabled 0

# worst path of each clock
set clock_names {}
foreach clock_object [all_clocks] {
  lappend clock_names [get_property $clock_object name]
}
foreach clock [lsort $clock_names] {
  puts "data paths to $clock"
  report_checks -path_delay max -corner WC -to [get_clocks $clock] -format full -digits 0
  report_checks -path_delay min -corner BC -to [get_clocks $clock] -format full -digits 0
}

set report [open $::env(REPORTS_DIR)/2_mrt_slack.rpt w]
mrt_report_slack $report
mrt_report_reset_crossings $report
close $report
