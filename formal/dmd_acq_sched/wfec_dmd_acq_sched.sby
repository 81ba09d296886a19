# Four channels. The tracker holds a request's deadline until the take and lowers the request in
# the cycle after a take or a stop, as the specification requires of it, and the deadlines of
# waiting requests lie within 2**30 cycles of one another.
#
# prove: k-induction with smtbmc, closed at depth 3, so the result holds without a bound. A take
# goes only to a request in its second cycle or later whose channel is not stopped, while the unit
# is idle, to exactly one channel, and to the earliest deadline by the signed 32-bit difference
# with the lower channel on a tie. An idle unit with an eligible request takes one.
#
# cover: a tie decided for the lower channel and an order across the sign bit, to depth 6.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DWFEC_DMD_CHANNELS=4 wfec_dmd_pkg.sv wfec_dmd_acq_sched.sv wfec_dmd_acq_sched_fv.sv --top wfec_dmd_acq_sched_fv
prep -top wfec_dmd_acq_sched_fv

[files]
../../rtl/wfec_dmd_pkg.sv
../../rtl/wfec_dmd_acq_sched.sv
wfec_dmd_acq_sched_fv.sv
