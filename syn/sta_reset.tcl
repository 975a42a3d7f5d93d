# =============================================================================
# sta_reset.tcl : Reset distribution timing at the slow and fast corners
# =============================================================================

foreach name {RESET_TOP RESET_UNITS RESET_NETLIST RESET_SDC RESET_WC_LIBS RESET_BC_LIBS \
              RESET_REPORT} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    error "sta_reset: $name is not set"
  }
}
set top $::env(RESET_TOP)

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

# Every unit is a black box, so only the synchronizer, its copies and the top
# level glue are left.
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
    if { [lsearch -exact $::register_names [get_full_name $cell]] >= 0 } {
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

set register_names {}
set copies {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  lappend register_names $name
  set register_cell($name) $cell
  if { [regexp {^u_rst_sync[./]g_copy\[[0-9]+\]} $name] } {
    lappend copies $name
  }
}
if { [llength $copies] == 0 } {
  error "sta_reset: no reset copies (u_rst_sync.g_copy) in the netlist"
}

# Every unit takes its reset from a copy of its own.
set unit_pins {}
set copy_user [dict create]
foreach cell [get_cells *] {
  if { [lsearch -exact $::env(RESET_UNITS) [get_property $cell ref_name]] < 0 } {
    continue
  }
  set unit [get_full_name $cell]
  set pin [get_pins -quiet -of_objects $cell -filter "name == rst_n"]
  if { [llength $pin] != 1 } {
    error "sta_reset: unit $unit has no rst_n pin"
  }
  set copy [driving_register $pin]
  if { [lsearch -exact $copies $copy] < 0 } {
    error "sta_reset: rst_n of $unit is not driven by a reset copy"
  }
  if { [dict exists $copy_user $copy] } {
    error "sta_reset: $unit and [dict get $copy_user $copy] share $copy"
  }
  dict set copy_user $copy $unit
  lappend unit_pins $pin
}
foreach module $::env(RESET_UNITS) {
  if { [llength [get_cells -quiet -filter "ref_name == $module" *]] == 0 } {
    error "sta_reset: no instance of $module in the netlist"
  }
}

# The flops of the top level take theirs from a copy that no unit uses. The
# reader ties unused set and clear pins to its constant nets (one_, zero_).
set async_pins {}
foreach pin [all_registers -async_pins] {
  set cell [get_full_name [get_cells -of_objects $pin]]
  set net [get_full_name [get_nets -of_objects $pin]]
  if { [regexp {^u_rst_sync[./]} $cell] || $net in {one_ zero_} } {
    continue
  }
  set source [driving_register $pin]
  if { [lsearch -exact $copies $source] < 0 } {
    error "sta_reset: [get_full_name $pin] is not reset by a copy"
  }
  if { [dict exists $copy_user $source] && [dict get $copy_user $source] ne "top" } {
    error "sta_reset: [get_full_name $pin] shares $source with [dict get $copy_user $source]"
  }
  dict set copy_user $source top
  lappend async_pins [get_full_name $pin]
}
foreach copy $copies {
  if { ![dict exists $copy_user $copy] } {
    error "sta_reset: $copy drives no unit and no flop"
  }
}

# A unit assumes its reset at the port no later than the input budget after
# the clock edge and no earlier than the minimum input delay, as for every
# other input.
set_output_delay -max [expr {$clk_period * (1.0 - $io_max_ratio)}] -clock core_clock $unit_pins
set_output_delay -min [expr {-$io_min_delay}] -clock core_clock $unit_pins

# Every copy input, unit port and top-level reset pin must be timed.
set copy_pins {}
foreach copy $copies {
  lappend copy_pins [get_full_name [get_pins -of_objects $register_cell($copy) -filter "name == D"]]
}
set required(data)  [concat $copy_pins [lmap pin $unit_pins {get_full_name $pin}]]
set required(async) $async_pins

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
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
        -group_path_count 100000 -endpoint_path_count 1] {
      set pin [get_full_name [get_property $path_end endpoint]]
      set is_async [expr {[lsearch -exact $async_pins $pin] >= 0}]
      if { $is_async != ($kind eq "async") } {
        continue
      }
      set slack [get_property $path_end slack]
      if { ![string is double -strict $slack] || abs($slack) > 1.0e6 } {
        error "sta_reset: $corner $check slack '$slack' at $pin"
      }
      lappend ends $pin
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
    }
    foreach pin $required($kind) {
      if { [lsearch -exact $ends $pin] < 0 } {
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
puts $report [format "%-24s %d" "Top-level reset pins" [llength $async_pins]]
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
    -fields {fanout net} -digits 1 > [file dirname $::env(RESET_REPORT)]/paths_$corner.rpt
}

if { $failed } {
  error "sta_reset: negative slack in the reset distribution of $top"
}
