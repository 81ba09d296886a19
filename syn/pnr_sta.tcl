# figures of a finished layout run, read by scripts/pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
# the constraints as they stand, which may be newer than those the run was built with, and
# without the hold guard of the repair
unset -nocomplain ::env(WFEC_HOLD_GUARD)
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]

# cells, leaving out fill and decap
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    incr cells
  } elseif {[lsearch -exact $::env(FILL_CELLS) [$master getName]] < 0
            && [$master getType] ne "CORE_SPACER"} {
    incr cells
  }
}

puts "== design"
puts "cells $cells"
puts "macros $macros"
report_design_area

# a signal net with two or more terminals and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "== routing"
puts "unrouted nets $unrouted"

foreach corner $::env(CORNERS) {
  puts "== timing $corner"
  puts "setup [format %.3f [sta::worst_slack -corner $corner -max]]"
  puts "hold [format %.3f [sta::worst_slack -corner $corner -min]]"
}

foreach corner $::env(CORNERS) {
  puts "== setup path $corner"
  report_checks -path_delay max -corner $corner -format full -digits 3
  puts "== hold path $corner"
  report_checks -path_delay min -corner $corner -format full -digits 3
}
