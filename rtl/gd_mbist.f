+incdir+rtl/include
rtl/gd_rst_sync.v
rtl/gd_mb_array.v
rtl/gd_mb_sram.v
rtl/gd_mb_ram.v
rtl/gd_mb_collar.v
rtl/gd_mb_bira.v
rtl/gd_mb_repair.v
rtl/gd_mb_pattern.v
rtl/gd_mb_seq.v
rtl/gd_mb_regs.v
rtl/gd_mbist.v
