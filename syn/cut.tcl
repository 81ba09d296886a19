yosys -import

foreach lib $::env(LIB_FILES) {
  read_liberty -lib $lib
}

# WFEC_CUT_UNITS lists module:instance pairs of the units that other runs lay out
set units {}
foreach pair $::env(WFEC_CUT_UNITS) {
  lassign [split $pair :] module instance
  dict set units $module $instance
}
set modules [dict keys $units]
set top $::env(WFEC_CUT_TOP)

# Port directions of the cut units come from their RTL. Their bodies are dropped.
set root [file normalize [file dirname [info script]]/..]
set sources {}
foreach line [split [read [open $root/rtl/wfec.f]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
    lappend sources $root/$line
  }
}
set tops {}
foreach module $modules {
  lappend tops --top $module
}
read_slang -D SYNTHESIS {*}$::env(VERILOG_DEFINES) --ignore-assertions {*}$tops {*}$sources
blackbox {*}$modules

# the netlist gives the black boxes their local parameters, which the definitions above lack
set handle [open $::env(WFEC_CUT_IN)]
set netlist [read $handle]
close $handle
set alternatives [join $modules |]
regsub -all "\n  ($alternatives) #\\((?:\n    \\.\\w+\\(\[^()\]*\\),?)+\n  \\) (u_\[a-z_\]+) \\(" \
  $netlist "\n  \\1 \\2 (" netlist
dict for {module instance} $units {
  if {![regexp "\n  $module $instance \\(" $netlist]} {
    error "black box $module $instance not found in $::env(WFEC_CUT_IN)"
  }
}
set stripped [file rootname $::env(WFEC_CUT_OUT)]_in.v
set handle [open $stripped w]
puts -nonewline $handle $netlist
close $handle
read_verilog $stripped
hierarchy -top $top

# every pin of a cut unit becomes a port of the part, named after the instance and pin
set cells {}
set clock_pins {}
dict for {module instance} $units {
  lappend cells $top/c:$instance
  lappend clock_pins $top/w:${instance}_i_clk $top/w:${instance}_i_rst_n
}
expose -evert -sep _ {*}$cells
foreach module $modules {
  select -assert-none $top/t:$module
}

# the cut units take clock and reset from the top's own ports, not through this part
delete -port {*}$clock_pins
opt_clean -purge

# An output port that a wire joins to an input port would be a path through this part that is
# timed against the whole period of port delay. The assembly wires such a join between the other
# parts instead, so the port is dropped here (only its joined bits, if the part drives the others)
# and the join is listed beside the netlist. A constant output stays, because it starts no path.
set stem [file rootname $::env(WFEC_CUT_OUT)]
set helper [list python3 $root/syn/cut_joins.py]
write_json ${stem}_ports.json
puts [exec {*}$helper plan --json ${stem}_ports.json --top $top --joins ${stem}_joins.txt \
  --script ${stem}_joins.ys --undriven ${stem}_undriven.txt]
script ${stem}_joins.ys
opt_clean -purge
write_json ${stem}_ports.json
puts [exec {*}$helper check --json ${stem}_ports.json --top $top --undriven ${stem}_undriven.txt]
file delete ${stem}_ports.json ${stem}_joins.ys ${stem}_undriven.txt

write_verilog -noexpr -nohex -nodec -noattr $::env(WFEC_CUT_OUT)
