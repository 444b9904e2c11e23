+incdir+rtl/include
rtl/mrt_sync.v
rtl/mrt_rst_sync.v
rtl/mrt_cdc_bus.v
rtl/mrt_ftx_rs.v
rtl/mrt_ftx.v
rtl/mrt_rxln_align.v
rtl/mrt_rxln_cross.v
rtl/mrt_rxln.v
dv/chk/mrt_cdc_bus_chk.sv
dv/chk/mrt_clk_edge_chk.sv
dv/chk/mrt_ftx_chk.sv
dv/chk/mrt_rxln_chk.sv
dv/tb/tb_lane.sv
