// =============================================================================
// lint.vlt : Verilator waivers for the permute and register-file units
// =============================================================================

`verilator_config

// The bound checkers sample the reset in disable iff, which builds no flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
