// =============================================================================
// tb.vlt : Verilator waivers for the MMSE register block testbench
// =============================================================================

`verilator_config

// Testbench arithmetic mixes int and bus fields on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/mmse/csr/*"
lint_off -rule WIDTHTRUNC -file "*dv/mmse/csr/*"

lint_off -rule UNUSEDPARAM -file "*rtl/ils_mmse_pkg.sv"

// Drivers and the sampler run at fixed delays from the clock edges and use
// blocking assignments.
lint_off -rule BLKSEQ -file "*dv/mmse/csr/*"

// Bench state starts from declared values, and address bits [1:0] are
// ignored by the model as by the design.
lint_off -rule PROCASSINIT -file "*dv/mmse/csr/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/mmse/csr/*"
