# CHECKS ON THE ELABORATED DESIGN
# The caller runs hierarchy -check with its top first.
proc

# no latch of any kind
# The latches are dumped first so that the log names their source lines.
select -set latches t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*
dump @latches
select -assert-none @latches

# loops and drivers are checked across module boundaries
flatten
opt_clean
check -assert
