# =============================================================================
# ils_gates.ys : Generic gate netlist of the loaded build
# =============================================================================

hierarchy -check -top ils_vdsp
synth -flatten -top ils_vdsp
check -assert
