// =============================================================================
// gram.vlt : Verilator waivers for the Gram unit testbench
// =============================================================================

`verilator_config

// shared files, whose warnings belong to their owners
lint_off -file "*/dv/model/ils_model_pkg.sv"
lint_off -file "dv/model/ils_model_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ils_mmse_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ils_pkg.sv"

// testbench processes use blocking assignments and sample the reset as data
lint_off -rule BLKSEQ -file "*dv/mmse/gram/tb_gram.sv"
lint_off -rule SYNCASYNCNET -file "*dv/mmse/gram/tb_gram.sv"
