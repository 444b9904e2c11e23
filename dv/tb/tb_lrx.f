+incdir+rtl/include
rtl/mrt_lrx_crc.v
rtl/mrt_lrx_fix.v
rtl/mrt_lrx.v
dv/chk/mrt_lrx_chk.sv
dv/tb/tb_lrx.sv
