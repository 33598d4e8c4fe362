+incdir+rtl/include
+incdir+dv/mbist
dv/mbist/gd_mb_tb_pkg.sv
dv/mbist/gd_mb_tb_fakeram.sv
dv/mbist/gd_mb_tb_array.sv
dv/mbist/gd_mb_tb_apb.sv
dv/mbist/gd_mb_tb_fn.sv
dv/mbist/gd_mb_tb_monitor.sv
dv/mbist/gd_mb_tb_cover.sv
dv/mbist/tb_mbist.sv
