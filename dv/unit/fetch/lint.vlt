// =============================================================================
// lint.vlt : Verilator waivers for the fetch and host control units
// =============================================================================

`verilator_config

// The shared package serves every unit, so one unit leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*ils_pkg.sv"

// The bound checkers sample the reset in disable iff, which builds no flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
