+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_nbr_link_base.sv
dv/tb/tb_refmodel.sv
dv/tb/tb_nbr_link.sv
dv/tb/tb_channel.sv
dv/tb/tb_nbr_phy.sv
dv/tb/tb_link_self.sv
