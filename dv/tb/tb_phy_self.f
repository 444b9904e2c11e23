+incdir+rtl/include
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_nbr_link_base.sv
dv/tb/tb_channel.sv
dv/tb/tb_nbr_phy.sv
dv/tb/tb_phy_self.sv
