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

# The chip's resets, lane detect and the sideband inputs are asynchronous and
# enter through synchronizers, so no path from them is timed. Only mrt_top has
# a_rx_rst_n, and rst_n_in of mrt_rst_sync is one of these resets in the layout
# of that unit. In a unit layout rst_n and rx_rst_n come from the reset
# synchronizers of mrt_top and are timed below. The sideband patterns name the
# receive pins alone, because fwd_sb_rx_ready of mrt_sb is the other port's
# sb_fwd_tx_ready on clk.
set chip [expr {[llength [get_ports -quiet a_rx_rst_n]] > 0}]
set async_patterns {*rx_detect* *sb_rx_clk *sb_rx_data rst_n_in}
if {$chip} {
  lappend async_patterns rst_n a_rx_rst_n b_rx_rst_n
}
foreach async_pattern $async_patterns {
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
# into mrt_rxeb stay on the ideal edge. In a unit layout rst_n is launched by
# the core reset synchronizer on clk, so it is one of the unit inputs and its
# recovery and removal are timed the same way.
set io_skew 50
set chip_inputs {*rx_rst_n *rx_clk *rx_data* *rx_detect* *sb_rx_clk *sb_rx_data rst_n_in rxeb_wr_* \
  paddr* psel penable pwrite pwdata* pstrb* pprot*}
if {$chip} {
  lappend chip_inputs rst_n
}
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

# The receive reset of mrt_rxeb and mrt_rxln is launched by the receive reset
# synchronizer of mrt_top on the receive clock, and is timed like the inputs
# above against rx_clk.
set rx_reset [get_ports -quiet rx_rst_n]
if {[llength $rx_reset] > 0 && [llength [get_clocks -quiet rx_clk]] > 0} {
  set_input_delay -max $io_max -clock rx_clk $rx_reset
  set_input_delay -min $io_min -clock rx_clk $rx_reset
  set_max_delay [expr $period - $io_skew] -ignore_clock_latency -from $rx_reset -to [get_clocks rx_clk]
  set_min_delay $io_skew -ignore_clock_latency -from $rx_reset -to [get_clocks rx_clk]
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

proc mrt_cells_outside {pattern outside_patterns} {
  set matched {}
  foreach cell [get_cells -quiet -hierarchical $pattern] {
    set inside 0
    foreach outside $outside_patterns {
      if {[string match $outside [get_full_name $cell]]} {
        set inside 1
      }
    }
    if {!$inside} {
      lappend matched $cell
    }
  }
  return $matched
}

# An exception to a whole flop would also cover its reset pin, so exceptions
# into synchronizers name the data pins only.
proc mrt_data_pins {cells} {
  if {[llength $cells] == 0} {
    return {}
  }
  return [get_pins -quiet -of_objects $cells -filter "lib_pin_name == D"]
}

# Elastic buffer. The write pointer is the phase reference of the read side,
# so its path to the first stage of both pointer synchronizers is bounded at
# 300 ps. With the zero minimum this also limits the skew between its bits to
# 300 ps, well under a period, since OpenSTA has no bus skew check. The bound
# names the first stages only, because synthesis merges the top bit of the
# gray pointer with that of the binary one. The beat storage reaches only the
# read-side registers, which must see a slot 900 ps after its write at most.
# Clock latency is left out because both clocks' trees shift the pointer and
# the data alike.
set rxeb_first_stages [mrt_data_pins [concat \
  [mrt_cells_matching *sync_first* *u_rd_rise_sync*] \
  [mrt_cells_matching *sync_first* *u_rd_fall_sync*]]]
set rxeb_storage [get_cells -quiet -hierarchical *rxeb_mem_*]
if {[llength $rxeb_first_stages] > 0} {
  set_max_delay 300 -ignore_clock_latency -to $rxeb_first_stages
  set_min_delay 0 -ignore_clock_latency -to $rxeb_first_stages
}
if {[llength $rxeb_storage] > 0} {
  set_max_delay 900 -ignore_clock_latency -from $rxeb_storage -to [get_clocks clk]
  set_min_delay 0 -ignore_clock_latency -from $rxeb_storage -to [get_clocks clk]
}

# Handshake crossings of mrt_cdc_bus. The far side copies the data register
# two of its own edges after the request toggle reaches the first stage of
# u_req_sync. That holds only while the data and the toggle each arrive within
# about a period, so both are bounded at one period, as is the acknowledge
# toggle on its way back. Clock latency is left out as for the elastic buffer.
set handshake_data [get_cells -quiet -hierarchical *cdc_src_data_q*]
set handshake_toggles [get_cells -quiet -hierarchical {*cdc_src_req_tgl* *cdc_dst_ack_tgl*}]
set handshake_first_stages [mrt_data_pins [concat \
  [mrt_cells_matching *sync_first* *u_req_sync*] \
  [mrt_cells_matching *sync_first* *u_ack_sync*]]]
if {[llength $handshake_data] > 0} {
  set_max_delay $period -ignore_clock_latency -from $handshake_data
  set_min_delay 0 -ignore_clock_latency -from $handshake_data
}
if {[llength $handshake_toggles] > 0 && [llength $handshake_first_stages] > 0} {
  set_max_delay $period -ignore_clock_latency -from $handshake_toggles -to $handshake_first_stages
  set_min_delay 0 -ignore_clock_latency -from $handshake_toggles -to $handshake_first_stages
}

# Every other synchronizer takes a level or a toggle, so its first stage is
# not timed.
set other_first_stages [mrt_data_pins [mrt_cells_outside *sync_first* \
  {*u_rd_*_sync* *u_req_sync* *u_ack_sync*}]]
if {[llength $other_first_stages] > 0} {
  set_false_path -to $other_first_stages
}

# The core reset asserts the reset synchronizers of the receive clocks
# asynchronously, and they release it two receive clock edges later, so its
# path into their reset pins is not timed. No reset pin of a clk flop is
# driven from a receive clock, and that direction stays timed.
foreach rx_clock $rx_clocks {
  set rx_reset_pins [all_registers -clock [get_clocks $rx_clock] -async_pins]
  if {[llength $rx_reset_pins] > 0} {
    set_false_path -from [get_clocks clk] -to $rx_reset_pins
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
