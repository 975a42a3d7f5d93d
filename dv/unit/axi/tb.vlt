// =============================================================================
// tb.vlt : Verilator waivers for the AXI4 slave testbench
// =============================================================================

`verilator_config

// Testbench arithmetic mixes int, longint and bus fields on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/unit/axi/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/axi/*"
