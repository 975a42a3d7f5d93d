# =============================================================================
# reset_synth.tcl : Top level and lanes with every unit as a black box
# =============================================================================

yosys -import

foreach name {RESET_TOP RESET_FILE_LIST RESET_UNITS RESET_LIBS RESET_DFF_LIB RESET_NETLIST \
              RESET_SHARED_LIST} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    error "reset_synth: $name is not set"
  }
}
set top $::env(RESET_TOP)

# Units without a reset port are black boxes too. A shared module (the lane)
# is elaborated, and its own flops share one reset copy.
set black_boxes $::env(RESET_UNITS)
if { [info exists ::env(RESET_NO_RESET_UNITS)] } {
  lappend black_boxes {*}$::env(RESET_NO_RESET_UNITS)
}
set shared {}
if { [info exists ::env(RESET_SHARED)] } {
  set shared $::env(RESET_SHARED)
}

set dont_use {}
if { [info exists ::env(RESET_DONT_USE)] } {
  foreach cell $::env(RESET_DONT_USE) {
    lappend dont_use -dont_use $cell
  }
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# Cell views of the standard cells and memory macros, which the frontend and
# the mapped netlist check need
foreach lib $::env(RESET_LIBS) {
  read_liberty -lib $lib
}

set slang_args [list -D SYNTHESIS -f $::env(RESET_FILE_LIST) --top $top]
if { [info exists ::env(RESET_PARAMS)] } {
  foreach param $::env(RESET_PARAMS) {
    lappend slang_args -G $param
  }
}
foreach unit $black_boxes {
  lappend slang_args --blackboxed-module $unit
}

# The frontend flattens the shared instances, so a first elaboration with
# them as black boxes names them for the timing run.
set shared_list [open $::env(RESET_SHARED_LIST) w]
if { [llength $shared] > 0 } {
  design -push-copy
  set shared_args $slang_args
  foreach module $shared {
    lappend shared_args --blackboxed-module $module
  }
  read_slang {*}$shared_args
  foreach module $shared {
    set cells [tee -q -s result.string select -list t:$module]
    set count 0
    foreach line [split $cells "\n"] {
      if { [regexp "^$top/(\\S+)\$" [string trim $line] match instance] } {
        puts $shared_list "$module $instance"
        incr count
      }
    }
    if { $count == 0 } {
      error "reset_synth: no instance of $module in $top"
    }
  }
  design -pop
}
close $shared_list

read_slang {*}$slang_args
hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------

# Flops are named after the register they hold, as in the flow's synthesis.
# Tcl has its own rename, so the Yosys command is called explicitly.
synth -flatten -top $top
yosys rename -wire
dfflibmap -liberty $::env(RESET_DFF_LIB) {*}$dont_use
opt

set abc_libs {}
foreach lib $::env(RESET_LIBS) {
  lappend abc_libs -liberty $lib
}
abc {*}$abc_libs {*}$dont_use
opt_clean -purge
check -assert -mapped

# The OpenSTA reader takes no parameter lists, and a black box needs none, so
# the parameters of every unit instance are dropped.
foreach unit $black_boxes {
  set cells [tee -q -s result.string dump t:$unit]
  foreach {match name} [regexp -all -inline -line {^\s*parameter \\(\S+) } $cells] {
    setparam -unset $name t:$unit
  }
}

write_verilog -noattr $::env(RESET_NETLIST)
