rtl/mrt_fdec.v
rtl/mrt_fdec_fix.v
dv/chk/mrt_fdec_chk.sv
dv/chk/mrt_fdec_fix_chk.sv
dv/tb/tb_fdec.sv
+incdir+rtl/include
