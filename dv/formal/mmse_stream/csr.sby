# =============================================================================
# csr.sby : MMSE register port responses, order and bound
# =============================================================================

[options]
# Unbounded: abc pdr proves every property in every reachable state.
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ils_mmse_csr_formal ils_mmse_pkg.sv ils_mmse_csr.sv ils_mmse_csr_formal.sv
prep -top ils_mmse_csr_formal

[files]
ils_mmse_pkg.sv         @RTL@/ils_mmse_pkg.sv
ils_mmse_csr.sv         @RTL@/ils_mmse_csr.sv
ils_mmse_csr_formal.sv  @HARNESS@/ils_mmse_csr_formal.sv
