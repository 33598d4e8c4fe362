`verilator_config

// SHARED INCLUDE
// Every module includes the whole parameter file and uses a few of its constants.
lint_off -rule UNUSEDPARAM -file "*/gd_params.vh" -match "*"

// APB SLAVE
// The register map is word aligned, so paddr[1:0] is not decoded, and pprot is ignored by definition.
lint_off -rule UNUSEDSIGNAL -file "*/gd_apb_regs.v" -match "*'paddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/gd_apb_regs.v" -match "*'pprot'*"

// GF FUNCTIONS
// The field functions work on 9-bit values in both builds, and the reduced build uses only the low M bits.
lint_off -rule UNUSEDSIGNAL -file "*/gd_params.vh" -match "*function variable*"

// SYNCHRONIZED RESETS
// The reset outputs are flops on clk, so clocked logic and the disable conditions of the bound checkers can read them safely.
lint_off -rule SYNCASYNCNET -file "*/gd_rst_sync.v" -match "*out_q*"

// TOP LEVEL
// The capture handshake reset has no consumer that must be gated one clock early.
lint_off -rule PINCONNECTEMPTY -file "*/gd_codec.v" -match "*'rst_early_n'*"

// LOGIC BIST CONTROLLER
// Every unit includes the whole parameter file, and the PRPG and MISR units each use one of the two tables.
lint_off -rule UNUSEDPARAM -file "*/gd_lb_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/gd_lb_tables.vh" -match "*"

// The register map is word aligned, pprot is ignored, and neither the controller reset nor the
// handshake reset has a consumer that must be gated one clock early.
lint_off -rule UNUSEDSIGNAL -file "*/gd_lb_regs.v" -match "*'paddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/gd_lb_regs.v" -match "*'pprot'*"
lint_off -rule PINCONNECTEMPTY -file "*/gd_lbist.v" -match "*'rst_early_n'*"

// MEMORY BIST AND REPAIR ENGINE
// Every unit includes the whole parameter file and uses a few of its constants.
lint_off -rule UNUSEDPARAM -file "*/gd_mb_params.vh" -match "*"

// The register map is word aligned and pprot is ignored.
lint_off -rule UNUSEDSIGNAL -file "*/gd_mb_regs.v" -match "*'paddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/gd_mb_regs.v" -match "*'pprot'*"

// No reset of the memory BIST has a consumer that must be gated one clock early.
lint_off -rule PINCONNECTEMPTY -file "*/gd_mbist.v" -match "*'rst_early_n'*"

// ON-CHIP CLOCK CONTROLLER
// Every unit includes the whole parameter file and uses a few of its constants.
lint_off -rule UNUSEDPARAM -file "*/gd_occ_params.vh" -match "*"

// The register map is word aligned and pprot is ignored.
lint_off -rule UNUSEDSIGNAL -file "*/gd_occ_regs.v" -match "*'paddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/gd_occ_regs.v" -match "*'pprot'*"

// Every field of the clock controller sits in the low half word, and the reduced build has no
// condition bits in the top byte lane.
lint_off -rule UNUSEDSIGNAL -file "*/gd_occ_regs.v" -match "*'pwdata'[31:*"
lint_off -rule UNUSEDSIGNAL -file "*/gd_occ_regs.v" -match "*'pstrb'[3:2]*"
lint_off -rule UNUSEDSIGNAL -file "*/gd_occ_regs.v" -match "*'apb_wmask'[15:*"

// The register reset has no consumer that must be gated one clock early.
lint_off -rule PINCONNECTEMPTY -file "*/gd_occ.v" -match "*'rst_early_n'*"

// Each pulse generator takes the control reset pin into its reset synchronizer and, to clear its
// closed report while its clock may be stopped, as an asynchronous reset whose release the
// synchronized reset covers.
lint_off -rule SYNCASYNCNET -file "*/gd_occ.v" -match "*'rst_n'*"

// The simulation model of the clock gate is the latch of the cell that synthesis puts in its place.
lint_off -rule LATCH -file "*/gd_clk_gate.v" -match "*en_latch*"

// The mode, cut-request and event flops of the sequencer load during the control reset, so its
// synchronized reset is a synchronous reset there and the asynchronous reset of the other flops.
lint_off -rule SYNCASYNCNET -file "*/gd_occ_seq.v" -match "*'rst_n'*"
