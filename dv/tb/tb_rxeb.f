+incdir+rtl/include
dv/models/mrt_sync.sv
rtl/mrt_rst_sync.v
rtl/mrt_rxeb.v
dv/chk/mrt_clk_edge_chk.sv
dv/chk/mrt_rxeb_chk.sv
dv/tb/tb_rxeb.sv
