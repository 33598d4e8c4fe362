# MB_EL_KIND is 0, so the mutated index names the same bits of the table word.
[gold]
read_slang -G NMEM=2 -G ADDR_W=5 --top gd_mb_seq -I gold/rtl/include gold/rtl/gd_mb_seq.v
prep -top gd_mb_seq
opt_clean -purge

[gate]
read_slang -G NMEM=2 -G ADDR_W=5 --top gd_mb_seq -I rtl/include rtl/gd_mb_seq.v
prep -top gd_mb_seq
opt_clean -purge

[strategy sby]
use sby
depth 3
engine smtbmc yices
