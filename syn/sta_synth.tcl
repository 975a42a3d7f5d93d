# =============================================================================
# sta_synth.tcl : Slow-corner timing of the synthesized netlist by unit
# =============================================================================

foreach name {SYNTH_LIB_FILES SYNTH_NETLIST SYNTH_SDC SYNTH_STAT SYNTH_REPORT_DIR} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    error "sta_synth: $name is not set"
  }
}

set report_dir $::env(SYNTH_REPORT_DIR)
file mkdir $report_dir

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# Liberty timing groups on output pins are a known quirk of the ASAP7 files
suppress_msg 1212

foreach lib $::env(SYNTH_LIB_FILES) {
  read_liberty $lib
}
# SYNTH_TOP picks the block, the core by default
set top ils_vdsp
if { [info exists ::env(SYNTH_TOP)] && $::env(SYNTH_TOP) ne "" } {
  set top $::env(SYNTH_TOP)
}

read_verilog $::env(SYNTH_NETLIST)
link_design $top
read_sdc $::env(SYNTH_SDC)

# Every register must see the clock
check_setup -verbose -no_clock -generated_clocks > $report_dir/check_setup.rpt
if { [file size $report_dir/check_setup.rpt] > 0 } {
  error "sta_synth: unclocked registers, see $report_dir/check_setup.rpt"
}

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# Patterns match pin names (u_lane/...) and module names from synthesis
# (ils_fma$ils_vdsp.g_lane[0].u_lane.g_slot[0]...). First match wins, so
# the units inside the lane come before the lane.
set core_rules {
  fma      {u_lane[./].*u_fma}
  cmac     {u_lane[./].*u_cmac}
  sfu      {u_lane[./].*u_sfu}
  vrf      {u_lane[./].*(u_vrf|u_acc)}
  lsu_dmem {u_lane[./].*(u_lsu|u_dmem)}
  lane     {(u_lane[./]|^ils_lane$)}
  issue    {(^|[./$])u_issue([./]|$)}
  fetch    {(^|[./$])(u_fetch|u_pmem)([./]|$)}
  permute  {(^|[./$])u_permute([./]|$)}
  axi      {(^|[./$])u_axi_slave([./]|$)}
  bank_arb {(^|[./$])u_bank_arb([./]|$)}
  csr      {(^|[./$])(u_csr|u_debug)([./]|$)}
}
set mmse_rules {
  chan     {(^|[./$])u_chan([./]|$)}
  hbuf     {(^|[./$])u_hbuf([./]|$)}
  gram     {(^|[./$])u_gram([./]|$)}
  inv      {(^|[./$])u_inv([./]|$)}
  weight   {(^|[./$])u_weight([./]|$)}
  apply    {(^|[./$])u_apply([./]|$)}
  csr      {(^|[./$])u_csr([./]|$)}
}
# A unit of the MMSE block synthesized alone is one unit
if { $top eq "ils_mmse" } {
  set unit_rules $mmse_rules
} elseif { [regexp {^ils_mmse_(.*)$} $top -> alone] } {
  set unit_rules [list $alone {.*}]
} else {
  set unit_rules $core_rules
}
set units [concat [dict keys $unit_rules] top]

proc unit_of { name } {
  foreach {unit pattern} $::unit_rules {
    if { [regexp -- $pattern $name] } {
      return $unit
    }
  }
  return top
}

# -----------------------------------------------------------------------------
# Reset copies
# -----------------------------------------------------------------------------

# Each unit instance, inside a lane or not, takes its reset from its own copy
# of the synchronizer's last stage, and each lane's control flops take one
# more. Every path from a copy is false here: before placement a copy drives
# every reset pin of its unit over one unbuffered net, so no figure of this
# run would describe it. make synth-timing-reset times each copy up to its
# unit's rst_n port at WC and BC, and times the lanes' control flops for
# recovery and removal in the same run. A unit's layout run times the rest
# from its port (reset tree, recovery, removal and the ready outputs); the
# units without a full-size layout are listed in the README's known issues.
# Recovery and removal stay on for every other asynchronous pin, and the
# paths from the first stage to the copies are timed.
set reset_copies {}
foreach cell [all_registers -cells] {
  if { [regexp {(^|[./])u_rst_sync[./]g_copy\[[0-9]+\]} [get_full_name $cell]] } {
    lappend reset_copies $cell
  }
}
if { $top eq "ils_vdsp" || $top eq "ils_mmse" } {
  if { [llength $reset_copies] == 0 } {
    error "sta_synth: no reset copies (u_rst_sync.g_copy) in $top"
  }
  set_false_path -from $reset_copies
}

