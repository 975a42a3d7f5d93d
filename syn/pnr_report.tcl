# =============================================================================
# pnr_report.tcl : Size, routing and slack by corner of the layout
# =============================================================================

# The flow runs this after its final report, with the routed design, the
# extracted parasitics and every corner loaded.

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------

set physical_only [find_physical_only_masters]
set cells       0
set cell_area   0.0
set macros      0
set macro_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}

set die [$block getDieArea]
set die_width  [expr { double([$die dx]) / $dbu }]
set die_height [expr { double([$die dy]) / $dbu }]

puts $report "design [$block getName]"
puts $report [format "cells %d area %.1f" $cells $cell_area]
puts $report [format "macros %d area %.1f" $macros $macro_area]
puts $report [format "die %.1f x %.1f" $die_width $die_height]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  set wire [$net getWire]
  if { $wire eq "NULL" || $wire eq "" } {
    incr unrouted
    puts "pnr_report: unrouted net [$net getName]"
  }
}
puts $report "nets $nets unrouted $unrouted"

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

foreach clock [all_clocks] {
  puts $report [format "clock %s period %.1f" [get_name $clock] [get_property $clock period]]
}

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold  [sta::worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]

  set paths $::env(REPORTS_DIR)/6_paths_$corner.rpt
  report_checks -path_delay max -scenes $corner -fields {fanout} -format full_clock_expanded > $paths
  report_checks -path_delay min -scenes $corner -fields {fanout} -format full_clock_expanded >> $paths
}

close $report
puts "pnr_report: wrote $report_file"
