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

# WFEC_GLS_TOP names the netlist's top for a part laid out alone
set top wfec_top
if {[info exists ::env(WFEC_GLS_TOP)] && $::env(WFEC_GLS_TOP) ne ""} {
  set top $::env(WFEC_GLS_TOP)
}
read_verilog $::env(WFEC_GLS_NETLIST)
hierarchy -check -top $top

# fill, decap and antenna cells of a routed netlist have no function
delete t:sg13g2_fill_* t:sg13g2_decap_* t:sg13g2_antennanp
flatten
opt_clean
yosys rename $top ${top}_gates
write_verilog -noattr $::env(WFEC_GLS_OUT)
