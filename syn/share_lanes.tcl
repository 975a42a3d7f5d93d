# =============================================================================
# share_lanes.tcl : Point every lane instance at one lane module
# =============================================================================

# The slang frontend elaborates one module per lane instance. The lanes differ
# only in their lane_index port, so all instances are mapped onto the first
# lane's module, which is renamed ils_lane and synthesized once.

proc module_list { pattern } {
  return [lsort -dictionary [split [string trim \
    [tee -q -s result.string select -list-mod $pattern]] "\n"]]
}

set lane_modules [module_list ils_lane*]
if { [llength $lane_modules] == 0 } {
  error "share_lanes: no ils_lane module after elaboration"
}

set first_lane [lindex $lane_modules 0]
foreach lane_module [lrange $lane_modules 1 end] {
  chtype -map $lane_module $first_lane
}

# drop the unused copies
hierarchy -top $::env(DESIGN_NAME)

# Tcl has its own rename, so the Yosys command is called explicitly
yosys rename $first_lane ils_lane
chtype -map $first_lane ils_lane
hierarchy -check -top $::env(DESIGN_NAME)

puts "share_lanes: [llength $lane_modules] lane instances share module ils_lane"
