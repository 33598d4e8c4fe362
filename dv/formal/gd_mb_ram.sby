[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I . gd_mb_array.v gd_mb_sram.v gd_mb_ram.v gd_mb_ram_formal.sv --top gd_mb_ram_formal
prep -top gd_mb_ram_formal

[files]
../../rtl/include/gd_mb_params.vh
../../rtl/gd_mb_array.v
../../rtl/gd_mb_sram.v
../../rtl/gd_mb_ram.v
gd_mb_ram_formal.sv
