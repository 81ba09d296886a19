yosys -import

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

foreach lib $::env(LIB_FILES) {
  read_liberty -lib $lib
}
read_verilog $::env(WFEC_CUT_IN)
hierarchy -top wfec_top

# every pin of a cut unit becomes a port of the rest, named after the instance and pin
expose -evert -sep _ wfec_top/c:u_vit wfec_top/c:u_siso
select -assert-none wfec_top/t:wfec_vit wfec_top/t:wfec_siso
opt_clean -purge
write_verilog -noexpr -nohex -nodec -noattr $::env(WFEC_CUT_OUT)
