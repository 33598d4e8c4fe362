+incdir+rtl/include
rtl/gd_rst_sync.v
rtl/gd_sync_2ff.v
rtl/gd_sram_sp.v
rtl/gd_capture_hs.v
rtl/gd_lb_regs.v
rtl/gd_lb_prog.v
rtl/gd_lb_prpg.v
rtl/gd_lb_seq.v
rtl/gd_lb_xmask.v
rtl/gd_lb_misr.v
rtl/gd_lbist.v
rtl/gd_chain_mux.v
