// ============================================================================
// lint.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config

// AXI4-Lite byte offsets below the word are ignored, accesses are word-wide
lint_off -rule UNUSEDSIGNAL -file "*rtl/thm_regs.v" -match "*s_axil_awaddr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/thm_regs.v" -match "*s_axil_araddr*"

// The completion ring base is 64-byte aligned, its low bits are never stored
lint_off -rule UNUSEDSIGNAL -file "*rtl/thm_regs.v" -match "*cbase_reg*"

// Byte-lane merges give a whole word, each register keeps only its field
lint_off -rule UNUSEDSIGNAL -file "*rtl/thm_regs.v" -match "*_new'*"

// The wrapped pending count is modulo the ring size, its carry is dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/thm_regs.v" -match "*pending_wrap*"

// The LDL operation codes, lane modes, initial-value scales and reciprocal
// request kinds come from one include, and each module names only the ones
// it handles
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'OP_*"
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'MODE_*"
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'INIT_*"
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'RQ_*"
