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

# The forwarded receive clocks come from the neighbors' references, and every
# crossing goes through the synchronizer and gray-pointer wrappers, so each
# receive domain is asynchronous to clk. Its data inputs are timed against it.
foreach rx_clock {a_rx_clk b_rx_clk rx_clk} {
  set rx_port [get_ports -quiet $rx_clock]
  if {[llength $rx_port] > 0} {
    create_clock -name $rx_clock -period $period $rx_port
    set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks $rx_clock]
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
