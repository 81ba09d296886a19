source $::env(SCRIPTS_DIR)/load.tcl
if {$::env(WFEC_STA_STAGE) eq "place"} {
  load_design 3_4_place_resized.odb 2_floorplan.sdc
  estimate_parasitics -placement
} else {
  load_design 1_synth.odb 1_synth.sdc
}

proc report_setup {} {
  puts "worst slack max [format %.3f [sta::worst_slack -corner slow -max]]"
  report_tns -max -digits 3
}

puts "== setup, all paths"
report_setup

if {$::env(WFEC_STA_STAGE) ne "place"} {
  # The reset net is still unbuffered before placement, so the data paths are also timed
  # without it. This exception is for this report only and never reaches the layout runs.
  set_false_path -from [get_ports i_rst_n]
  puts "== setup, data paths"
  report_setup
}

puts "== critical path"
report_checks -path_delay max -corner slow -format full -fields {fanout} -digits 3

puts "== endpoints"
report_checks -path_delay max -corner slow -group_path_count 1000000 -endpoint_path_count 1 \
  -format end -digits 3

puts "== high fanout nets"
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set loads [expr {[$net getITermCount] + [$net getBTermCount] - 1}]
  if {$loads <= 500} {
    continue
  }
  set driver port
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      set driver [[[$iterm getInst] getMaster] getName]
    }
  }
  puts "[$net getName] $loads $driver"
}
puts "== end"
