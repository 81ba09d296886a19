yosys -import

foreach lib $::env(LIB_FILES) {
  read_liberty -lib $lib
}

# Port directions of the units laid out alone come from their RTL. Their bodies are dropped.
set root [file normalize [file dirname [info script]]/..]
set sources {}
foreach line [split [read [open $root/rtl/wfec.f]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
    lappend sources $root/$line
  }
}
read_slang -D SYNTHESIS {*}$::env(VERILOG_DEFINES) --ignore-assertions \
  --top wfec_vit --top wfec_siso {*}$sources
blackbox wfec_vit wfec_siso

# the netlist gives the black boxes their local parameters, which the definitions above lack
set handle [open $::env(WFEC_CUT_IN)]
set netlist [read $handle]
close $handle
set count [regsub -all {\n  (wfec_vit|wfec_siso) #\((?:\n    \.\w+\([^()]*\),?)+\n  \) (u_[a-z_]+) \(} $netlist "\n  \\1 \\2 (" netlist]
if {$count != 2} {
  error "expected two black boxes in $::env(WFEC_CUT_IN), found $count"
}
set stripped [file rootname $::env(WFEC_CUT_OUT)]_in.v
set handle [open $stripped w]
puts -nonewline $handle $netlist
close $handle
read_verilog $stripped
hierarchy -top wfec_top

# every pin of a cut unit becomes a port of the rest, named after the instance and pin
expose -evert -sep _ wfec_top/c:u_vit wfec_top/c:u_siso
select -assert-none wfec_top/t:wfec_vit wfec_top/t:wfec_siso

# the units take clock and reset from the engine's own ports, not through the rest
delete -port wfec_top/w:u_vit_i_clk wfec_top/w:u_vit_i_rst_n wfec_top/w:u_siso_i_clk \
  wfec_top/w:u_siso_i_rst_n
opt_clean -purge
write_verilog -noexpr -nohex -nodec -noattr $::env(WFEC_CUT_OUT)
