// =============================================================================
// lint_waivers.vlt : project-wide lint waivers
// =============================================================================

`verilator_config

// Assertions read the reset in disable iff, and the FIFO and register slice
// hold in_ready low with it, which the linter counts as synchronous uses of
// an asynchronous reset. The reset leaves a synchronizer register, and each
// unit's layout times these uses from its rst_n port. Only reset nets are
// waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// The shared package holds every encoding of the interface specification,
// for the testbench and the reference model as well as the RTL, so some of
// its constants have no reader in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/common/jm_pkg.sv"

// The register map has no barrier busy bit, and BARRIER_DONE comes from
// barrier_done alone, so the register block leaves barrier_busy unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/jm_csr.sv" -match "*barrier_busy*"
