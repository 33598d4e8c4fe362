[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang -I . gd_mb_collar.v gd_mb_collar_formal.sv --top gd_mb_collar_formal
prep -top gd_mb_collar_formal

[files]
../../rtl/include/gd_mb_params.vh
../../rtl/gd_mb_collar.v
gd_mb_collar_formal.sv
