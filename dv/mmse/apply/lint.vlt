// =============================================================================
// lint.vlt : Verilator waivers for the apply unit test
// =============================================================================

`verilator_config

// The shared package serves every unit, so the apply unit alone leaves most
// of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/ils_mmse_pkg.sv"

// The drivers and sinks run at fixed delays from the clock edges with
// blocking updates, and the reference keeps its sets and packets in classes,
// whose members this version reports as unused.
lint_off -rule BLKSEQ -file "*dv/mmse/apply/*"
lint_off -rule DECLFILENAME -file "*dv/mmse/apply/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/mmse/apply/*"
