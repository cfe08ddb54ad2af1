# Per-corner slack, cell count and area, and unrouted nets, for syn/pnr.sh

set summary [open $::env(REPORTS_DIR)/6_hrx_summary.rpt w]

proc slack_ps { scene min_max } {
  set slack [sta::worst_slack_scene [sta::find_scene $scene] $min_max]
  if { $slack > 1e-6 } {
    return unconstrained
  }
  return [format %.1f [expr { $slack * 1e12 }]]
}

foreach scene {WC BC} {
  puts $summary "corner $scene setup [slack_ps $scene max] hold [slack_ps $scene min]"
}

# Logic cells only, without taps, fillers and decaps
set block [ord::get_db_block]
set physical [find_physical_only_masters]
set cells 0
set area 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical [$master getName]] >= 0 } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + [$master getWidth] * [$master getHeight] }]
}
set dbu [$block getDbUnitsPerMicron]
puts $summary "cells $cells macros $macros area [format %.1f [expr { $area / double($dbu * $dbu) }]]"

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"
close $summary
