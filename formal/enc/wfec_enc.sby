[tasks]
prove_tc
prove_cc
cover

[options]
prove_tc: mode prove
prove_tc: depth 8
prove_cc: mode prove
prove_cc: depth 26
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove_tc: read_slang --no-proc -DWFEC_KMAX=160 -DSYNTHESIS -DFORMAL -DWFEC_FV_TURBO wfec_pkg.sv wfec_enc_circ.sv wfec_enc_trellis.sv wfec_enc.sv wfec_enc_fv.sv --top wfec_enc_fv
prove_cc: read_slang --no-proc -DWFEC_KMAX=160 -DSYNTHESIS -DFORMAL wfec_pkg.sv wfec_enc_circ.sv wfec_enc_trellis.sv wfec_enc.sv wfec_enc_fv.sv --top wfec_enc_fv
cover: read_slang --no-proc -DWFEC_KMAX=160 -DSYNTHESIS -DFORMAL -DWFEC_FV_ANY wfec_pkg.sv wfec_enc_circ.sv wfec_enc_trellis.sv wfec_enc.sv wfec_enc_fv.sv --top wfec_enc_fv
proc -norom
prep -top wfec_enc_fv

[files]
../../rtl/wfec_pkg.sv
../../rtl/wfec_enc_circ.sv
../../rtl/wfec_enc_trellis.sv
../../rtl/wfec_enc.sv
wfec_enc_fv.sv
