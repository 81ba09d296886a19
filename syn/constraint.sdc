current_design $::env(DESIGN_NAME)

set clk_period 12.5
set in_max 3.0
set in_min 0.5
set out_max 3.0
set out_min 0.5

create_clock -name core_clock -period $clk_period [get_ports i_clk]

set inputs [all_inputs -no_clocks]
set_input_delay -max $in_max -clock core_clock $inputs
set_input_delay -min $in_min -clock core_clock $inputs
set_output_delay -max $out_max -clock core_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock [all_outputs]
