# =============================================================================
# apply.sby : Apply unit weight banks and beat conservation
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ils_mmse_apply_formal --blackboxed-module ils_mmse_apply_row ils_mmse_pkg.sv ils_fifo.sv ils_mmse_skid.sv ils_mmse_apply_bank.sv ils_mmse_apply_row.sv ils_mmse_apply_issue.sv ils_mmse_apply_info.sv ils_mmse_apply.sv ils_mmse_apply_formal.sv
cutpoint -blackbox
prep -top ils_mmse_apply_formal
memory_map
opt -full

[files]
ils_mmse_pkg.sv           @RTL@/ils_mmse_pkg.sv
ils_fifo.sv               @RTL@/ils_fifo.sv
ils_mmse_skid.sv          @RTL@/ils_mmse_skid.sv
ils_mmse_apply_bank.sv    @RTL@/ils_mmse_apply_bank.sv
ils_mmse_apply_row.sv     @RTL@/ils_mmse_apply_row.sv
ils_mmse_apply_issue.sv   @RTL@/ils_mmse_apply_issue.sv
ils_mmse_apply_info.sv    @RTL@/ils_mmse_apply_info.sv
ils_mmse_apply.sv         @RTL@/ils_mmse_apply.sv
ils_mmse_apply_formal.sv  @HARNESS@/ils_mmse_apply_formal.sv
