# Two channels. The carrier unit sends a burst's data symbols with last on the final one, the
# controller holds the burst's output address and length from its first symbol until its last
# request is formed or a stop, and arms the next burst two cycles after a stop with no request of
# the channel offered. Symbol values and gains are zero, and the output buffer's memory is a cut
# point, because no request depends on them.
#
# prove: k-induction with smtbmc, closed at depth 4, so the result holds without a bound. Every
# request the demapper forms lies inside its burst's range out_addr to out_addr + 8 * ceil(N / 4),
# has 1 to 16 beats, stays in one 4 KB page, carries last exactly when it ends the range, and
# carries the padding 8 * ceil(N / 4) - 2 * N on the last request and 0 on the others. From the
# cycle of stop[c] until the next burst is armed, a request of the channel is offered only if it
# was on offer and not accepted in the cycle before, including one queued behind another
# channel's request.
[tasks]
prove default main
cover default main

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
main: read_slang -DSYNTHESIS -DWFEC_DMD_CHANNELS=2 wfec_dmd_pkg.sv wfec_ram_tile.sv wfec_ram_2p.sv wfec_fifo.sv wfec_dmd_demap.sv wfec_dmd_demap_fv.sv --top wfec_dmd_demap_fv
prep -top wfec_dmd_demap_fv
flatten
cutpoint c:u_demap.u_buffer.*
opt_clean

[files]
../../rtl/wfec_dmd_pkg.sv
../../rtl/wfec_ram_tile.sv
../../rtl/wfec_ram_2p.sv
../../rtl/wfec_fifo.sv
../../rtl/wfec_dmd_demap.sv
wfec_dmd_demap_fv.sv
