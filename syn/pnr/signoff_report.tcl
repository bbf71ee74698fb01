# Unit figures after the final report, read by scripts/pnr_report.py

set block [ord::get_db_block]

# Logic cells, without fill and tap cells
set physical [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] < 0} {
    incr cells
    set width [ord::dbu_to_microns [$master getWidth]]
    set height [ord::dbu_to_microns [$master getHeight]]
    set area [expr {$area + $width * $height}]
  }
}

# Signal and clock nets with two or more pins and no wire
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}

set channel [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $channel "design $::env(DESIGN_NAME)"
foreach corner $::env(CORNERS) {
  puts $channel [format "setup %s worst slack %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold %s worst slack %.1f" $corner [worst_slack -min -corner $corner]]
}
puts $channel "cells $cells"
puts $channel [format "area %.1f" $area]
puts $channel "routed_nets $routed"
puts $channel "unrouted_nets $unrouted"
close $channel
