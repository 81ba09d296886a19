yosys read_slang -f $::env(FILELIST) --top $::env(TOP)
yosys hierarchy -check -top $::env(TOP)
yosys proc
yosys flatten
yosys opt_clean

# loops and conflicting drivers
yosys check -assert

# latches of any kind
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH* t:\$_SR_*

yosys write_verilog -noattr $::env(NETLIST)
