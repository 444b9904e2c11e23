# Timing of a routed unit again with the present constraints, outside make pnr
#
# Run by hand in a unit's work folder after a change of syn/constraints.sdc
# that leaves the unit's RTL alone:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk \
#     WORK_HOME=build/pnr/UNIT DESIGN_NAME=UNIT run RUN_SCRIPT=syn/retime_routed.tcl
# It reads the routed database and extracted parasitics of the unit and
# writes 6_mrt_unit.rpt and 6_mrt_paths.rpt again, which scripts/pnr_table.py
# then reads as usual.
source [file join [file dirname [info script]] slack.tcl]

mrt_read_corners
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
foreach corner {WC BC} {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

source [file join [file dirname [info script]] unit_report.tcl]
