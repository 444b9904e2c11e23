+incdir+rtl/include
+incdir+dv/tb
-f rtl/mrt.f
dv/models/fakeram7_64x256.v
dv/chk/mrt_cdc_bus_chk.sv
dv/chk/mrt_clk_edge_chk.sv
dv/chk/mrt_csr_chk.sv
dv/chk/mrt_csr_sbq_chk.sv
dv/chk/mrt_fdec_chk.sv
dv/chk/mrt_fdec_fix_chk.sv
dv/chk/mrt_ftx_chk.sv
dv/chk/mrt_lpc_chk.sv
dv/chk/mrt_lrx_chk.sv
dv/chk/mrt_rply_chk.sv
dv/chk/mrt_rxeb_chk.sv
dv/chk/mrt_rxln_chk.sv
dv/chk/mrt_sb_chk.sv
dv/chk/mrt_sfb_chk.sv
dv/chk/mrt_trn_chk.sv
dv/chk/mrt_top_chk.sv
dv/chk/mrt_txs_chk.sv
dv/tb/tb_pkg.sv
dv/tb/tb_nbr_link_base.sv
dv/tb/tb_refmodel.sv
dv/tb/tb_nbr_link.sv
dv/tb/tb_channel.sv
dv/tb/tb_nbr_phy.sv
dv/tb/tb_fwd.sv
