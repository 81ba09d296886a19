foreach lib $::env(SLOW_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

puts "== setup, all paths"
report_worst_slack -max -digits 3
report_tns -max -digits 3

# The reset net is still unbuffered before placement, so the data paths are also timed without it.
set_false_path -from [get_ports i_rst_n]

puts "== setup, data paths"
report_worst_slack -max -digits 3
report_tns -max -digits 3

puts "== hold, data paths"
report_worst_slack -min -digits 3

puts "== critical path"
report_checks -path_delay max -format full -fields {fanout} -digits 3

puts "== endpoints"
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 3
