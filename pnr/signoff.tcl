# Sign-off figures of the routed design, one per line

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

# TIMING
foreach corner $::env(CORNERS) {
  puts $report "setup_slack $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "hold_slack $corner [format %.1f [worst_slack -min -corner $corner]]"
}

# CELLS
# Fill, decap and tap cells are left out of the count and the area.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP} || [string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area_um2 [format %.1f $area]"

# ROUTING
# A signal net with more than one terminal and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report

# DRC
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt
