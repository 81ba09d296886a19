# cell count of a layout run after floorplan, synthesis buffers removed, before its long stages
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 1_synth.sdc

set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isEndCap] && [$master getType] ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
  }
}
puts "cells after floorplan $cells, macros $macros"
