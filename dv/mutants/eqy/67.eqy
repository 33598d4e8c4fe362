# The extra bits of the inverted mask meet the zero-extended limit and are cut off by the 8-bit field.
[gold]
read_slang -G NDOM=2 --top gd_occ_regs -I gold/rtl/include gold/rtl/gd_occ_regs.v
prep -top gd_occ_regs
opt_clean -purge

[gate]
read_slang -G NDOM=2 --top gd_occ_regs -I rtl/include rtl/gd_occ_regs.v
prep -top gd_occ_regs
opt_clean -purge

[strategy sby]
use sby
depth 3
engine smtbmc yices