# -----------------------------------------------------------------------------
# Endpoints
# -----------------------------------------------------------------------------

# Flop data pins, memory macro inputs and output ports are the endpoints.
set endpoint_pins [all_registers -edge_triggered -data_pins]
foreach macro [get_cells -hierarchical -filter "ref_name =~ fakeram*"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if { [get_property $pin lib_pin_name] eq "clk" } {
      continue
    }
    lappend endpoint_pins $pin
  }
}

dict set unit_pins io [all_outputs]
foreach unit $units {
  dict set unit_pins $unit {}
}
foreach pin $endpoint_pins {
  dict lappend unit_pins [unit_of [get_full_name $pin]] $pin
}

set groups {}
foreach unit [concat $units io] {
  set pins [dict get $unit_pins $unit]
  if { [llength $pins] > 0 } {
    group_path -name $unit -to $pins
    lappend groups $unit
  }
}

# -----------------------------------------------------------------------------
# Path records
# -----------------------------------------------------------------------------

# A search frees the path ends of the one before, so each path end is copied
# into a record straight away.

proc instance_name { pin } {
  if { [get_property $pin is_port] } {
    return "port [get_full_name $pin]"
  }
  return [get_full_name [get_cells -of_objects $pin]]
}

# Lanes are identical, so lane and bit indices are folded in the key.
proc path_key { path_end } {
  set key "[instance_name [get_property $path_end startpoint]]>[instance_name [get_property $path_end endpoint]]"
  regsub -all {\\?\[[0-9]+\\?\]} $key {} key
  return $key
}

proc path_record { unit path_end key } {
  set points [get_property $path_end points]
  set start  [get_property $path_end startpoint]
  set end    [get_property $path_end endpoint]

  # cells on the path, less the launching flop
  set levels 0
  set signals {}
  foreach point $points {
    set pin [get_property $point pin]
    if { [get_property $pin direction] ne "output" || [get_property $pin is_port] } {
      continue
    }
    incr levels
    set net [get_full_name [get_nets -of_objects $pin]]
    if { [regexp {(^|/)_[0-9]+_(\[[0-9]+\])?$} $net] } {
      continue
    }
    regsub -all {\\?\[[0-9]+\\?\]} $net {} net
    if { [lsearch -exact $signals $net] < 0 } {
      lappend signals $net
    }
  }
  if { ![get_property $start is_port] } {
    incr levels -1
  }

  return [dict create \
    unit    $unit \
    slack   [get_property $path_end slack] \
    arrival [get_property [lindex $points end] arrival] \
    levels  $levels \
    start   [instance_name $start] \
    end     [instance_name $end] \
    pins    "[get_full_name $start] -> [get_full_name $end]" \
    signals $signals \
    key     $key]
}

proc record_line { record } {
  return [format "%-8s %9.1f %4d  %s -> %s" [dict get $record unit] \
    [dict get $record slack] [dict get $record levels] \
    [dict get $record start] [dict get $record end]]
}

# -----------------------------------------------------------------------------
# Cell counts
# -----------------------------------------------------------------------------

