# =============================================================================
# apply.sby : Apply unit weight banks and beat conservation
# =============================================================================

[tasks]
bank
beats
cover

[options]
bank: mode prove
bank: depth 2
beats: mode bmc
beats: depth 24
cover: mode cover
cover: depth 40

[engines]
bank: smtbmc yices
beats: smtbmc bitwuzla
cover: smtbmc yices

[script]
bank: read_slang -D FORMAL --top ils_mmse_apply_formal -G GROUP=1 --blackboxed-module ils_mmse_apply_row -f files.f
beats: read_slang -D FORMAL --top ils_mmse_apply_formal -G GROUP=2 --blackboxed-module ils_mmse_apply_row -f files.f
cover: read_slang -D FORMAL --top ils_mmse_apply_formal -G GROUP=3 --blackboxed-module ils_mmse_apply_row -f files.f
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

[file files.f]
ils_mmse_pkg.sv
ils_fifo.sv
ils_mmse_skid.sv
ils_mmse_apply_bank.sv
ils_mmse_apply_row.sv
ils_mmse_apply_issue.sv
ils_mmse_apply_info.sv
ils_mmse_apply.sv
ils_mmse_apply_formal.sv
