set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# CELLS
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  } elseif {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "macros $macros"

# SLACK PER CORNER
# The stock report gives the worst slack over both corners together.
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $report [format "hold %s %.1f" $corner [sta::worst_slack -corner $corner -min]]
}

# UNROUTED NETS
# A signal net with two or more pins and no wire, as the router's own check counts it.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
