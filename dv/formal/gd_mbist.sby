[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 18

[engines]
smtbmc yices

[script]
read_slang -I . gd_rst_sync.v gd_mb_array.v gd_mb_sram.v gd_mb_ram.v gd_mb_collar.v gd_mb_bira.v gd_mb_repair.v gd_mb_pattern.v gd_mb_seq.v gd_mb_regs.v gd_mbist.v gd_mbist_formal.sv --top gd_mbist_formal
prep -top gd_mbist_formal

[files]
../../rtl/include/gd_mb_params.vh
../../rtl/gd_rst_sync.v
../../rtl/gd_mb_array.v
../../rtl/gd_mb_sram.v
../../rtl/gd_mb_ram.v
../../rtl/gd_mb_collar.v
../../rtl/gd_mb_bira.v
../../rtl/gd_mb_repair.v
../../rtl/gd_mb_pattern.v
../../rtl/gd_mb_seq.v
../../rtl/gd_mb_regs.v
../../rtl/gd_mbist.v
gd_mbist_formal.sv
