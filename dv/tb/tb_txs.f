+incdir+rtl/include
rtl/mrt_txs_drr.v
rtl/mrt_txs.v
rtl/mrt_rply.v
dv/chk/mrt_txs_chk.sv
dv/chk/mrt_rply_chk.sv
dv/tb/tb_txs.sv
