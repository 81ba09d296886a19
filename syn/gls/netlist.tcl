yosys -import

# standard cells get their function from Liberty, the SRAM macros stay instances for the PDK models
read_liberty -ignore_miss_func $::env(WFEC_GLS_STDCELL_LIB)
foreach lib $::env(WFEC_GLS_SRAM_LIBS) {
  read_liberty -lib $lib
}

# units left as RTL in a partial netlist stay instances, with ports from their RTL
if {[info exists ::env(WFEC_GLS_RTL_UNITS)] && $::env(WFEC_GLS_RTL_UNITS) ne ""} {
  set root [file normalize [file dirname [info script]]/../..]
  set sources {}
  foreach line [split [read [open $root/rtl/wfec.f]] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
      lappend sources $root/$line
    }
  }
  set tops {}
  foreach unit $::env(WFEC_GLS_RTL_UNITS) {
    lappend tops --top $unit
  }
  read_slang -D SYNTHESIS -D WFEC_SRAM_MACROS {*}$::env(WFEC_GLS_SLANG_DEFINES) \
    --ignore-assertions {*}$tops {*}$sources
  blackbox {*}$::env(WFEC_GLS_RTL_UNITS)
}

read_verilog $::env(WFEC_GLS_NETLIST)
hierarchy -top wfec_top
flatten
opt_clean
yosys rename wfec_top wfec_top_gates
write_verilog -noattr $::env(WFEC_GLS_OUT)
