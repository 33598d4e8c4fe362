dv/sva/gd_occ_pulse_chk.sv
dv/sva/gd_occ_clkout_chk.sv
dv/sva/gd_occ_cond_chk.sv
dv/sva/gd_occ_seq_chk.sv
dv/sva/gd_occ_regs_chk.sv
dv/sva/gd_occ_chk.sv
