[tasks]
bmc default
cover default
prove

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS wfec_pkg.sv wfec_ctrl_fetch.sv wfec_ctrl_admit.sv wfec_ctrl_seq.sv wfec_ctrl.sv wfec_ctrl_fv.sv --top wfec_ctrl_fv
prep -top wfec_ctrl_fv

[files]
../../rtl/wfec_pkg.sv
../../rtl/wfec_ctrl_fetch.sv
../../rtl/wfec_ctrl_admit.sv
../../rtl/wfec_ctrl_seq.sv
../../rtl/wfec_ctrl.sv
wfec_ctrl_fv.sv
