current_design $::env(DESIGN_NAME)

set clk_period 12.5

# ports of the block, met by the integration
set in_max 3.0
set in_min 0.5
set out_max 3.0
set out_min 0.5

# ports between layout parts: the driving part must bring the signal out within half the period
# of the clock edge at its clock pin, and the receiving part keeps the other half. The driving
# part holds it for 1.0 ns, which its own clock tree gives at the fast corner, so the receiving
# part pads its inputs only for the rest of its own tree.
set part_arrival [expr {$clk_period / 2.0}]
set part_hold 1.0

# A layout run repairs hold on its outputs to other parts against a later edge than the check,
# by WFEC_HOLD_GUARD ns. Its clock tree on estimated parasitics reaches the output registers
# about 0.5 ns later at the fast corner than the extracted tree does, which internal paths do
# not see but outputs do. pnr_sta.tcl checks without the guard.
set part_hold_guard 0.0
if {[info exists ::env(WFEC_HOLD_GUARD)]} {
  set part_hold_guard $::env(WFEC_HOLD_GUARD)
}

# integration: a moderate buffer drives every input, and every output sees a few loads and a wire
set drive_cell sg13g2_buf_4
set drive_pin X
set out_load 0.010

# jitter, and skew between the clock trees of layout parts
set setup_uncertainty 0.25
set hold_uncertainty 0.10

create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clock]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]

# A layout part made by a cut (top wfec_top or wfec_vit with units removed) names the pins of
# the removed units u_<instance>_<pin>. A part laid out whole (wfec_siso, wfec_vit_metric) has
# only ports to other parts, besides the clock and the reset.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set part_in {}
set part_out {}
if {[info exists ::env(WFEC_PART_PORTS)]} {
  if {$::env(WFEC_PART_PORTS) eq "cut"} {
    set part_in [get_ports -quiet -filter "direction == input" u_*]
    set part_out [get_ports -quiet -filter "direction == output" u_*]
  } elseif {$::env(WFEC_PART_PORTS) eq "all"} {
    set part_in [get_ports -quiet -filter "direction == input" *]
    set part_out $outputs
  }
}

set_input_delay -max $in_max -clock core_clock $inputs
set_input_delay -min $in_min -clock core_clock $inputs
set_output_delay -max $out_max -clock core_clock $outputs
set_output_delay -min $out_min -clock core_clock $outputs
set_driving_cell -lib_cell $drive_cell -pin $drive_pin $inputs
set_load $out_load $outputs

# The sum of the input and the output delay of a port between parts is the period, so a path
# that passes in each part meets the period when the parts are joined.
foreach port $part_in {
  if {[get_name $port] in {i_clk i_rst_n}} {
    continue
  }
  set_input_delay -max $part_arrival -clock core_clock $port
  set_input_delay -min $part_hold -clock core_clock $port
}
foreach port $part_out {
  set_output_delay -max [expr {$clk_period - $part_arrival}] -clock core_clock $port
  set_output_delay -min [expr {-$part_hold - $part_hold_guard}] -clock core_clock $port
}
