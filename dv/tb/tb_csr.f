+incdir+rtl/include
rtl/mrt_csr_cnt.v
rtl/mrt_csr_sbq.v
rtl/mrt_csr.v
dv/chk/mrt_csr_chk.sv
dv/chk/mrt_csr_sbq_chk.sv
dv/tb/tb_csr.sv
