# =============================================================================
# m67.eqy : Ingress row counter with a changed reset value
# =============================================================================

# The row counter, the state register and the nets that combine them stay
# unmatched, so that PDR can find the invariant that the counter is read
# only after a descriptor has cleared it.
#
# The fill flag and the row write strobe stay matched, so that the 512-bit
# beat register and its copy on the output port form small partitions that
# take both as inputs. Every other partition that reads them is amended with
# their gold logic instead, because a free fill flag or write strobe there
# would let the state register and the row counter part. The bits of each
# net are joined into one partition, which avoids a run per bit.

[gold]
read_slang -D SYNTHESIS --top ils_mmse_chan gold/rtl/ils_mmse_pkg.sv gold/rtl/ils_fifo.sv gold/rtl/ils_mmse_chan.sv
prep -top ils_mmse_chan
opt_clean

[gate]
read_slang -D SYNTHESIS --top ils_mmse_chan gate/rtl/ils_mmse_pkg.sv gate/rtl/ils_fifo.sv gate/rtl/ils_mmse_chan.sv
prep -top ils_mmse_chan
opt_clean

[match ils_mmse_chan]
gold-nomatch row_q*
gold-nomatch row_last*
gold-nomatch state_*
gold-nomatch accept*
gold-nomatch packet_*
gold-nomatch tready*
gate-nomatch row_q*
gate-nomatch row_last*
gate-nomatch state_*
gate-nomatch accept*
gate-nomatch packet_*
gate-nomatch tready*

[collect ils_mmse_chan]
join *

# every reader but the beat register, its port copy, its write flag and the
# record queue
[partition ils_mmse_chan]
amend fill,row_write /(?!beat_q$)(?!beat_write_q$)(?!chan_hbuf_data$)(?!chan_hbuf_we$)(?!u_queue)(?!clk$)(?!rst_n$).*/

[strategy pdr]
use sby
engine abc pdr
