# Two channels and a buffer of 8 samples (two words) a channel. Each filter output carries its own
# sample index, so a response from memory is compared with exactly the samples of the word asked
# for. The harness watches one channel and one word from the moment the word is in the history
# and covered by the hold until the hold lets it go. A read of that word must return its four
# samples unless the channel's overrun pulses between the start of the watch and the response.
#
# bmc: abc bmc3 to depth 30. Filter outputs come at most every other cycle, so within 30 cycles a
# channel writes up to 15 samples, enough to fill the ring, overwrite the first word and read it
# back. Indices stay below 256 and error injection is off. abc pdr gave no answer in 15 minutes
# at 16 samples a channel.
#
# cover: a watched word read back after the ring filled, and a watched read after an overrun.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DWFEC_DMD_CHANNELS=2 -DWFEC_DMD_SBUF_DEPTH=8 wfec_dmd_pkg.sv wfec_ram_tile.sv wfec_ram_2p.sv wfec_dmd_sbuf.sv wfec_dmd_sbuf_fv.sv --top wfec_dmd_sbuf_fv
prep -top wfec_dmd_sbuf_fv

[files]
../../rtl/wfec_dmd_pkg.sv
../../rtl/wfec_ram_tile.sv
../../rtl/wfec_ram_2p.sv
../../rtl/wfec_dmd_sbuf.sv
wfec_dmd_sbuf_fv.sv
