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
