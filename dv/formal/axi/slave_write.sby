# =============================================================================
# slave_write.sby : Tagged write beat through the AXI4 slave, two-lane build
# =============================================================================

[options]
# Neither abc pdr nor k-induction closed on the whole slave within the time
# budget, so the proof is bounded from reset. The depth is the deepest that
# fits the budget and runs three-beat write bursts from address to response.
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D CHECK_WRITE --top ils_slave_formal -G LANES=2 -G DMEM_WORDS=256 -G AXI_DATA_W=128 ils_pkg.sv ils_axi_pkg.sv ils_fifo.sv ils_axi_burst.sv ils_axi_decode.sv ils_axi_wr_beat.sv ils_axi_rd_beat.sv ils_axi_slave.sv ils_bank_arb.sv ils_slave_formal.sv
prep -top ils_slave_formal

[files]
ils_pkg.sv           @RTL@/ils_pkg.sv
ils_axi_pkg.sv       @RTL@/ils_axi_pkg.sv
ils_fifo.sv          @RTL@/ils_fifo.sv
ils_axi_burst.sv     @RTL@/ils_axi_burst.sv
ils_axi_decode.sv    @RTL@/ils_axi_decode.sv
ils_axi_wr_beat.sv   @RTL@/ils_axi_wr_beat.sv
ils_axi_rd_beat.sv   @RTL@/ils_axi_rd_beat.sv
ils_axi_slave.sv     @RTL@/ils_axi_slave.sv
ils_bank_arb.sv      @RTL@/ils_bank_arb.sv
ils_slave_formal.sv  @HARNESS@/ils_slave_formal.sv
