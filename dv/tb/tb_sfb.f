+incdir+rtl/include
rtl/mrt_ram_sp.v
rtl/mrt_clkgate.v
rtl/mrt_sfb_land.v
rtl/mrt_sfb_queue.v
rtl/mrt_sfb_credit.v
rtl/mrt_sfb.v
dv/chk/mrt_sfb_chk.sv
dv/tb/tb_sfb.sv
