`verilator_config

// The shared package holds parameters for every unit of the core.
lint_off -rule UNUSEDPARAM -file "*ils_pkg.sv"
