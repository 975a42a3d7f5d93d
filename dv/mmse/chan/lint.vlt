// =============================================================================
// lint.vlt : Verilator waivers for the channel ingress unit test
// =============================================================================

`verilator_config

// The shared package serves every unit, so ingress and the buffer alone leave
// most of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/ils_mmse_pkg.sv"

// The testbench models run in clocked processes with blocking updates, read
// the reset as data and keep the expected sets in a class.
lint_off -rule BLKSEQ -file "*dv/mmse/chan/ils_mmse_chan_tb.sv"
lint_off -rule SYNCASYNCNET -file "*dv/mmse/chan/ils_mmse_chan_tb.sv"
lint_off -rule DECLFILENAME -file "*dv/mmse/chan/ils_mmse_chan_tb.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/mmse/chan/ils_mmse_chan_tb.sv"
