+incdir+rtl/include
rtl/gd_rst_sync.v
rtl/gd_sync_2ff.v
rtl/gd_clk_gate.v
rtl/gd_clk_or.v
rtl/gd_clk_mux.v
rtl/gd_occ_clkout.v
rtl/gd_occ_pulse.v
rtl/gd_occ_cond.v
rtl/gd_occ_seq.v
rtl/gd_occ_regs.v
rtl/gd_occ.v
