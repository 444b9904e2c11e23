+incdir+rtl/include
rtl/mrt_sync.v
rtl/mrt_sb_txphy.v
rtl/mrt_sb_rxphy.v
rtl/mrt_sb.v
dv/chk/mrt_sb_chk.sv
dv/tb/tb_sb.sv
