+incdir+rtl/include
+incdir+dv/lbist
dv/tb/gd_tb_apb.sv
dv/lbist/gd_lb_tb_occ.sv
dv/lbist/gd_lb_tb_chains.sv
dv/lbist/tb_lbist.sv
