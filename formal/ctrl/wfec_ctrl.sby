# Ring of two entries, units, checker and bus clients answering within three cycles,
# no completion write error and WDOG_LIMIT left at zero, so no watchdog, drain limit or halt.
#
# prove: abc pdr closes without a bound, in about two and a half minutes, for the nine
# properties that WFEC_FV_PROVE keeps: descriptor reads at the ring slots in order,
# completion writes at the ring slots in order with 16 bytes, the phase bit of every record,
# completion ring space before a record is written, at most a ring of records unread by
# firmware, no flush of a completion write, and the harness's units started only when idle.
#
# bmc: every property of the harness to depth 40, about four and a half minutes on one core.
# This adds the jobs in flight within the ring size, a record written only for a fetched job,
# the ring index of every record, and the two bounds, which abc pdr left undecided in a run of
# 25 minutes. A violation of the completion bound of 64 needs more than 64 cycles, so it
# cannot show within depth 40, and the abort bound of 30 is checked only for an abort in the
# first few cycles after the first fetch. The Verilator assertions in wfec_ctrl check both
# bounds in every top-level test.
[tasks]
prove default
bmc default
cover default

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DWFEC_FV_PROVE wfec_pkg.sv wfec_ctrl_fetch.sv wfec_ctrl_admit.sv wfec_ctrl_err.sv wfec_ctrl_seq.sv wfec_ctrl_regs.sv wfec_ctrl_halt.sv wfec_ctrl_cpl.sv wfec_ctrl.sv wfec_ctrl_fv.sv --top wfec_ctrl_fv
~prove: read_slang -DSYNTHESIS wfec_pkg.sv wfec_ctrl_fetch.sv wfec_ctrl_admit.sv wfec_ctrl_err.sv wfec_ctrl_seq.sv wfec_ctrl_regs.sv wfec_ctrl_halt.sv wfec_ctrl_cpl.sv wfec_ctrl.sv wfec_ctrl_fv.sv --top wfec_ctrl_fv
prep -top wfec_ctrl_fv

[files]
../../rtl/wfec_pkg.sv
../../rtl/wfec_ctrl_fetch.sv
../../rtl/wfec_ctrl_admit.sv
../../rtl/wfec_ctrl_err.sv
../../rtl/wfec_ctrl_seq.sv
../../rtl/wfec_ctrl_regs.sv
../../rtl/wfec_ctrl_halt.sv
../../rtl/wfec_ctrl_cpl.sv
../../rtl/wfec_ctrl.sv
wfec_ctrl_fv.sv
