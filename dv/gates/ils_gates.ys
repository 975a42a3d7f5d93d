# =============================================================================
# ils_gates.ys : Generic gate netlist of the small build
# =============================================================================

hierarchy -check -top ils_vdsp
synth -flatten -top ils_vdsp -run begin:fine

# =============================================================================
# Gates with word flops
# =============================================================================

# Enables and synchronous resets become multiplexers in front of plain flops,
# as in a library without enable flops, so an unknown enable makes the flop
# unknown. The flops are not split into bits, because Icarus elaboration time
# grows with the square of the number of clocked processes.
opt -fast -full
memory_map
opt -full
dffunmap

# Cells made by one techmap call lie outside its selection, so arithmetic
# needs repeated calls until only gates and flops are left.
techmap t:$dff t:$adff %u %n
techmap t:$dff t:$adff %u %n
techmap t:$dff t:$adff %u %n
techmap t:$dff t:$adff %u %n
select -assert-none t:$* t:$_* %d t:$dff %d t:$adff %d
opt -fast -nodffe -nosdff
abc
opt -fast -nodffe -nosdff

select -assert-none t:$* t:$_* %d t:$dff %d t:$adff %d
select -assert-none t:$_*DFF* t:$_DLATCH* t:$_SR_*
hierarchy -check
check -assert

# Icarus also links every bit select of a vector into the vector's net, at a
# cost that grows with the square of the selects, and one lane bus is read
# 65,000 times. Internal vectors are therefore split into single-bit wires.
splitnets
