# =============================================================================
# constraint.sdc : Core clock and port constraints
# =============================================================================

# The flow names the block in DESIGN_NAME. A netlist read without the flow
# takes the design already linked.
if { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "" } {
  current_design $::env(DESIGN_NAME)
}
set design_name [current_design]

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

set data_inputs [all_inputs -no_clocks]

# Logic outside the block takes up to 30 % of the cycle before an input. At
# the core boundary that is the host bus, and inside the core the driving
# unit, whose own output budget is the same 30 %.
set_input_delay  -max [expr {$clk_period * $io_max_ratio}] -clock core_clock $data_inputs
# The driving flops launch at the clock edge at the earliest, so the minimum is zero
set_input_delay  -min $io_min_delay -clock core_clock $data_inputs

# Logic outside the block takes up to 30 % of the cycle after an output
set_output_delay -max [expr {$clk_period * $io_max_ratio}] -clock core_clock [all_outputs]
# The capturing flops need no hold margin beyond the clock edge
set_output_delay -min $io_min_delay -clock core_clock [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# The core reset is asynchronous and is released through ils_rst_sync. A unit
# receives the synchronized reset from a flop, so its rst_n is timed.
if { $design_name eq "ils_vdsp" } {
  set_false_path -from [get_ports rst_n]
}
