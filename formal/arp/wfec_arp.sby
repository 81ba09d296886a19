[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 120

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DWFEC_KMAX=256 -DSYNTHESIS wfec_pkg.sv wfec_arp.sv wfec_arp_fv.sv --top wfec_arp_fv
prep -top wfec_arp_fv

[files]
../../rtl/wfec_pkg.sv
../../rtl/wfec_arp.sv
wfec_arp_fv.sv
