# =============================================================================
# slot.sby : Channel buffer slot ownership, ingress and buffer
# =============================================================================

[options]
# Unbounded: k-induction closes at depth 1 over the helper invariants of the
# harness, so the proof holds in every reachable state.
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top ils_mmse_slot_formal ils_mmse_pkg.sv ils_fifo.sv ils_ram_sp.sv ils_mmse_chan.sv ils_mmse_hbuf.sv ils_mmse_slot_formal.sv
hierarchy -top ils_mmse_slot_formal
# The slot RAMs hold data only, and no property reads it.
cutpoint w:u_hbuf.g_slot*.u_ram.rdata
prep -top ils_mmse_slot_formal
memory_map
opt -fast

[files]
ils_mmse_pkg.sv          @RTL@/ils_mmse_pkg.sv
ils_fifo.sv              @RTL@/ils_fifo.sv
ils_ram_sp.sv            @RTL@/ils_ram_sp.sv
ils_mmse_chan.sv         @RTL@/ils_mmse_chan.sv
ils_mmse_hbuf.sv         @RTL@/ils_mmse_hbuf.sv
ils_mmse_slot_formal.sv  @HARNESS@/ils_mmse_slot_formal.sv
