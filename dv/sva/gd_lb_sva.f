dv/sva/gd_capture_hs_chk.sv
dv/sva/gd_lb_regs_chk.sv
dv/sva/gd_lb_prog_chk.sv
dv/sva/gd_lb_prpg_chk.sv
dv/sva/gd_lb_seq_chk.sv
dv/sva/gd_lb_xmask_chk.sv
dv/sva/gd_lb_misr_chk.sv
