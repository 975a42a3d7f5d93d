# =============================================================================
# slave_write.sby : Chosen write beat through the AXI4 slave, two-lane build
# =============================================================================

[options]
# The proof is unbounded. The harness invariants are inductive together with
# the properties, so smtbmc closes it by k-induction at depth 1. Bitwuzla
# is used because it solved the owed-beat invariants about ten times faster
# than yices.
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top ils_slave_wr_formal -G LANES=2 -G DMEM_WORDS=256 -G AXI_DATA_W=128 ils_pkg.sv ils_axi_pkg.sv ils_fifo.sv ils_axi_burst.sv ils_axi_decode.sv ils_axi_wr_beat.sv ils_axi_rd_beat.sv ils_axi_slave.sv ils_bank_arb.sv ils_slave_wr_formal.sv
prep -top ils_slave_wr_formal
memory_map
opt -fast

[files]
ils_pkg.sv                  @RTL@/ils_pkg.sv
ils_axi_pkg.sv              @RTL@/ils_axi_pkg.sv
ils_fifo.sv                 @RTL@/ils_fifo.sv
ils_axi_burst.sv            @RTL@/ils_axi_burst.sv
ils_axi_decode.sv           @RTL@/ils_axi_decode.sv
ils_axi_wr_beat.sv          @RTL@/ils_axi_wr_beat.sv
ils_axi_rd_beat.sv          @RTL@/ils_axi_rd_beat.sv
ils_axi_slave.sv            @RTL@/ils_axi_slave.sv
ils_bank_arb.sv             @RTL@/ils_bank_arb.sv
ils_slave_wr_formal.sv      @HARNESS@/ils_slave_wr_formal.sv
ils_slave_formal_bench.svh  @HARNESS@/ils_slave_formal_bench.svh
