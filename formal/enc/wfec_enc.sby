[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -DWFEC_KMAX=64 -DSYNTHESIS -DFORMAL wfec_pkg.sv wfec_ram_sp.sv wfec_llr_buf.sv wfec_enc_circ.sv wfec_enc.sv wfec_enc_fv.sv --top wfec_enc_fv
prep -top wfec_enc_fv

[files]
../../rtl/wfec_pkg.sv
../../rtl/wfec_ram_sp.sv
../../rtl/wfec_llr_buf.sv
../../rtl/wfec_enc_circ.sv
../../rtl/wfec_enc.sv
wfec_enc_fv.sv
