# =============================================================================
# m67.eqy : Ingress row counter with a changed reset value
# =============================================================================

# The row counter, the state register and every net that combines them stay
# unmatched, so that PDR can find the invariant that the counter is read
# only after a descriptor has cleared it. The cells and nets are split to
# bits first, so that each bit of the 512-bit beat register is its own
# partition and not one large one.

[gold]
read_slang -D SYNTHESIS --top ils_mmse_chan gold/rtl/ils_mmse_pkg.sv gold/rtl/ils_fifo.sv gold/rtl/ils_mmse_chan.sv
prep -top ils_mmse_chan
splitcells
splitnets
opt_clean

[gate]
read_slang -D SYNTHESIS --top ils_mmse_chan gate/rtl/ils_mmse_pkg.sv gate/rtl/ils_fifo.sv gate/rtl/ils_mmse_chan.sv
prep -top ils_mmse_chan
splitcells
splitnets
opt_clean

[match ils_mmse_chan]
gold-nomatch row_q*
gold-nomatch row_last*
gold-nomatch row_write*
gold-nomatch state_*
gold-nomatch accept*
gold-nomatch fill*
gold-nomatch packet_*
gold-nomatch tready*
gate-nomatch row_q*
gate-nomatch row_last*
gate-nomatch row_write*
gate-nomatch state_*
gate-nomatch accept*
gate-nomatch fill*
gate-nomatch packet_*
gate-nomatch tready*

[strategy pdr]
use sby
engine abc pdr
