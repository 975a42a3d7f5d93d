# =============================================================================
# m02.eqy : Loop sequencer with the parked setup reset to ones
# =============================================================================

# The parked setup, the wait flag and the count handed to the sequencer stay
# unmatched, so that PDR can find the invariant that a parked setup is
# always written before fetch waits on it.

[gold]
read_slang -D SYNTHESIS --top ils_fetch gold/rtl/ils_pkg.sv gold/rtl/ils_loop_seq.sv gold/rtl/ils_fetch_queue.sv gold/rtl/ils_fetch.sv
prep -top ils_fetch
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top ils_fetch gate/rtl/ils_pkg.sv gate/rtl/ils_loop_seq.sv gate/rtl/ils_fetch_queue.sv gate/rtl/ils_fetch.sv
prep -top ils_fetch
memory_map
opt_clean

[match ils_fetch]
gold-nomatch /.*park.*/
gate-nomatch /.*park.*/
gold-nomatch /.*fetch_wait_q$/
gate-nomatch /.*fetch_wait_q$/
gold-nomatch /.*fetch_loop_count_f1.*/
gate-nomatch /.*fetch_loop_count_f1.*/

[strategy pdr]
use sby
engine abc pdr
