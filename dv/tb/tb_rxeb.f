+incdir+rtl/include
rtl/mrt_sync.v
rtl/mrt_rst_sync.v
rtl/mrt_rxeb.v
dv/chk/mrt_rxeb_chk.sv
dv/tb/tb_rxeb.sv
