# One channel's two burst slots, with 2-bit descriptor numbers. The dispatch fills a free slot
# with a number not in flight, the tracker takes the pending burst up in a cycle with arm high and
# stop low and answers with armed or late in the next cycle, the acquisition gives one result per
# running burst, LLR requests start only while the burst runs unstopped, at most two are
# outstanding (the DMA's limit), and requests, responses and the report handshake each complete
# within three cycles. The watchdog is off.
#
# bmc: abc bmc3 to depth 30, several bursts with their write-out. Every report names a dispatched
# burst that has no report yet, bursts that ran report in the order they ran, an abort of the
# running burst stops it in the next cycle, an abort of the pending burst is reported within 8
# cycles, and a busy slot with no burst running or armed is reported within 16 cycles. An ABORT or
# a disable in the cycle of armed also stops the burst in the next cycle, and an aborted burst
# that was armed reports detail 2. An ABORT in the cycle before armed meets a stop in the cycle of
# armed and reports detail 1. The tracker runs no unstopped burst that the channel does not
# present as active, and no LLR request is taken or answered after its burst's report or is
# outstanding at it. k-induction has not been run on this harness. On an earlier harness without
# the last two properties and the tracker's one-cycle answer it did not close at depth 20.
#
# cover: two bursts that ran reported in order, a pending abort, a running abort with LLR bytes,
# an abort in the cycle of armed, an abort in the cycle before armed.
[tasks]
bmc default main
cover default main

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
main: read_slang -DSYNTHESIS -DWFEC_DMD_CHANNELS=2 -DWFEC_DMD_RING_LOG2=2 -DWFEC_DMD_SEQ_W=2 wfec_dmd_pkg.sv wfec_dmd_ctrl_chan.sv wfec_dmd_ctrl_chan_fv.sv --top wfec_dmd_ctrl_chan_fv
prep -top wfec_dmd_ctrl_chan_fv

[files]
../../rtl/wfec_dmd_pkg.sv
../../rtl/wfec_dmd_ctrl_chan.sv
wfec_dmd_ctrl_chan_fv.sv
