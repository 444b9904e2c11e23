# Slack per clock and corner, cells, area and utilization in a fixed format

# Setup is taken at the slow corner and hold at the fast one, data paths only.
# Recovery and removal checks on the reset nets are left out here, because
# before placement those nets are unbuffered.
proc mrt_report_slack {{out stdout}} {
  set ::sta_recovery_removal_checks_enabled 0
  set clock_names {}
  foreach clock_object [all_clocks] {
    lappend clock_names [get_property $clock_object name]
  }
  foreach clock [lsort $clock_names] {
    foreach {check delay corner} {setup max WC hold min BC} {
      set paths [find_timing_paths -path_delay $delay -corner $corner \
        -to [get_clocks $clock] -group_path_count 1 -sort_by_slack]
      if { [llength $paths] == 0 } {
        puts $out "mrt $check $corner $clock none"
      } else {
        set slack [get_property [lindex $paths 0] slack]
        puts $out [format "mrt %s %s %s %.0f" $check $corner $clock $slack]
      }
    }
  }
  foreach {check delay corner} {setup max WC hold min BC} {
    puts $out [format "mrt %s_tns %s %.0f" $check $corner \
      [total_negative_slack -corner $corner -$delay]]
  }
  set ::sta_recovery_removal_checks_enabled 1
}

# Fillers, tap cells and end caps are not counted as cells
proc mrt_report_cells {{out stdout}} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set cells 0
  set macros 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP CORE_ANTENNACELL} } {
      continue
    }
    if { [$master isBlock] } {
      incr macros
    }
    incr cells
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  }
  set core [$block getCoreArea]
  set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
  puts $out [format "mrt cells %d" $cells]
  puts $out [format "mrt macros %d" $macros]
  puts $out [format "mrt area %.1f" $area]
  puts $out [format "mrt utilization %.1f" [expr { 100.0 * $area / $core_area }]]
}
