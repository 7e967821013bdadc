# Figures of a finished layout for the per-unit summary, one "name value" line each

set figures [open [file join $::env(REPORTS_DIR) 6_figures.txt] w]

# Slack at each corner
foreach corner $::env(CORNERS) {
  puts $figures "setup_wns_$corner [worst_slack -max -corner $corner]"
  puts $figures "setup_tns_$corner [total_negative_slack -max -corner $corner]"
  puts $figures "hold_wns_$corner [worst_slack -min -corner $corner]"
  puts $figures "hold_tns_$corner [total_negative_slack -min -corner $corner]"
}

# Cells and macros, without fill and tap cells
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $figures "cells $cells"
puts $figures "macros $macros"

# Signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "nets $nets"
puts $figures "unrouted $unrouted"

close $figures
