+incdir+rtl/include
rtl/mrt_sync.v
rtl/mrt_sb_txphy.v
rtl/mrt_sb_rxphy.v
rtl/mrt_sb.v
rtl/mrt_trn_lanes.v
rtl/mrt_trn.v
dv/chk/mrt_sb_chk.sv
dv/chk/mrt_trn_chk.sv
dv/tb/tb_trn.sv
