+incdir+rtl/include
rtl/mrt_lpc.v
dv/chk/mrt_lpc_chk.sv
dv/tb/tb_lpc.sv
