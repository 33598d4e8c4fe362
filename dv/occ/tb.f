+incdir+rtl/include
+incdir+dv/occ
dv/occ/gd_occ_tb_clocks.sv
dv/occ/gd_occ_tb_apb.sv
dv/occ/gd_occ_tb_monitor.sv
dv/occ/gd_occ_tb_cover.sv
dv/occ/tb_occ.sv
