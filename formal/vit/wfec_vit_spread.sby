# bmc4 is too long for CI, so make formal runs the same check to depth 7 and make formal-long runs bmc4
[tasks]
bmc3 default
bmc4_short sixteen default
bmc4 sixteen long
prove3

[options]
bmc3: mode bmc
bmc3: depth 10
sixteen: mode bmc
bmc4_short: depth 7
bmc4: depth 8
prove3: mode prove
prove3: depth 4

[engines]
bmc3: abc bmc3
sixteen: abc bmc3
prove3: smtbmc bitwuzla

[script]
bmc3: read_slang -DSYNTHESIS wfec_pkg.sv wfec_vit_acs.sv wfec_vit_spread_fv.sv --top wfec_vit_spread_fv -G STATE_W=3 -G UNITS=4
prove3: read_slang -DSYNTHESIS -DWFEC_PAIR_BOUNDS wfec_pkg.sv wfec_vit_acs.sv wfec_vit_spread_fv.sv --top wfec_vit_spread_fv -G STATE_W=3 -G UNITS=4
sixteen: read_slang -DSYNTHESIS wfec_pkg.sv wfec_vit_acs.sv wfec_vit_spread_fv.sv --top wfec_vit_spread_fv -G STATE_W=4 -G UNITS=8
prep -top wfec_vit_spread_fv

[files]
../../rtl/wfec_pkg.sv
../../rtl/wfec_vit_acs.sv
wfec_vit_spread_fv.sv
