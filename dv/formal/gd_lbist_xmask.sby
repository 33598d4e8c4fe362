[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 58
cover: mode cover
cover: depth 58

[engines]
smtbmc yices

[script]
read_slang -I . gd_rst_sync.v gd_sync_2ff.v fakeram7_256x256.v gd_sram_sp.v gd_capture_hs.v gd_lb_regs.v gd_lb_prog.v gd_lb_prpg.v gd_lb_seq.v gd_lb_xmask.v gd_lb_misr.v gd_lbist.v gd_lbist_xmask_miter.sv --top gd_lbist_xmask_miter
prep -top gd_lbist_xmask_miter

[files]
../../rtl/include/gd_params.vh
../../rtl/include/gd_lb_params.vh
../../rtl/include/gd_lb_tables.vh
../../rtl/gd_rst_sync.v
../../rtl/gd_sync_2ff.v
../models/fakeram7_256x256.v
../../rtl/gd_sram_sp.v
../../rtl/gd_capture_hs.v
../../rtl/gd_lb_regs.v
../../rtl/gd_lb_prog.v
../../rtl/gd_lb_prpg.v
../../rtl/gd_lb_seq.v
../../rtl/gd_lb_xmask.v
../../rtl/gd_lb_misr.v
../../rtl/gd_lbist.v
gd_lbist_xmask_miter.sv
