# Meuse-RT timing constraints, ASAP7 (picoseconds)

set period 2222
set io_max [expr $period * 0.3]
set io_min [expr $period * 0.05]

create_clock -name clk -period $period [get_ports clk]

# ports on clk
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The forwarded receive clocks come from the neighbors' references, so each
# receive domain is asynchronous to clk. Its data inputs are timed against it.
# The crossings are constrained one by one below, with no clock group, because
# a clock group or a false path over the clock pair would override the max
# delays of the elastic buffer.
set rx_clocks {}
foreach rx_clock {a_rx_clk b_rx_clk rx_clk} {
  set rx_port [get_ports -quiet $rx_clock]
  if {[llength $rx_port] > 0} {
    create_clock -name $rx_clock -period $period $rx_port
    lappend rx_clocks $rx_clock
    set rx_data [get_ports -quiet [string map {clk data} $rx_clock]*]
    if {[llength $rx_data] > 0} {
      set_input_delay -max $io_max -clock $rx_clock $rx_data
      set_input_delay -min $io_min -clock $rx_clock $rx_data
    }
  }
}

# Resets, lane detect and the sideband inputs are asynchronous and enter
# through synchronizers, so no path from them is timed.
foreach async_pattern {rst_n rx_rst_n a_rx_rst_n b_rx_rst_n *rx_detect* *sb_rx_*} {
  set async_ports [get_ports -quiet $async_pattern]
  if {[llength $async_ports] > 0} {
    set_false_path -from $async_ports
  }
}

# Inputs from other units. In the chip such an input is launched by a flop of
# another unit on the same clk tree, so the launch is delayed by about as much
# as the capturing flop here. A unit layout has no launching tree and takes
# the input delays from the ideal edge, which leaves every input path short on
# hold by the unit's own insertion delay (350 to 410 ps at the fast corner in
# mrt_sfb, 18,387 failing endpoints) and credits setup with the same amount.
# We time these inputs with the clock latency ignored at both ends instead,
# and io_skew stands for the skew between the two units. The chip's own inputs
# (receive data, sideband, detect, resets and APB) and the receive clock beats
# into mrt_rxeb stay on the ideal edge.
set io_skew 50
set chip_inputs {rst_n *rx_rst_n *rx_clk *rx_data* *rx_detect* *sb_rx_* rxeb_wr_* \
  paddr* psel penable pwrite pwdata* pstrb* pprot*}
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  set chip_input 0
  foreach pattern $chip_inputs {
    if {[string match $pattern [get_full_name $port]]} {
      set chip_input 1
      break
    }
  }
  if {!$chip_input} {
    lappend unit_inputs $port
  }
}
if {[llength $unit_inputs] > 0} {
  set_max_delay [expr $period - $io_skew] -ignore_clock_latency -from $unit_inputs -to [get_clocks clk]
  set_min_delay $io_skew -ignore_clock_latency -from $unit_inputs -to [get_clocks clk]
}

# Crossings between the receive clocks and clk

proc mrt_cells_matching {pattern inside} {
  set matched {}
  foreach cell [get_cells -quiet -hierarchical $pattern] {
    if {[string match $inside [get_full_name $cell]]} {
      lappend matched $cell
    }
  }
  return $matched
}

proc mrt_cells_outside {pattern outside} {
  set matched {}
  foreach cell [get_cells -quiet -hierarchical $pattern] {
    if {![string match $outside [get_full_name $cell]]} {
      lappend matched $cell
    }
  }
  return $matched
}

# Elastic buffer. The write pointer is the phase reference of the read side,
# so its path to the first stage of both pointer synchronizers is bounded at
# 300 ps. With the zero minimum this also limits the skew between its bits to
# 300 ps, well under a period, since OpenSTA has no bus skew check. The beat
# storage reaches only the read-side registers, which must see a slot 900 ps
# after its write at most. Clock latency is left out because both clocks'
# trees shift the pointer and the data alike.
set rxeb_wr_pointer [get_cells -quiet -hierarchical *rxeb_wr_gray*]
set rxeb_first_stages [concat \
  [mrt_cells_matching *sync_first* *u_rd_rise_sync*] \
  [mrt_cells_matching *sync_first* *u_rd_fall_sync*]]
set rxeb_storage [get_cells -quiet -hierarchical *rxeb_mem_*]
if {[llength $rxeb_wr_pointer] > 0 && [llength $rxeb_first_stages] > 0} {
  set_max_delay 300 -ignore_clock_latency -from $rxeb_wr_pointer -to $rxeb_first_stages
  set_min_delay 0 -ignore_clock_latency -from $rxeb_wr_pointer -to $rxeb_first_stages
}
if {[llength $rxeb_storage] > 0} {
  set_max_delay 900 -ignore_clock_latency -from $rxeb_storage -to [get_clocks clk]
  set_min_delay 0 -ignore_clock_latency -from $rxeb_storage -to [get_clocks clk]
}

# Every other synchronizer takes a level or a toggle, and the data register
# of a handshake crossing is stable when the far side copies it.
set other_first_stages [mrt_cells_outside *sync_first* *u_rd_*_sync*]
if {[llength $other_first_stages] > 0} {
  set_false_path -to $other_first_stages
}
set handshake_data [get_cells -quiet -hierarchical *cdc_src_data_q*]
if {[llength $handshake_data] > 0} {
  set_false_path -from $handshake_data
}

# Resets are asserted asynchronously and released through a synchronizer in
# their own domain, so a reset driven from the other domain is not timed.
foreach rx_clock $rx_clocks {
  set reset_pins [get_pins -quiet -hierarchical */RESET*]
  if {[llength $reset_pins] > 0} {
    set_false_path -from [get_clocks clk] -to [get_clocks $rx_clock] -through $reset_pins
    set_false_path -from [get_clocks $rx_clock] -to [get_clocks clk] -through $reset_pins
  }
}

# In the unit layouts of mrt_rxln and mrt_rxeb the lane data and the beats
# between the two units are on rx_clk. These settings replace the clk ones.
if {[llength [get_clocks -quiet rx_clk]] > 0} {
  foreach rx_port [get_ports -quiet {rxln_rx_data* rxeb_wr_*}] {
    if {[get_property $rx_port direction] == "input"} {
      set_input_delay -max $io_max -clock rx_clk $rx_port
      set_input_delay -min $io_min -clock rx_clk $rx_port
    } else {
      set_output_delay -max $io_max -clock rx_clk $rx_port
      set_output_delay -min $io_min -clock rx_clk $rx_port
    }
  }
}
