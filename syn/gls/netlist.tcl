yosys -import

# standard cells get their function from Liberty, the SRAM macros stay instances for the PDK models
read_liberty -ignore_miss_func $::env(WFEC_GLS_STDCELL_LIB)
foreach lib $::env(WFEC_GLS_SRAM_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(WFEC_GLS_NETLIST)
hierarchy -top wfec_top
flatten
opt_clean
rename wfec_top wfec_top_gates
write_verilog -noattr $::env(WFEC_GLS_OUT)
