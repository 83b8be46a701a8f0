// =============================================================================
// lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// packages
// Every unit imports a whole package but uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/rtl/*/thc_*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/common/thc_pkg.sv"
// The CRC message leaves out the CRC field of the payload by definition.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/thc_pkg.sv" -match "*'payload'[55:24]*"

// assertions
// Assertion macros use the asynchronous reset in disable iff, which Verilator
// counts as a synchronous use. No flop takes the reset synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*assert property*"

// reset synchronizer
// Its output is the asynchronous reset of the block and also the disable
// condition of every assertion, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*/rtl/common/thc_rst_sync.sv"
