# Reset domain crossings of a synthesized design, for scripts/synth_table.py

# The asynchronous reset or set pin of a flop on clk may be reached only from
# the rst_n port and from flops on clk. That of a flop on a receive clock may
# be reached from the reset port of its own receive clock (a_rx_rst_n for
# a_rx_clk, rx_rst_n for rx_clk in a unit), from rst_n, from the core reset
# synchronizer u_core_rst and from flops on its own clock. Tie cells and
# unconnected pins are constants and pass. A flop on no clock or on two fails.
proc mrt_report_reset_crossings {{out stdout} {listed 10}} {
  set flop_clock [dict create]
  foreach clock [all_clocks] {
    foreach cell [all_registers -clock $clock -cells] {
      dict lappend flop_clock [get_full_name $cell] [get_property $clock name]
    }
  }

  set sources_of_net [dict create]
  set violations [dict create]
  foreach pin [all_registers -async_pins] {
    set flop [get_full_name [get_cells -of_objects $pin]]
    if { [dict exists $violations $flop] } {
      continue
    }
    set clock none
    if { [dict exists $flop_clock $flop] } {
      set clock [join [lsort -unique [dict get $flop_clock $flop]] +]
    }

    # pins on one net share their sources
    set net [get_nets -quiet -of_objects $pin]
    set net_name [expr { [llength $net] > 0 ? [get_full_name $net] : "" }]
    if { $net_name ne "" && [dict exists $sources_of_net $net_name] } {
      set sources [dict get $sources_of_net $net_name]
    } else {
      set sources [mrt_reset_sources $pin $flop_clock]
      if { $net_name ne "" } {
        dict set sources_of_net $net_name $sources
      }
    }

    foreach {source source_clock} $sources {
      if { ![mrt_reset_source_allowed $clock $source $source_clock] } {
        dict set violations $flop "$clock $source $source_clock"
        break
      }
    }
  }

  puts $out "mrt reset_crossings [dict size $violations]"
  foreach flop [lrange [lsort [dict keys $violations]] 0 [expr { $listed - 1 }]] {
    puts $out "mrt reset_crossing $flop [dict get $violations $flop]"
  }
}

# Startpoints behind a reset pin, as pairs of a name and its clock, with
# "port" for an input port and nothing for a constant
proc mrt_reset_sources {pin flop_clock} {
  set sources {}
  foreach start [get_fanin -to $pin -startpoints_only -flat] {
    set name [get_full_name $start]
    if { [$start is_top_level_port] } {
      lappend sources $name port
      continue
    }
    if { $name eq [get_full_name $pin] } {
      continue
    }
    set cell [get_cells -of_objects $start]
    if { [string match TIE* [get_property $cell ref_name]] } {
      continue
    }
    set cell_name [get_full_name $cell]
    set clock none
    if { [dict exists $flop_clock $cell_name] } {
      set clock [join [lsort -unique [dict get $flop_clock $cell_name]] +]
    }
    lappend sources $cell_name $clock
  }
  return $sources
}

proc mrt_reset_source_allowed {clock source source_clock} {
  if { $clock eq "none" || [string match *+* $clock] } {
    return 0
  }
  if { $source_clock eq "port" } {
    return [expr { $source eq "rst_n" || ($clock ne "clk" && $source eq [string map {clk rst_n} $clock]) }]
  }
  if { $source_clock eq $clock } {
    return 1
  }
  return [expr { $clock ne "clk" && $source_clock eq "clk" && [regexp {^u_core_rst[./]} $source] }]
}
