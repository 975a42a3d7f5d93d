# =============================================================================
# slave_read.sby : Chosen read beat through the AXI4 slave, two-lane build
# =============================================================================

[options]
# Unbounded: k-induction with smtbmc bitwuzla closes at induction depth 1
# over the read flow invariants and the place and contents of the chosen
# beat, so it covers every beat of the first 2^64 read bursts after reset,
# whatever their length.
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top ils_slave_rd_formal -G LANES=2 -G DMEM_WORDS=256 -G AXI_DATA_W=128 ils_pkg.sv ils_axi_pkg.sv ils_fifo.sv ils_axi_burst.sv ils_axi_decode.sv ils_axi_wr_beat.sv ils_axi_rd_beat.sv ils_axi_slave.sv ils_bank_arb.sv ils_slave_rd_formal.sv
prep -top ils_slave_rd_formal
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
ils_slave_rd_formal.sv      @HARNESS@/ils_slave_rd_formal.sv
ils_slave_formal_bench.svh  @HARNESS@/ils_slave_formal_bench.svh
