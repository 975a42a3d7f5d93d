# =============================================================================
# slave_read_flow.sby : Read queues and credits of the AXI4 slave, two-lane build
# =============================================================================

[options]
# The flow invariants of the harness are inductive on their own, so one
# step of induction closes the proof for every reachable state.
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D READ_FLOW --top ils_slave_formal -G LANES=2 -G DMEM_WORDS=256 -G AXI_DATA_W=128 ils_pkg.sv ils_axi_pkg.sv ils_fifo.sv ils_axi_burst.sv ils_axi_decode.sv ils_axi_wr_beat.sv ils_axi_rd_beat.sv ils_axi_slave.sv ils_bank_arb.sv ils_slave_formal.sv
prep -top ils_slave_formal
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
ils_slave_formal.sv         @HARNESS@/ils_slave_formal.sv
ils_slave_formal_bench.svh  @HARNESS@/ils_slave_formal_bench.svh
