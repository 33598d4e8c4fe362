[tasks]
gates
stopped
slots
progress
cover
return

[options]
# Every depth counts steps of the formal time base, in which any clock can toggle, so a clk cycle
# takes two steps at least. gates, stopped and slots are unbounded proofs. stopped lets a domain
# clock that has stopped miss a control reset entirely, so that its generator sees only the raw pin.
gates: mode prove
stopped: mode prove
slots: mode prove
# Every clock holds a level for at most two steps, one domain clock may stop for good once both
# domains have joined, N = 6 and P = Q = 1. A violation needs 25 clk cycles after q, so the depth
# reaches the first capture after the reset.
progress: mode bmc
progress: depth 80
cover: mode cover
cover: depth 45
return: mode cover
return: depth 70
multiclock on

[engines]
gates: abc pdr
stopped: abc pdr
slots: abc pdr
progress: abc bmc3
cover: smtbmc yices
return: smtbmc yices

[script]
gates: read_slang --no-synthesis-define -I . -DGD_OCC_GATES gd_rst_sync.v gd_sync_2ff.v gd_clk_gate.v gd_clk_or.v gd_clk_mux.v gd_occ_clkout.v gd_occ_pulse.v gd_occ_cond.v gd_occ_seq.v gd_occ_regs.v gd_occ.v gd_occ_formal.sv --top gd_occ_formal
stopped: read_slang --no-synthesis-define -I . -DGD_OCC_GATES -DGD_OCC_STOPPED gd_rst_sync.v gd_sync_2ff.v gd_clk_gate.v gd_clk_or.v gd_clk_mux.v gd_occ_clkout.v gd_occ_pulse.v gd_occ_cond.v gd_occ_seq.v gd_occ_regs.v gd_occ.v gd_occ_formal.sv --top gd_occ_formal
slots: read_slang --no-synthesis-define -I . -DGD_OCC_SLOTS gd_rst_sync.v gd_sync_2ff.v gd_clk_gate.v gd_clk_or.v gd_clk_mux.v gd_occ_clkout.v gd_occ_pulse.v gd_occ_cond.v gd_occ_seq.v gd_occ_regs.v gd_occ.v gd_occ_formal.sv --top gd_occ_formal
progress: read_slang --no-synthesis-define -I . -DGD_OCC_PROGRESS -DGD_OCC_CAPTURES gd_rst_sync.v gd_sync_2ff.v gd_clk_gate.v gd_clk_or.v gd_clk_mux.v gd_occ_clkout.v gd_occ_pulse.v gd_occ_cond.v gd_occ_seq.v gd_occ_regs.v gd_occ.v gd_occ_formal.sv --top gd_occ_formal
cover: read_slang --no-synthesis-define -I . -DGD_OCC_COVER -DGD_OCC_CAPTURES gd_rst_sync.v gd_sync_2ff.v gd_clk_gate.v gd_clk_or.v gd_clk_mux.v gd_occ_clkout.v gd_occ_pulse.v gd_occ_cond.v gd_occ_seq.v gd_occ_regs.v gd_occ.v gd_occ_formal.sv --top gd_occ_formal
return: read_slang --no-synthesis-define -I . -DGD_OCC_COVER -DGD_OCC_RETURN -DGD_OCC_CAPTURES gd_rst_sync.v gd_sync_2ff.v gd_clk_gate.v gd_clk_or.v gd_clk_mux.v gd_occ_clkout.v gd_occ_pulse.v gd_occ_cond.v gd_occ_seq.v gd_occ_regs.v gd_occ.v gd_occ_formal.sv --top gd_occ_formal
prep -top gd_occ_formal
formalff -clk2ff w:step %co:+[CLK]

[files]
../../rtl/include/gd_occ_params.vh
../../rtl/gd_rst_sync.v
../../rtl/gd_sync_2ff.v
../../rtl/gd_clk_gate.v
../../rtl/gd_clk_or.v
../../rtl/gd_clk_mux.v
../../rtl/gd_occ_clkout.v
../../rtl/gd_occ_pulse.v
../../rtl/gd_occ_cond.v
../../rtl/gd_occ_seq.v
../../rtl/gd_occ_regs.v
../../rtl/gd_occ.v
gd_occ_formal.sv
