// =============================================================================
// lint.vlt : Verilator waivers for the load-store and host access units
// =============================================================================

`verilator_config

// The shared package serves every unit, so one unit leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*ils_pkg.sv"

// The bound checkers sample the reset in disable iff, which builds no flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The ASAP7 macro models come with the platform and are linted only for ports.
lint_off -rule SPECIFYIGN -file "*fakeram*"
lint_off -file "*fakeram*"
