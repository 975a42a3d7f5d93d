// =============================================================================
// lint.vlt : Verilator waivers for the MMSE register block
// =============================================================================

`verilator_config

// The shared package serves every unit, so the register block alone leaves
// most of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/ils_mmse_pkg.sv"