foreach unit $units {
  dict set unit_cells $unit 0
}
if { $top eq "ils_vdsp" } {
  # Local cell counts per module from the synthesis statistics. Modules
  # below the flow's keep size are flattened into their parent and counted
  # there.
  set stat [open $::env(SYNTH_STAT) r]
  set module ""
  while { [gets $stat line] >= 0 } {
    if { [regexp {^=== (.*) ===$} $line -> name] } {
      set module [string trimleft $name "\\"]
      if { $module eq "design hierarchy" } {
        break
      }
      continue
    }
    if { $module eq "" } {
      continue
    }
    if { [regexp {^\s+([0-9]+)\s+\S+\s+cells$} $line -> count] } {
      dict incr unit_cells [unit_of $module] $count
    }
  }
  close $stat
  if { [dict get $unit_cells lane] == 0 } {
    error "sta_synth: no ils_lane module in $::env(SYNTH_STAT)"
  }
} else {
  # Shared modules serve several units, so the MMSE block counts leaf cells
  # by instance path.
  foreach cell [get_cells -hierarchical *] {
    if { ![get_property $cell is_hierarchical] } {
      dict incr unit_cells [unit_of [get_full_name $cell]]
    }
  }
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

set summary [open $report_dir/summary.txt w]

puts $summary [format "Worst setup slack     %9.1f ps" [worst_slack -max]]
puts $summary [format "Total negative slack  %9.1f ps" [total_negative_slack -max]]
puts $summary ""

# lane units count once, for one of the identical lanes
if { $top eq "ils_vdsp" } {
  puts $summary "Cells per unit, lane units for one lane, memory macros included"
} else {
  puts $summary "Cells per unit, memory macros included"
}
puts $summary [format "%-8s %9s" unit cells]
foreach unit $units {
  puts $summary [format "%-8s %9d" $unit [dict get $unit_cells $unit]]
}
puts $summary ""

# worst path and failing endpoints per unit
puts $summary "Worst path per unit"
puts $summary [format "%-8s %9s %9s %9s %4s  %s" unit endpoints failing "slack/ps" lvls "start -> end"]
set records {}
foreach unit $groups {
  set failing [llength [find_timing_paths -path_delay max -path_group $unit \
    -group_path_count 100000000 -endpoint_path_count 1 -slack_max 0]]

  # Row, lane and bit indices fold many path ends into one key, so path ends
  # are read until the unit has ten distinct paths.
  set unit_records {}
  set unit_keys {}
  foreach path_end [find_timing_paths -path_delay max -path_group $unit \
      -group_path_count 20000 -endpoint_path_count 1 -sort_by_slack] {
    set key [path_key $path_end]
    if { [dict exists $unit_keys $key] } {
      continue
    }
    dict set unit_keys $key 1
    lappend unit_records [path_record $unit $path_end $key]
    if { [llength $unit_records] == 10 } {
      break
    }
  }
  if { [llength $unit_records] == 0 } {
    error "sta_synth: no constrained path ends in unit $unit"
  }
  set worst [lindex $unit_records 0]
  puts $summary [format "%-8s %9d %9d %9.1f %4d  %s -> %s" $unit \
    [llength [dict get $unit_pins $unit]] $failing [dict get $worst slack] \
    [dict get $worst levels] [dict get $worst start] [dict get $worst end]]
  set records [concat $records $unit_records]

  report_checks -path_delay max -path_group $unit -group_path_count 1 \
    -fields {fanout input_pin net} -digits 1 > $report_dir/worst_$unit.rpt
}
puts $summary ""

# ten worst distinct paths
puts $summary "Ten worst paths, lane and bit indices folded"
puts $summary [format "%-8s %9s %4s  %s" unit "slack/ps" lvls "start -> end"]
set seen {}
set shown 0
set order {}
foreach record $records {
  lappend order [list [dict get $record slack] $record]
}
foreach entry [lsort -real -index 0 $order] {
  set record [lindex $entry 1]
  if { [dict exists $seen [dict get $record key]] } {
    continue
  }
  dict set seen [dict get $record key] 1
  puts $summary [record_line $record]
  puts $summary "         pins     [dict get $record pins]"
  puts $summary "         arrival  [format %.1f [dict get $record arrival]] ps"
  puts $summary "         signals  [join [dict get $record signals] { }]"
  incr shown
  if { $shown == 10 } {
    break
  }
}
close $summary

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout input_pin net} -digits 1 > $report_dir/paths_by_group.rpt

puts [exec cat $report_dir/summary.txt]

# A unit without endpoints would leave its row out of the tables.
set missing {}
foreach unit [dict keys $unit_rules] {
  if { [lsearch -exact $groups $unit] < 0 } {
    lappend missing $unit
  }
}
if { [llength $missing] > 0 } {
  error "sta_synth: no endpoints in units $missing"
}
