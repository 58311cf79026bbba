# figures read by syn/check_layout.py
set report [open $::env(REPORTS_DIR)/6_bn_layout.rpt w]

foreach corner $::env(CORNERS) {
  foreach {side flag} {setup -max hold -min} {
    puts $report [format "slack %s %s wns %.3f tns %.3f" $corner $side \
      [worst_slack $flag -corner $corner] [total_negative_slack $flag -corner $corner]]
  }
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
puts $report "design routed [design_is_routed]"

# cells without fillers and taps, as in the written netlist
set physical [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $report "cells $cells"
puts $report [format "cell area %.1f" [expr {$area / $dbu / $dbu}]]
puts $report [format "core area %.1f" [expr {$core_area / $dbu / $dbu}]]
puts $report [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]
close $report
