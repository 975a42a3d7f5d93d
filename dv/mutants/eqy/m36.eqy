# =============================================================================
# m36.eqy : Debug state readout with the default item changed
# =============================================================================

# ctrl_q and ctrl_d stay unmatched, so that PDR can find the invariant that
# keeps the state register away from the unused encoding.

[gold]
read_slang -D SYNTHESIS --top ils_debug gold/rtl/ils_pkg.sv gold/rtl/ils_debug.sv
prep -top ils_debug
opt_clean

[gate]
read_slang -D SYNTHESIS --top ils_debug gate/rtl/ils_pkg.sv gate/rtl/ils_debug.sv
prep -top ils_debug
opt_clean

[match ils_debug]
gold-nomatch ctrl_*
gate-nomatch ctrl_*

[strategy pdr]
use sby
engine abc pdr
