+incdir+rtl/include
+incdir+dv/tb
dv/models/mrt_sync.sv
rtl/mrt_rst_sync.v
rtl/mrt_cdc_bus.v
rtl/mrt_ram_sp.v
rtl/mrt_clkgate.v
rtl/mrt_fdec.v
rtl/mrt_fdec_fix.v
rtl/mrt_sb_txphy.v
rtl/mrt_sb_rxphy.v
rtl/mrt_sb.v
rtl/mrt_trn_lanes.v
rtl/mrt_trn.v
rtl/mrt_rxln_align.v
rtl/mrt_rxln_cross.v
rtl/mrt_rxln.v
rtl/mrt_ftx_rs.v
rtl/mrt_ftx.v
rtl/mrt_csr_cnt.v
rtl/mrt_csr_sbq.v
rtl/mrt_csr.v
rtl/mrt_sfb_land.v
rtl/mrt_sfb_queue.v
rtl/mrt_sfb_credit.v
rtl/mrt_sfb.v
rtl/mrt_lrx_crc.v
rtl/mrt_lrx_fix.v
rtl/mrt_lrx.v
rtl/mrt_rply.v
rtl/mrt_txs_drr.v
rtl/mrt_txs.v
rtl/mrt_rxeb.v
rtl/mrt_lpc.v
rtl/mrt_port_glue.v
rtl/mrt_port.v
rtl/mrt_top.v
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
dv/tb/tb_channel.sv
dv/tb/tb_nbr_phy.sv
dv/tb/tb_top.sv
