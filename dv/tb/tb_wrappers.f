+incdir+rtl/include
rtl/mrt_sync.v
rtl/mrt_rst_sync.v
rtl/mrt_cdc_bus.v
rtl/mrt_ram_sp.v
rtl/mrt_clkgate.v
dv/models/fakeram7_64x256.v
dv/models/ICGx1_ASAP7_75t_R.v
dv/chk/mrt_cdc_bus_chk.sv
dv/tb/tb_wrappers.sv
