# =============================================================================
# m85.eqy : Entry bank write address with a changed idle value
# =============================================================================

# The fault changes the write address only in cycles when the bank write
# enable is low. The 64x64 register-file macro is replaced here by a stand-in
# that keeps its own write enable, address and data in registers loaded only
# while wen_in is high. The macro writes only while wen_in is high, so equal
# stand-in registers mean equal writes to the macro. Its read port returns
# the last write, which keeps the read data a function of matched state.

[gold]
read_slang -D SYNTHESIS --top ils_mmse_inv_file gold/rtl/ils_pkg.sv gold/rtl/ils_mmse_pkg.sv gold/rtl/ils_mmse_inv_pkg.sv gold/dv/mutants/eqy/m85_macro.sv gold/rtl/ils_ram_rf.sv gold/rtl/ils_mmse_inv_file.sv
prep -flatten -top ils_mmse_inv_file
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top ils_mmse_inv_file gate/rtl/ils_pkg.sv gate/rtl/ils_mmse_pkg.sv gate/rtl/ils_mmse_inv_pkg.sv gold/dv/mutants/eqy/m85_macro.sv gate/rtl/ils_ram_rf.sv gate/rtl/ils_mmse_inv_file.sv
prep -flatten -top ils_mmse_inv_file
memory_map
opt_clean

# The bank write addresses differ while the enable is low. The enables stay
# unmatched too, so that each stand-in register's partition keeps the enable
# logic beside the address logic instead of a free enable input.
[match ils_mmse_inv_file]
gold-nomatch cb_waddr*
gold-nomatch cb_we*
gold-nomatch *u_macro.wen_in
gold-nomatch *u_cb.we
gold-nomatch *u_macro.waddr_in
gold-nomatch *u_cb.waddr
gate-nomatch cb_waddr*
gate-nomatch cb_we*
gate-nomatch *u_macro.wen_in
gate-nomatch *u_cb.we
gate-nomatch *u_macro.waddr_in
gate-nomatch *u_cb.waddr

# The ports of the register-file wrappers and of the stand-ins only rename
# nets of the level above, so they stay unmatched as well. Their logic then
# goes into the partitions of the stand-in registers and the read data, and
# the proof runs about a third as many partitions, each through its own sby.
gold-nomatch /.*u_(cb|lx|mn|r)\.(clk|rst_n|unused_rst_n|we|waddr|wdata|re|raddr|rdata)$/
gold-nomatch /.*u_macro\.(rclk|wclk|ren_in|raddr_in|wdata_in)$/
gate-nomatch /.*u_(cb|lx|mn|r)\.(clk|rst_n|unused_rst_n|we|waddr|wdata|re|raddr|rdata)$/
gate-nomatch /.*u_macro\.(rclk|wclk|ren_in|raddr_in|wdata_in)$/

[collect ils_mmse_inv_file]
join *

[strategy sby]
use sby
engine smtbmc yices
depth 2
