# Setup slack at the slow corner after floorplan, data paths apart from resets
# The reset nets are unbuffered until placement, so their recovery checks
# are reported on their own.
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/2_1_floorplan.odb
read_sdc $::env(RESULTS_DIR)/2_1_floorplan.sdc

set sta_recovery_removal_checks_enabled 0
foreach clock {clk a_rx_clk b_rx_clk} {
  puts "data paths of $clock"
  report_checks -path_delay max -group_path_count 1 -from [get_clocks $clock] -format full -digits 0
}
puts "worst setup slack of data paths"
report_worst_slack -max -digits 0

set sta_recovery_removal_checks_enabled 1
puts "worst setup slack with reset recovery"
report_worst_slack -max -digits 0
