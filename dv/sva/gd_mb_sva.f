dv/sva/gd_mb_ram_chk.sv
dv/sva/gd_mb_collar_chk.sv
dv/sva/gd_mb_bira_chk.sv
dv/sva/gd_mb_repair_chk.sv
dv/sva/gd_mb_pattern_chk.sv
dv/sva/gd_mb_seq_chk.sv
dv/sva/gd_mb_regs_chk.sv
dv/sva/gd_mbist_chk.sv
