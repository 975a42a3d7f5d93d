# =============================================================================
# arb_grant.sby : Grant bound of the sub-bank arbiter, two-lane build
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ils_arb_formal -G LANES=2 -G DMEM_WORDS=256 -G DMEM_MACRO=0 ils_pkg.sv ils_axi_pkg.sv ils_ram_sp.sv ils_dmem.sv ils_bank_arb.sv ils_arb_formal.sv
prep -top ils_arb_formal

[files]
ils_pkg.sv        @RTL@/ils_pkg.sv
ils_axi_pkg.sv    @RTL@/ils_axi_pkg.sv
ils_ram_sp.sv     @RTL@/ils_ram_sp.sv
ils_dmem.sv       @RTL@/ils_dmem.sv
ils_bank_arb.sv   @RTL@/ils_bank_arb.sv
ils_arb_formal.sv @HARNESS@/ils_arb_formal.sv
