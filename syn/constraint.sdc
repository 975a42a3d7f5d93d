# =============================================================================
# constraint.sdc : Core clock and port constraints
# =============================================================================

current_design ils_vdsp

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period    2500
set io_max_ratio  0.30
set io_min_delay  0

# Core clock, 400 MHz at the slow corner
create_clock -name core_clock -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Host logic outside the core takes up to 30 % of the cycle before an input
set_input_delay  -max [expr {$clk_period * $io_max_ratio}] -clock core_clock [all_inputs -no_clocks]
# Host flops launch at the clock edge at the earliest, so the minimum is zero
set_input_delay  -min $io_min_delay -clock core_clock [all_inputs -no_clocks]

# Host logic outside the core takes up to 30 % of the cycle after an output
set_output_delay -max [expr {$clk_period * $io_max_ratio}] -clock core_clock [all_outputs]
# Host capture flops need no hold margin beyond the clock edge
set_output_delay -min $io_min_delay -clock core_clock [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# The external reset is asynchronous and is released through ils_rst_sync
set_false_path -from [get_ports rst_n]
