# =============================================================================
# sta_reset.tcl : Reset distribution timing at the slow and fast corners
# =============================================================================

foreach name {RESET_TOP RESET_UNITS RESET_SHARED_LIST RESET_NETLIST RESET_SDC RESET_WC_LIBS \
              RESET_BC_LIBS RESET_REPORT} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    error "sta_reset: $name is not set"
  }
}
set top $::env(RESET_TOP)

set no_reset_units {}
if { [info exists ::env(RESET_NO_RESET_UNITS)] } {
  set no_reset_units $::env(RESET_NO_RESET_UNITS)
}

# Instances of the shared modules (the lanes), one "module instance" a line
set shared_instances {}
set shared_modules {}
set shared_module [dict create]
set shared_count [dict create]
set shared_file [open $::env(RESET_SHARED_LIST)]
foreach line [split [read $shared_file] "\n"] {
  if { [string trim $line] eq "" } {
    continue
  }
  if { ![regexp {^(\S+) (\S+)$} $line match module instance] } {
    error "sta_reset: unparsed line '$line' in $::env(RESET_SHARED_LIST)"
  }
  lappend shared_instances $instance
  dict set shared_module $instance $module
  if { $module ni $shared_modules } {
    lappend shared_modules $module
    dict set shared_count $module instances 0
    dict set shared_count $module units 0
    dict set shared_count $module flops 0
  }
  dict with shared_count $module {
    incr instances
  }
}
close $shared_file

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# Liberty timing groups on output pins are a known quirk of the ASAP7 files
suppress_msg 1212

set corners {WC BC}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(RESET_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}

# Every unit is a black box, so only the synchronizer, its copies, the top
# level glue and the glue of each lane are left.
read_verilog $::env(RESET_NETLIST)
link_design $top
read_sdc $::env(RESET_SDC)

foreach name {clk_period io_max_ratio io_min_delay} {
  if { ![info exists ::$name] } {
    error "sta_reset: $::env(RESET_SDC) sets no $name"
  }
}

# -----------------------------------------------------------------------------
# Distribution
# -----------------------------------------------------------------------------

# The register behind a pin, through buffers and inverters
proc driving_register { pin } {
  for {set depth 0} {$depth < 8} {incr depth} {
    set net [get_nets -of_objects $pin]
    set driver [get_pins -of_objects $net -filter "direction == output"]
    if { [llength $driver] != 1 } {
      return ""
    }
    set cell [get_cells -of_objects $driver]
    if { [info exists ::register_cell([get_full_name $cell])] } {
      return [get_full_name $cell]
    }
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    if { [llength $inputs] != 1 } {
      return ""
    }
    set pin $inputs
  }
  return ""
}

# The reset domain of a unit or flop: the shared instance that holds it,
# otherwise the given default
proc reset_owner { name default } {
  foreach instance $::shared_instances {
    if { [string first "$instance." $name] == 0 } {
      return $instance
    }
  }
  return $default
}

# Each copy serves exactly one owner, and each owner takes exactly one copy.
proc claim_copy { copy owner what } {
  if { [dict exists $::copy_owner $copy] && [dict get $::copy_owner $copy] ne $owner } {
    error "sta_reset: $what shares $copy with [dict get $::copy_owner $copy]"
  }
  if { [dict exists $::owner_copy $owner] && [dict get $::owner_copy $owner] ne $copy } {
    error "sta_reset: $what takes $copy, but the rest of $owner takes\
      [dict get $::owner_copy $owner]"
  }
  dict set ::copy_owner $copy $owner
  dict set ::owner_copy $owner $copy
}

set copies {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set register_cell($name) $cell
  if { [regexp {^u_rst_sync[./]g_copy\[[0-9]+\]} $name] } {
    lappend copies $name
  }
}
if { [llength $copies] == 0 } {
  error "sta_reset: no reset copies (u_rst_sync.g_copy) in the netlist"
}

# Every unit instance, in a lane or not, takes its reset from a copy of its
# own.
set unit_pins {}
set copy_owner [dict create]
set owner_copy [dict create]
foreach module $::env(RESET_UNITS) {
  set cells [get_cells -quiet -filter "ref_name == $module" *]
  if { [llength $cells] == 0 } {
    error "sta_reset: no instance of $module in the netlist"
  }
  foreach cell $cells {
    set unit [get_full_name $cell]
    set pin [get_pins -quiet -of_objects $cell -filter "name == rst_n"]
    if { [llength $pin] != 1 } {
      error "sta_reset: unit $unit has no rst_n pin"
    }
    set copy [driving_register $pin]
    if { $copy ni $copies } {
      error "sta_reset: rst_n of $unit is not driven by a reset copy"
    }
    claim_copy $copy $unit $unit
    set lane [reset_owner $unit ""]
    if { $lane ne "" } {
      dict with shared_count [dict get $shared_module $lane] {
        incr units
      }
    }
    lappend unit_pins $pin
  }
}

