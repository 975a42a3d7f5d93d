# =============================================================================
# m67.eqy : Ingress row counter with a changed reset value
# =============================================================================

# row_q and write_row_q stay unmatched, so that PDR can find the invariant
# that the row counter is read only after a descriptor has cleared it.

[gold]
read_slang -D SYNTHESIS --top ils_mmse_chan gold/rtl/ils_mmse_pkg.sv gold/rtl/ils_fifo.sv gold/rtl/ils_mmse_chan.sv
prep -top ils_mmse_chan
opt_clean

[gate]
read_slang -D SYNTHESIS --top ils_mmse_chan gate/rtl/ils_mmse_pkg.sv gate/rtl/ils_fifo.sv gate/rtl/ils_mmse_chan.sv
prep -top ils_mmse_chan
opt_clean

[match ils_mmse_chan]
gold-nomatch row_q
gold-nomatch write_row_q
gate-nomatch row_q
gate-nomatch write_row_q

[strategy pdr]
use sby
engine abc pdr
