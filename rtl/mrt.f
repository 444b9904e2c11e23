+incdir+rtl/include
rtl/mrt_sync.v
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
