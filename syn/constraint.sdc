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
set io_min_delay  25

# Core clock, 400 MHz at the slow corner
create_clock -name core_clock -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Port delays are taken from the clock pin of one flop of the block. The
# flops on the other side of a port sit on the same clock tree, so after
# clock tree synthesis they see about the same insertion delay, which would
# otherwise show as a hold violation on every input. Before the tree is
# built the pin is ideal and the delays start at the clock edge.
# Only rising-edge flops are taken, because a falling-edge flop's clock pin
# would move every port delay by half a cycle.
set reference_pins {}
foreach pin [all_registers -rise_clock core_clock -edge_triggered -clock_pins] {
  lappend reference_pins [get_full_name $pin]
}
if { [llength $reference_pins] == 0 } {
  error "constraint.sdc: $design_name has no flop to take port delays from"
}
set reference_pin [get_pins [lindex [lsort $reference_pins] 0]]

set data_inputs [all_inputs -no_clocks]

# Logic outside the block takes up to 30 % of the cycle before an input. At
# the core boundary that is the host bus, and inside the core the driving
# unit, whose own output budget is the same 30 %.
set_input_delay  -max [expr {$clk_period * $io_max_ratio}] -clock core_clock \
  -reference_pin $reference_pin $data_inputs
# An input changes no earlier than the clock-to-output delay of the driving
# flop, which is about 30 ps for the fastest ASAP7 flop at the fast corner.
set_input_delay  -min $io_min_delay -clock core_clock \
  -reference_pin $reference_pin $data_inputs

# Logic outside the block takes up to 30 % of the cycle after an output
set_output_delay -max [expr {$clk_period * $io_max_ratio}] -clock core_clock \
  -reference_pin $reference_pin [all_outputs]
# An output must hold for the same 25 ps that every input assumes, so the
# negative value makes it a hold requirement after the clock edge.
set_output_delay -min [expr {-$io_min_delay}] -clock core_clock \
  -reference_pin $reference_pin [all_outputs]

# The program memory takes the fetch request into falling-edge flops and
# assumes it arrives within 30 % of the cycle. Fetch must therefore deliver it
# by then, which leaves 70 % of the cycle outside the unit on these ports.
if { $design_name eq "ils_fetch" } {
  set_output_delay -max [expr {$clk_period * (1.0 - $io_max_ratio)}] -clock core_clock \
    -reference_pin $reference_pin [get_ports {fetch_pmem_req_f1 fetch_pmem_addr_f1*}]
}

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# The port reset reaches only the flops of ils_rst_sync. Its assertion is
# asynchronous. At its release the first stage may go metastable, which the
# copies of the last stage absorb, and the copies cannot change at that edge
# because their D inputs, from the first stage, are still low. A unit
# receives its reset from one of the copies, so its rst_n is timed.
if { $design_name eq "ils_vdsp" || $design_name eq "ils_mmse" } {
  set_false_path -from [get_ports rst_n]
}
