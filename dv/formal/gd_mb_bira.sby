[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I . gd_mb_bira.v gd_mb_bira_formal.sv --top gd_mb_bira_formal
prep -top gd_mb_bira_formal

[files]
../../rtl/include/gd_mb_params.vh
../../rtl/gd_mb_bira.v
gd_mb_bira_formal.sv
