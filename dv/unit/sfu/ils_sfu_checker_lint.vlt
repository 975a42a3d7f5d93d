`verilator_config

// Assertions are disabled by the asynchronous reset, which Verilator reports as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*ils_sfu.sv" -match "*rst_n*"
