# Slack per clock and corner, cells, area and utilization in a fixed format

# both corners for a script run outside the flow steps
proc mrt_read_corners {} {
  define_corners WC BC
  foreach corner {WC BC} {
    foreach lib $::env(${corner}_LIB_FILES) {
      read_liberty -corner $corner $lib
    }
  }
}

# Setup is taken at the slow corner and hold at the fast one. Recovery and
# removal count as setup and hold, and get lines of their own, whenever the
# caller has sta_recovery_removal_checks_enabled set.
proc mrt_report_slack {{out stdout}} {
  set clock_names {}
  foreach clock_object [all_clocks] {
    lappend clock_names [get_property $clock_object name]
  }
  foreach clock [lsort $clock_names] {
    foreach {check delay corner} {setup max WC hold min BC} {
      set paths [find_timing_paths -path_delay $delay -corner $corner \
        -to [get_clocks $clock] -group_path_count 1 -sort_by_slack]
      mrt_report_worst $out "$check $corner $clock" $paths
    }
  }
  foreach {check delay corner} {setup max WC hold min BC} {
    puts $out [format "mrt %s_tns %s %.0f" $check $corner \
      [total_negative_slack -corner $corner -$delay]]
  }
  if { $::sta_recovery_removal_checks_enabled } {
    set reset_pins [all_registers -async_pins]
    foreach {check delay corner} {recovery max WC removal min BC} {
      set paths [find_timing_paths -path_delay $delay -corner $corner \
        -to $reset_pins -group_path_count 1 -sort_by_slack]
      mrt_report_worst $out "$check $corner" $paths
    }
  }
}

proc mrt_report_worst {out label paths} {
  if { [llength $paths] == 0 } {
    puts $out "mrt $label none"
  } else {
    puts $out [format "mrt %s %.0f" $label [get_property [lindex $paths 0] slack]]
  }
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
