# Ring of four, two channels, 3-bit descriptor numbers. The conversion is replaced by a stand-in
# that answers within four cycles with a free late flag. Reads are ready and every beat arrives
# within three cycles, the report arbiter takes a waiting report within CHANNELS + 1 cycles (the
# report queue has space), DESC_TAIL never withdraws a decided read, and RPT_TAIL moves only over
# descriptors that have left the unit, in any order, and names the descriptor number of each
# report it passes. Fields that no check reads are held at zero.
#
# bmc: abc bmc3 to depth 24. No read gets a descriptor number that a burst in flight has.
# DESC_HEAD counts the reads whose last beat is in, the reads decided include a decision in the
# current cycle, and a read goes to the slot of its own pointer. Every fetched descriptor leaves
# the unit once, by its own report or by a dispatch to its channel, never both, never twice.
# Dispatches keep ring order. A descriptor that fails its read or a check, or is aborted before
# dispatch, is reported within (PREFETCH + 1) * (CHANNELS + 1) = 15 cycles of its last beat or of
# the ABORT write, the specification's 45 cycles at eight channels. The first descriptor can
# arrive by cycle 6, so a miss of that bound shows within the depth only for the first
# descriptors.
#
# cover: a dispatch after the ring wrapped, an abort waiting for its report, an illegal descriptor
# reported in the cycle of a dispatch and a read of a ring slot whose earlier burst is still in
# flight, to depth 30. The number space wraps only after about 28 cycles, so the wait at the start
# of a half is beyond the bounded check and is run in dv/unit/dmd_ctrl instead.
[tasks]
bmc default main
cover default main

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
main: read_slang -DSYNTHESIS -DWFEC_DMD_CHANNELS=2 -DWFEC_DMD_RING_LOG2=2 -DWFEC_DMD_SEQ_W=3 wfec_dmd_pkg.sv wfec_dmd_ctrl_conv_fv.sv wfec_dmd_ctrl_fetch.sv wfec_dmd_ctrl_fetch_fv.sv --top wfec_dmd_ctrl_fetch_fv
prep -top wfec_dmd_ctrl_fetch_fv

[files]
../../rtl/wfec_dmd_pkg.sv
wfec_dmd_ctrl_conv_fv.sv
../../rtl/wfec_dmd_ctrl_fetch.sv
wfec_dmd_ctrl_fetch_fv.sv
