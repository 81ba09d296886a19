[tasks]
fwd0
fwd1
fwd2
fwd3
fwd4
fwd5
fwd6
fwd7
bwd0
bwd1
bwd2
bwd3
bwd4
bwd5
bwd6
bwd7
shift_fwd
shift_bwd

[options]
# each task checks one step from any bounded vector, the induction step
mode bmc
depth 1

[engines]
smtbmc yices

[script]
fwd0: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=0 -G ROW=0
fwd0: prep -top wfec_siso_spread_fv
fwd1: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=0 -G ROW=1
fwd1: prep -top wfec_siso_spread_fv
fwd2: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=0 -G ROW=2
fwd2: prep -top wfec_siso_spread_fv
fwd3: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=0 -G ROW=3
fwd3: prep -top wfec_siso_spread_fv
fwd4: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=0 -G ROW=4
fwd4: prep -top wfec_siso_spread_fv
fwd5: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=0 -G ROW=5
fwd5: prep -top wfec_siso_spread_fv
fwd6: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=0 -G ROW=6
fwd6: prep -top wfec_siso_spread_fv
fwd7: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=0 -G ROW=7
fwd7: prep -top wfec_siso_spread_fv
bwd0: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=1 -G ROW=0
bwd0: prep -top wfec_siso_spread_fv
bwd1: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=1 -G ROW=1
bwd1: prep -top wfec_siso_spread_fv
bwd2: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=1 -G ROW=2
bwd2: prep -top wfec_siso_spread_fv
bwd3: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=1 -G ROW=3
bwd3: prep -top wfec_siso_spread_fv
bwd4: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=1 -G ROW=4
bwd4: prep -top wfec_siso_spread_fv
bwd5: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=1 -G ROW=5
bwd5: prep -top wfec_siso_spread_fv
bwd6: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=1 -G ROW=6
bwd6: prep -top wfec_siso_spread_fv
bwd7: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_spread_fv.sv --top wfec_siso_spread_fv -G BACKWARD=1 -G ROW=7
bwd7: prep -top wfec_siso_spread_fv
shift_fwd: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_shift_fv.sv --top wfec_siso_shift_fv -G BACKWARD=0
shift_fwd: prep -top wfec_siso_shift_fv
shift_bwd: read_slang -DSYNTHESIS wfec_pkg.sv wfec_siso_acs.sv wfec_siso_shift_fv.sv --top wfec_siso_shift_fv -G BACKWARD=1
shift_bwd: prep -top wfec_siso_shift_fv

[files]
../../rtl/wfec_pkg.sv
../../rtl/wfec_siso_acs.sv
wfec_siso_spread_fv.sv
wfec_siso_shift_fv.sv