# A unit listed without a reset must have no reset port.
foreach module $no_reset_units {
  set cells [get_cells -quiet -filter "ref_name == $module" *]
  if { [llength $cells] == 0 } {
    error "sta_reset: no instance of $module in the netlist"
  }
  foreach cell $cells {
    if { [llength [get_pins -quiet -of_objects $cell -filter "name == rst_n"]] > 0 } {
      error "sta_reset: [get_full_name $cell] has an rst_n pin but is listed without a reset"
    }
  }
}

# The flops of the top level take theirs from a copy that no unit uses, and
# the flops of each lane from one copy of the lane's own. The reader ties unused set and
# clear pins to its constant nets (one_, zero_).
set async_pins {}
set async_pin_objects {}
set top_async_pins 0
foreach pin [all_registers -async_pins] {
  set cell [get_full_name [get_cells -of_objects $pin]]
  set net [get_full_name [get_nets -of_objects $pin]]
  if { [regexp {^u_rst_sync[./]} $cell] || $net in {one_ zero_} } {
    continue
  }
  set name [get_full_name $pin]
  set source [driving_register $pin]
  if { $source ni $copies } {
    error "sta_reset: $name is not reset by a copy"
  }
  set owner [reset_owner $cell top]
  claim_copy $source $owner $name
  if { $owner eq "top" } {
    incr top_async_pins
  } else {
    dict with shared_count [dict get $shared_module $owner] {
      incr flops
    }
  }
  lappend async_pins $name
  lappend async_pin_objects $pin
}
foreach copy $copies {
  if { ![dict exists $copy_owner $copy] } {
    error "sta_reset: $copy drives no unit and no flop"
  }
}
foreach instance $shared_instances {
  if { ![dict exists $owner_copy $instance] } {
    error "sta_reset: $instance has no unit or flop on a reset copy"
  }
}

# A unit assumes its reset at the port no later than the input budget after
# the clock edge and no earlier than the minimum input delay, as for every
# other input.
set_output_delay -max [expr {$clk_period * (1.0 - $io_max_ratio)}] -clock core_clock $unit_pins
set_output_delay -min [expr {-$io_min_delay}] -clock core_clock $unit_pins

# Every copy input, unit port and flop reset pin must be timed.
set copy_pin_objects {}
foreach copy $copies {
  lappend copy_pin_objects [get_pins -of_objects $register_cell($copy) -filter "name == D"]
}
set copy_pins [lmap pin $copy_pin_objects {get_full_name $pin}]

# Only these endpoints are counted. Data paths between the flops of the top
# level or of a lane are left to make synth-timing.
set required(data)  [concat $copy_pins [lmap pin $unit_pins {get_full_name $pin}]]
set required(async) $async_pins
foreach kind {data async} {
  foreach pin $required($kind) {
    set endpoint_kind($pin) $kind
  }
}

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

set checks {
  setup    max data
  hold     min data
  recovery max async
  removal  min async
}

set failed 0
set lines {}
foreach corner $corners {
  set row [format "%-6s" $corner]
  foreach {check delay kind} $checks {
    set worst ""
    set ends {}
    array unset checked
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
        -group_path_count 100000 -endpoint_path_count 1] {
      set pin [get_full_name [get_property $path_end endpoint]]
      if { ![info exists endpoint_kind($pin)] || $endpoint_kind($pin) ne $kind } {
        continue
      }
      set slack [get_property $path_end slack]
      if { ![string is double -strict $slack] || abs($slack) > 1.0e6 } {
        error "sta_reset: $corner $check slack '$slack' at $pin"
      }
      lappend ends $pin
      set checked($pin) 1
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
    }
    foreach pin $required($kind) {
      if { ![info exists checked($pin)] } {
        error "sta_reset: no $corner $check check at $pin"
      }
    }
    if { $worst eq "" } {
      append row [format " %9s %4d" - 0]
    } else {
      append row [format " %9.1f %4d" $worst [llength $ends]]
      if { $worst < 0 } {
        set failed 1
      }
    }
  }
  lappend lines $row
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

set report [open $::env(RESET_REPORT) w]
puts $report "Reset distribution of $top"
puts $report [format "%-24s %d" "Reset copies" [llength $copies]]
puts $report [format "%-24s %d" "Unit reset ports" [llength $unit_pins]]
puts $report [format "%-24s %d" "Top-level reset pins" $top_async_pins]
foreach module $shared_modules {
  dict with shared_count $module {
    puts $report [format "%-24s %d" "$module instances" $instances]
    puts $report [format "%-24s %d" "$module unit ports" $units]
    puts $report [format "%-24s %d" "$module reset pins" $flops]
  }
}
puts $report ""
puts $report "Worst slack in ps and checked endpoints by corner"
puts $report [format "%-6s %9s %4s %9s %4s %9s %4s %9s %4s" corner \
  setup ends hold ends recovery ends removal ends]
foreach line $lines {
  puts $report $line
}
close $report
puts [exec cat $::env(RESET_REPORT)]

foreach corner $corners {
  report_checks -path_delay min_max -corner $corner -group_path_count 4 \
    -to [concat $copy_pin_objects $unit_pins $async_pin_objects] \
    -fields {fanout net} -digits 1 > [file dirname $::env(RESET_REPORT)]/paths_$corner.rpt
}

if { $failed } {
  error "sta_reset: negative slack in the reset distribution of $top"
}
