Demodulator microarchitecture
=============================

The demodulator is a block of its own beside the engine. Its top,
``wfec_dmd_top``, has one APB slave, one AXI4 master, the sample port and a
level interrupt. It runs on ``i_clk`` with one synchronous active-low reset,
``i_rst_n``, and has no clock-domain crossing. Types, sizes and field
positions are in ``wfec_dmd_pkg``. Only the front end has a datapath per
channel. Every later unit has one datapath that the eight channels share in
time, and keeps its per-channel state in arrays indexed by channel number.

Names in parentheses such as (Sample buffer, Reads) are sections of the
demodulator interface specification, ``doc/dmd_interface.rst``. It defines the
arithmetic, the port behaviour and the bounds, which are not repeated here.

Block diagram
-------------

.. code-block:: text

     samples                 APB                                 AXI4 master
        |                     |                                       |
   +----+---------+   +-------+-------+   descriptors, reports  +-----+-------+
   | wfec_dmd_ddc |   | wfec_dmd_ctrl |<----------------------->| wfec_dmd_dma|
   | eight lanes  |   +-------+-------+                         +-----+-------+
   +----+---------+           | settings, bursts, stop                ^
        | ddc_smp             v  to the units                         | LLR
   +----+---------+  mf_smp  +---------------+  words  +-----------+  | writes
   | wfec_dmd_mf  |--------->| wfec_dmd_sbuf |-------->| wfec_dmd_ |  |
   +--------------+          +-------+-------+         | acq       |  |
                                     | words           +-----+-----+  |
                                     v                       | result |
                             +---------------+<--------------+        |
                             | wfec_dmd_trk  |                        |
                             +-------+-------+                        |
                                     | trk_sym                        |
                             +-------+-------+  car_sym  +------------+---+
                             | wfec_dmd_car  |---------->| wfec_dmd_demap |
                             +---------------+           +----------------+

Units
-----

==================  ============================================================
unit                job
==================  ============================================================
``wfec_dmd_ddc``    NCO, mixer, four-stage CIC and gain for each channel,
                    per-channel queues, round-robin arbiter into the filter,
                    load figures
``wfec_dmd_mf``     shared 32-tap symmetric matched filter, per-channel delay
                    lines, four coefficient sets
``wfec_dmd_sbuf``   per-channel circular sample buffers in one RAM, held region,
                    overrun detection, two read ports
``wfec_dmd_acq``    earliest-deadline-first service, UW correlation, detection
                    and burst estimates, one burst at a time
``wfec_dmd_trk``    arming, acquisition requests, word prefetch, interpolator
                    and Gardner loop per channel
``wfec_dmd_car``    symbol store, UW and pilot correlators, shared fit and
                    derotation
``wfec_dmd_demap``  LLRs, packing, output buffer, LLR write requests
``wfec_dmd_dma``    AXI4 master for descriptor reads, report writes and LLR
                    writes
``wfec_dmd_ctrl``   registers, descriptor fetch, checks and conversion,
                    dispatch, burst slots, reports, halt, interrupt
==================  ============================================================

Front end
---------

``wfec_dmd_ddc`` registers the input sample, the NCO words, each channel's
gain and a take flag per channel (enabled in a cycle with ``i_smp_valid``)
once for all lanes. The gain register adds no visible delay, because
``CH_GAIN`` must not be written while its channel is enabled.
Each channel then has its own ``wfec_dmd_ddc_lane`` and its own
``wfec_fifo`` queue of ``DDC_QUEUE_DEPTH`` entries. No arithmetic is shared
between channels.

===========  ==============================================================
lane stage   holds
===========  ==============================================================
a            NCO phase step, the two quarter-wave entries for ``i`` and
             ``255 - i`` and the quadrant, the sample
b            signed sine and cosine after the quadrant symmetry
c            the four 12 x 16 mixer products
d            rounded mixer outputs, 16 bits a rail
integrators  four 48-bit integrators a rail, all updated from their old
             values on each mixer output
combs        four comb stages a rail, one stage a cycle after the
             decimation counter wraps, with their delays
j            CIC output plus the rounding half of the gain shift
k            shifted and saturated to 24 bits
l            product with the 11-bit mantissa
m            rounded and saturated 16-bit output, pushed into the queue
===========  ==============================================================

Each lane looks up its own two entries of a ``wfec_dmd_ddc_sine`` table, so
the eight lanes hold sixteen copies of the table as logic. Every valid bit of
the lane is cleared while the channel's enable is low, and the queue is
cleared by the same level, so a disable empties the channel in one cycle. The
rising edge clears the phase, the decimation counter, the integrators and the
comb delays in the cycle of the edge (Restart).

The arbiter grants one non-empty queue a cycle, searching from the channel
after the last grant, and registers the sample with its channel on
``ddc_valid``, ``ddc_smp``. It looks at the queue counts registered at the
start of the cycle.

One ``wfec_dmd_ddc_load`` converts ``CH_R`` into the load figure for all
channels. Each cycle it serves the lowest channel whose ``CH_R`` differs from
the copy it last converted, and otherwise the channel named by a scan counter
that steps every cycle. The figure and the copy of that channel are then
registered, so one change is followed in the next cycle and any set of
changes within eight cycles.

=========================================  ============================
state per channel                          bits
=========================================  ============================
NCO phase                                  32
integrators, comb delays and comb outputs  2 rails x 12 x 48
decimation counter                         8
queue                                      8 x 32, with a 4-bit count
load figure and the converted ``CH_R``     25 + 9
=========================================  ============================

Matched filter
--------------

``wfec_dmd_mf`` has one filter for all channels. A channel's first input of a
pair waits in its staging register, and the second completes the pair, which
enters a queue of ``MF_QUEUE_DEPTH`` entries with its channel. The queue is
never popped in the cycle after a pop, so the filter starts at most every
second cycle. An entry whose channel has been disabled loses its live bit and
is popped without a start.

The delay lines are sixteen banks, one ``wfec_ram_2p`` per pair position, each
with a word per channel. A start reads all sixteen banks at the channel's
address, so the channel's whole delay line arrives in one read. The new pair
is written into the bank at the channel's write position one cycle after the
read, so a read and a write of one channel never meet (Matched filter,
Accesses that meet). The banks are written whole (``WRITE_WHOLE``).

=====  ================================================================
stage  holds
=====  ================================================================
start  bank reads at the channel address, write position and fill count
       of the channel
1      the new pair and its bank write
2      bank data, reversed and rotated by the write position into pair
       order, pairs beyond the fill count forced to zero, the newest
       pair from the queue entry
3      the 32 symmetric pre-add sums (17 bits) of both rails and the
       channel's 16 coefficients
4      sixteen products, the outer eight taps of both rails in the
       first cycle and the inner eight in the second
5      sum of the outer half
6      the exact 37-bit sum
7      rounded and saturated output with ``err`` from the parity of the
       pairs used
=====  ================================================================

The two product cycles of one output never overlap those of the next, because
the queue starts at most every second cycle, and the sums of stage 3 stay in
place for both. The coefficient set is selected in stage 3 by the channel's
``ch_cset``.

==============================  ======================================
state per channel               bits
==============================  ======================================
staging register and half flag  32 + 1
write position                  4
fill count, saturating at 15    4
delay line                      16 pairs x (64 + parity) in the banks
==============================  ======================================

Sample buffer
-------------

``wfec_dmd_sbuf`` keeps every channel's ring in one ``wfec_ram_2p`` of
``CHANNELS x SBUF_WORDS`` = 1,024 words. The channel is the top three address
bits and the word number within the ring the low seven. A word holds four
units of 33 bits (I, Q and the filter's ``err`` flag), each with its own
parity bit, and is always written whole.

Each channel stages three samples and counts its lane. The fourth sample
completes the word, which is registered with its channel and written in the
next cycle. The same write steps the channel's ``wr_idx``, sets its full flag
once the ring has wrapped, and checks ``hold_idx`` for an overrun (Hold and
overrun). The filter delivers a sample every second cycle at most, so one
write port serves all channels.

Both read ports share the RAM's read port. The port choice, the history check
of the accepted request (Reads) and the RAM read fall in the cycle of
acceptance. A request outside the history does not read the RAM. Two
registers carry the port and the served flag alongside the RAM's two cycles
of latency, and a third forms the response, zero for an unserved request,
with each sample's ``err`` taken from the stored flag or a parity error.

========================  ==============
state per channel         bits
========================  ==============
``wr_idx`` and full flag  32 + 1
lane counter              2
staged samples            3 x 33
========================  ==============

Acquisition
-----------

``wfec_dmd_acq`` takes one burst at a time for all channels. It holds the
scheduler (``wfec_dmd_acq_sched``), the span reader and pair former, the
correlator (``wfec_dmd_acq_corr``) and the estimator (``wfec_dmd_acq_est``)
with its CORDIC (``wfec_dmd_acq_cordic``). When a burst is taken the unit
copies its channel, ``nominal``, ``W``, the segment count ``G = uw_len / 16``,
the burst's 128-bit UW slot and ``THRESHOLD``. Apart from these copies and the
scheduler's request registers it keeps no per-channel state.

=============  ========================================================
state          work
=============  ========================================================
``ACQ_IDLE``   waits for the scheduler and copies the burst
``ACQ_SETUP``  first word, word count and pair count, clears the
               correlator
``ACQ_RUN``    reads, pair forming and correlation
``ACQ_EST``    estimates of a detected burst
``ACQ_DONE``   result on ``acq_done`` unless the channel is stopped
``ACQ_DRAIN``  a stopped burst waits for its outstanding read responses
=============  ========================================================

The scheduler registers, every cycle, an 8 x 8 matrix of order bits from the
pairwise deadline differences of ``acq_burst``, with the lower channel first
on a tie. A request is eligible from its second cycle, when its row is valid,
and not in a cycle of its ``stop``. The winner is the eligible channel that
is earlier than every other eligible one, so the choice is one level of AND
terms behind the registers (Service order).

The span reader requests one word a cycle on ``acq_rd`` while the words
requested and not yet consumed stay below ``ACQ_FIFO_DEPTH``. Responses enter
an eight-word ``wfec_fifo``. The pair former holds one word and passes two
consecutive samples a cycle to the correlator, taking the second sample from
the FIFO head when a pair crosses a word. It also collects the ``err`` bits of
the used samples.

A pair holds the on-time samples of an even and an odd candidate. Pairs enter
two delay lines of ``UW_MAX`` entries, ``even_r`` and ``odd_r``, newest first.
Once the lines hold ``uw_len`` pairs, each new pair starts an issue round of
one 16-symbol segment a cycle, the ``G`` segments of the even line and then
the ``G`` of the odd line. The odd candidate is skipped for the last pair. The
next pair shifts in only after the round's last segment, so a round takes
``2G`` cycles. The UW symbols are ``+-1 +-j``, so the segment sums are formed
by sign from the taps and need no multiplier.

========  ================================================================
stage     holds
========  ================================================================
s1        the incoming pair
s2        the pair with its two sample powers
lines     ``even_r`` and ``odd_r``, shifted on each pair, and one running
          power sum per line over the last ``uw_len`` pairs
issue     segment number, line, candidate number
r1        the segment's 16 taps, their UW symbols and the line's power sum
r2        four partial sums of four taps each, both parts
r3        segment sum rounded to 16 bits, two halves of the threshold
          product
r4        segment power, threshold product limited to 32 bits
c         metric accumulated over the segments of the candidate
decision  best detected candidate with its neighbours' metrics, power and
          segment sums, and the largest metric of the window
========  ================================================================

The running power sums add the new pair's powers, formed in s2, and subtract
those of the pair that leaves the window, which are read from the lines and
registered in the cycle before. The correlator asserts that a shift that
drops a pair never follows a shift in the previous cycle.

The estimator is a sequencer over shared arithmetic: a complex multiplier of
four 20 x 20 products with an add stage, a scalar multiplier that forms a
32 x 18 product from two 32 x 9 halves over two stages, the CORDIC and a
256-entry reciprocal table. A block shift brings each vector into the
CORDIC's 16-bit input range before vectoring.

=================================================  ==========================
estimator step                                     cycles
=================================================  ==========================
products of consecutive segment sums               4 each, ``G - 1`` of them
block shift and vectoring of the frequency vector  20
rotation for the cosine and sine of ``-theta``     18
coherent sum over the segments                     4 each, ``G - 1`` of them
block shift and vectoring of the sum               20
amplitude, its square, signal power                3 each
noise and its exponent                             2
Es/N0 with the reciprocal                          4
gain, two products                                 6
done                                               1
=================================================  ==========================

The estimator raises its done ``8G + 73`` cycles after its start (89, 97 and
105 cycles for ``G`` = 2, 3 and 4), and ``acq_done`` follows one cycle later.
A burst without a detection reaches ``ACQ_DONE`` in the cycle after the
correlator finishes. A restoring divider for the fractional timing starts
with the estimator and forms a 5-bit quotient, clipped at ``FRAC_MAX``, in at
most six cycles, and the estimator asserts that it has finished before the
done.

``wfec_dmd_acq_cordic`` takes one micro-rotation a cycle over
``CORDIC_STEPS`` = 16 steps with 20-bit ``x``, ``y`` and angle. The start
cycle applies the half-turn pre-rotation, and ``done`` pulses 17 cycles after
the start. Vectoring or rotation is chosen at the start.

A stop of the burst's channel clears the correlator and the estimator, empties
the FIFO and moves the unit to ``ACQ_DRAIN``, which lasts until every
outstanding read response has arrived. A stop in the cycle of ``ACQ_DONE``
withdraws ``acq_done``.

Timing recovery
---------------

``wfec_dmd_trk`` holds the arming, the per-channel states and burst layout
counters, and the symbol start. ``wfec_dmd_trk_fetch`` reads the buffer words
ahead, ``wfec_dmd_trk_interp`` computes the interpolants and
``wfec_dmd_trk_loop`` the Gardner error and the loop update.

=============  ========================================================
channel state  meaning
=============  ========================================================
``TRK_IDLE``   no burst, a pending burst can be taken
``TRK_SPAN``   armed, the span is being written
``TRK_REQ``    ``acq_req`` raised
``TRK_ACQ``    taken by the acquisition, waits for ``acq_done``
``TRK_TRACK``  one symbol in flight at most, until the last symbol's
               loop update
=============  ========================================================

The controller presents the pending bursts on one shared ``burst`` bus that
turns to the next channel every cycle, and the tracker copies the bus into
the pending slot of ``burst.ch`` while that channel's ``arm`` is high. A
pending burst is taken when the channel is idle, has no symbol or read in
flight and no stop, and the span start has been written. The take pulses
``armed`` or ``late`` one cycle later and ignores ``arm`` for three cycles
(Arming).

The position is kept two samples behind the loop's ``P``, so its integer part
is sample ``m - 2``, the first sample of the symbol's window. Its word number
addresses the fetch cache and its low two bits select the lane. After a loop
update the new position's integer part is ``hold_idx``.

``wfec_dmd_trk_fetch`` keeps a cache of ``TRK_CACHE_WORDS`` words per channel,
with word ``w`` in slot ``w mod 4``, an ask pointer, a got pointer and a count
of reads in flight. A channel in its third tracking cycle or later requests
its next word once the word is in the history and less than ``TRK_AHEAD``
words ahead of the symbol's first word. Whether the asked word and the next
one are already written is registered, from a write index one cycle old, so
a channel whose ask word was just reloaded waits one cycle. Requests are chosen round robin, and a
request that is not accepted stays on the port unchanged. A four-entry tag
FIFO routes each response to its channel. A channel is ready for a symbol
when both of its words are in the cache.

A symbol starts for one ready channel with carrier space, round robin, at
most every second cycle. The start reads both words of the channel from the
cache, selects the five samples ``m - 2`` to ``m + 2`` and looks up the four
taps of the interval ``j``.

=================  ============================================================
cycle after start  stage
=================  ============================================================
0                  start: window, taps, channel busy
1                  mid products, four taps x two rails
2                  on-time products on the same multipliers, mid sums rounded
3                  mid interpolant registered in the loop, with the channel's
                   ``prev``
4                  on-time interpolant on ``trk_valid``, the four error
                   products
5                  Gardner error and the channel's position, rate and gains
6                  proportional and integral terms
7                  loop update of position, rate, ``hold_idx`` and layout
                   counters, channel free
=================  ============================================================

The channel's next symbol can start in the cycle after its update, eight
cycles after the previous start. The loop adds the saturated cases of the
rate separately, so the position adder stays shallow. The layout counters
(UW symbols, pilot symbols, data symbols and the position within a block)
find the last symbol, whose update ends the burst and sets ``trk_rate``.

==========================================  ================
state per channel                           bits
==========================================  ================
pending burst and its valid, active burst   2 x 231 + 1
state, ignore counter, busy, first          3 + 2 + 1 + 1
position, rate, previous interpolant        56 + 16 + 32
``hold_idx``, ``KP``, ``KI``, ``trk_rate``  32 + 6 + 6 + 16
layout counters                             7 + 14 + 11 + 5
fetch cache                                 4 x 132
ask and got word pointers, reads in flight  2 x 30 + 3
==========================================  ================

Carrier recovery
----------------

``wfec_dmd_car`` connects ``wfec_dmd_car_in`` (layout walk, correlators and
store writes), the symbol store, ``wfec_dmd_car_fit`` (the shared fit) and
``wfec_dmd_car_out`` (phase preparation and derotation). The store is one
``wfec_ram_2p`` of ``CHANNELS x SSTORE_DEPTH`` = 4,096 words of 33 bits
(I, Q and ``err``) with parity. The channel is the top three address bits and
each channel's part is a ring of 512 words.

``wfec_dmd_car_in`` decodes each symbol in stage a from the channel's region
(UW, data or pilot) and counters. Data symbols are written to the store in
stage a. UW and pilot symbols form their correlation term in stage b from the
known symbol's bits, and the term is added to the channel's point sum. The
last symbol of a 16-symbol UW segment or of a pilot block pushes the point
with its channel, epoch, segment or block number and ``err`` into an
eight-entry point FIFO. The burst figures (``car_par_t``, including the
spacing and the look-ahead) are latched from ``active`` at the burst's first
symbol.

``car_space`` is formed from the store count of each channel, its drain flag
and the point FIFO count. Every channel loses its space while the point FIFO
could not take the points that stages a and b may still push.

``wfec_dmd_car_fit`` is one engine for all channels. It pops a point, skips it
if its channel's epoch has changed (a stop), and runs the following steps.

=====================  ========================================  ==========
state                  work                                      cycles
=====================  ========================================  ==========
``F_IDLE``             pop a point, load the CORDIC with the     1
                       pre-rotation
``F_CORDIC``           vectoring, one step a cycle               14
``F_UWSEG``            unwrap and the two UW sums                1
``F_UWFIN``            UW phase and frequency, or the final      1
                       state of a burst without pilots
``F_DIV``              reciprocal of the spacing, one quotient   26
                       bit a cycle
``F_INIT``             fit state from the UW                     1
``F_BLK``              block angle, held angle or pair product   1
``F_PAIR``             one cross product a cycle into ``P``      5
``F_NORM``             block shift of ``P`` into the CORDIC      1 or more
                       range
``F_REFINE``           frequency refinement from ``P``           1
``F_REC``, ``F_REC2``  recursion over one block                  2 and a
                                                                 wait
``F_STATE``            per-symbol frequency                      1
``F_PUSH``             state to the derotator, waits for room    1 or more
``F_WAIT``             one cycle for a registered product        1
=====================  ========================================  ==========

Every product of the fit is registered, so its consumer runs a cycle after
the operands settle, and ``F_WAIT`` gives that cycle where no other state
does. The angles of blocks 1 to 3 are held until block ``m0`` arrives, and
the recursion then runs over them in one batch. A stop abandons the point in
hand and leaves the channel's fit state as it was. The next burst's first UW
segment and ``F_INIT`` set it afresh. The cycle counts per point are given
in (Carrier recovery, Throughput).

``wfec_dmd_car_out`` keeps a queue of ``CAR_QUEUE`` = 2 fit states per
channel. When a channel's group needs its phase, the lowest such channel
passes through two preparation stages, which form the distance from the
state's centre and its product with the frequency, and load the channel's
28-bit phase accumulator and frequency. A channel is then ready, and issue
picks one ready channel with stored symbols a cycle, round robin.

================  ==============================================================
derotation stage  holds
================  ==============================================================
issue             store read, table index from the phase accumulator,
                  accumulator step
s1                channel, index, ``err``, ``last``, epoch
s2                the same, the sine table lookup
s3                stored symbol, cosine and sine, ``err`` with the store parity
s4                the four 16 x 16 products
queue             eight rounded and saturated symbols with their epoch
================  ==============================================================

Issue waits while the output queue could not take every symbol already in the
four stages. A queued symbol whose channel was stopped or changed epoch is
dropped at the head without being offered.

=================  ====  ======================================================
state per channel  bits  contents
=================  ====  ======================================================
layout walk        40    busy, drain, epoch, region, position counter, data
                         left, block number
burst figures      54    ``car_par_t``
store              19    count and write pointer
point sums         45    both parts and ``err``
points queued      4     the channel's points in the FIFO
fit state          363   phase, frequency, UW angles and sums, three held
                         angles, previous block, ``P``, reciprocal, centre,
                         ``err``
state queue        138   two fit states and their count
derotation         124   run, ready, phase, frequency, ``err``, index, data
                         left, group start, available, read pointer, symbols in
                         the pipeline
=================  ====  ======================================================

Demapper
--------

``wfec_dmd_demap`` takes one data symbol a cycle. Stage d1 selects the
channel's ``llr_gain``, d2 forms the two 16 x 17 products and d3 the two LLR
bytes. The bytes are packed into the channel's 64-bit word register, and the
fourth symbol or the burst's last completes the word, which is written into
the output buffer in the same cycle.

The output buffer is one ``wfec_ram_2p`` of ``CHANNELS x OUT_WORDS`` = 256
words of 65 bits (the word and its ``err`` flag) with parity. The channel is
the top three address bits, and each channel's part is a ring of 32 slots
with a write pointer, a covered pointer (the words that formed requests
cover) and a read pointer.

A request is formed for one channel a cycle, round robin over the channels
whose next request is complete in the buffer. It goes into a request FIFO of
``OUT_REQS`` = 16 entries towards the DMA and, with its channel, first slot
and length, into a job FIFO of the same depth. The beat reader reads the
job's words in order into a four-entry beat FIFO and reads only while the
FIFO has room for the words in the RAM's two cycles of latency. A beat's
``err`` is the stored flag or a parity error. Beats are read only for a job
whose request has been accepted (the job FIFO holds more entries than the
request FIFO) or whose request is on offer at the head of the request FIFO.
A request that is never offered therefore has no beat in the reader or the
beat FIFO.

Each channel counts its requests in the request FIFO and, of these, its stale
ones. ``stop[c]`` drops the channel's partial word, sets the write pointer back
to the covered pointer to free the completed words that no request covers, and
loads the stale count with the channel's queued count. The request at the head
is left out of the count when it was on offer and refused in the cycle before
the stop and is refused again, because it must still be offered. A one-bit
register records that the head was on offer and refused, and a head request
whose channel has a stale count, or is stopped in this cycle, is not offered
unless that bit is set. The channel's stale requests are its oldest ones in the
FIFO, so they reach the head before any request of its next burst.

A stale head is dropped once the job FIFO holds as many entries as the request
FIFO, which means that every accepted request has had all its beats read and
the job at the head of the job FIFO is the stale request's own. The drop pops
both FIFOs in one cycle, decrements the stale count, and advances the read
pointer by the job's length, so the words are released unread.

======================================  ================
state per channel                       bits
======================================  ================
word register, position, ``err``, live  64 + 2 + 1 + 1
address, words left, pad bytes          32 + 13 + 4
write, covered and read pointers        3 x 6
queued and stale request counts         2 x 5
======================================  ================

DMA
---

``wfec_dmd_dma`` has a read side for descriptors and a write side for reports
and LLRs, with the identifiers and attributes of (Ports). The two sides
report idle only when nothing is outstanding, which the halt waits for.

``wfec_dmd_dma_rd`` issues one 4-beat read per descriptor, with up to
``AXI_MAX_RD`` = 2 outstanding. Its AR channel is the engine's
``wfec_dma_addr`` with one client. A descriptor is one aligned burst, so the
request needs no split. A request is accepted only while no address waits on
the AR channel and the 8-entry read buffer, a ``wfec_fifo_ram``, has room for
every beat of the requests in flight. A buffer entry holds the beat, its
response and its last flag under one parity bit, and the head is passed to
the controller as soon as it is there.

``wfec_dmd_dma_wr`` holds one request at a time. A report is taken ahead of
an LLR request. The engine's ``wfec_dma_split`` keeps the request's address
and beats left and cuts it at 128-byte boundaries, and the engine's
``wfec_dma_addr`` with one client places each burst on the AW channel, where
the write ID 1 replaces its ID 0. The request's kind, channel, beat count and
pad bytes are kept beside the split. Each burst enters a W order FIFO and a B
order FIFO of ``AXI_MAX_WR`` = 2 entries, and both must have room before the
burst is issued. A report's four beats come from a 256-bit register loaded
with the request. LLR beats pass from the demapper's beat FIFO to the W
channel. A beat marked ``err`` and every later beat of its request go out with
``WSTRB`` zero, and the request's parity outcome waits in a three-entry FIFO
for its last response. Every response of an LLR burst is passed on at once
as ``wr_resp``, so that an error response is taken in its own cycle. Its
``err`` is the OR of the error responses of the request so far, and
``final_burst`` marks the request's last response, which alone carries the
parity flag and ends the request.

Controller
----------

``wfec_dmd_ctrl`` connects the modules below and combines their busy terms.

=======================  ========================================================
module                   contents
=======================  ========================================================
``wfec_dmd_ctrl_regs``   APB decode and read data, rings, interrupt, time base,
                         channel settings and enable times, coefficient and UW
                         tables with the written flags, threshold, loop gain,
                         counters, injection
``wfec_dmd_ctrl_fetch``  descriptor reads into a dispatch queue of ``PREFETCH`` =
                         4 entries, checks, early reports, head conversion and
                         dispatch, aborts before dispatch
``wfec_dmd_ctrl_conv``   start time to ``nominal``, span and deadline
``wfec_dmd_ctrl_chan``   two burst slots per channel, arming, ``active``,
                         ``stop``, watchdog, error ranking, LLR request and
                         response accounting, report fields
``wfec_dmd_ctrl_rpt``    round robin over nine report sources, report queue of
                         ``RPT_QUEUE`` = 20, report writes, ``RPT_TAIL``, counters
``wfec_dmd_ctrl_halt``   halt state, ``FATAL_INFO``, ``FATAL_ADDR``
=======================  ========================================================

The fetch issues one descriptor read at a time and reserves its queue entry
when the read is accepted. Beats fill the entry in order. The last beat
carries the reserved words 6 and 7, and the checks run in the cycle after it. A
failed read, a failed check, an abort or a disabled channel marks an entry
for an early report. One report register serves the head and the early
entries, the head first and then the oldest marked entry. Only the head is
converted and dispatched. A reported head keeps its queue entry until its
report has left the register for the report queue, so that the descriptor
behind it is not converted while the report queue is full.

``wfec_dmd_ctrl_conv`` halves the distance from sample 0 and divides it by
``R`` in 48 restoring steps, one quotient bit a cycle. It places the span in
one cycle and forms the deadline in nine shift-and-add steps over the bits of
``R``, so it needs no multiplier. Its done comes 59 cycles after its start,
and the head dispatches in the next cycle if its channel has a free slot.

Each ``wfec_dmd_ctrl_chan`` has two slots, each with a state (free, pending,
run, write, done), the burst, its acquisition result and the report fields.
A channel has at most one pending and one running burst. ``arm`` is high
while a slot is pending, none runs and no stop is settling, and the pending
bursts of all channels take turns on the shared ``burst`` bus. ``active`` is
the running slot's burst. The first failing cause in the rank order of
(Accesses that meet) is kept. A running burst that fails raises ``stop`` in
the next cycle, and its slot settles as (Errors, abort and watchdog) requires
before the channel arms again. An abort of the pending burst while ``arm`` is
high takes the same path with detail 1, because the tracker may take the burst
up in that cycle and pulse ``armed`` with the stop. A halt also raises ``stop``
when ``arm`` is high. LLR requests count against the running slot, or
against the slot that is settling. Responses belong to the older slot that
has requests outstanding. A younger burst that ran reports after the older.

``wfec_dmd_ctrl_rpt`` picks one finished burst a cycle, round robin from the
source after the last winner, over the fetch (source 0) and the eight
channels. Every report is written into the queue RAM, a ``wfec_ram_2p`` of
``RPT_QUEUE`` words of 214 bits with parity, and the oldest one is read back
whenever no report waits at the head. The RAM's output register holds the head
report with its parity bit until it is popped, and the next read follows in
the cycle after the pop. A report can be popped three cycles after it was
queued, and one report write is outstanding at a time. A parity error at the
queue head or an error response on the write raises the halt cause, and
``wfec_dmd_ctrl_halt`` then pulses a flush into every part, which drops the
queue, the dispatch queue and the slots and stops the running bursts.

``RPT_QUEUE`` is ``PREFETCH + 2 * CHANNELS``. A fetched descriptor whose report
has not been written is held in an entry of the dispatch queue, in one of the
two burst slots of its channel or in the report queue. Reports pile up while
the report ring is full or report writes are slow. A report that finds the
queue full keeps its slot or entry, and a channel without a free slot stops
dispatch for every descriptor behind it. With 20 entries the queue takes the
reports of everything that the dispatch queue and the slots hold at one time.
With a ring of up to 16 entries no report ever waits for the queue, because
no more than 16 bursts are in flight. With a larger ring that stays full,
fetching goes on until the bursts in flight reach the ring size, and the
reports beyond the twentieth then wait in their slots.

A burst's tag is its 16-bit descriptor number (``TAG_W``), the fetch's read
pointer counted without the ring's wrap. The tag travels with the burst
through the dispatch queue, the channel slot and the report queue, whose RAM
word widens with it, and leaves in report word 6. The report's index is the
tag's low ``L`` bits. ``ABORT`` compares its 16 bits with the four dispatch
entries and the two slots of each channel. A slot can be read again while its
earlier burst is in flight, because the tags stay unique. The fetch counts
the bursts in flight with a tag in each half of the number space, adding one
at a read decision and taking one off when a report write is answered with
OKAY, from the tag in the report's data. A read whose tag starts a half waits
until that half's count is zero. A ring restart clears the counts, and a
halt leaves them to that restart.

Arbitration
-----------

================  =======================  ====================================
point             owner                    rule
================  =======================  ====================================
filter input      ``wfec_dmd_ddc``         round robin from the channel after
                                           the last grant, over queues
                                           non-empty at the start of the cycle
filter start      ``wfec_dmd_mf``          pairs in completion order, at most
                                           every second cycle
buffer read port  ``wfec_dmd_sbuf``        acquisition or tracker, the loser of
                                           the last conflict first, the
                                           acquisition after reset
acquisition       ``wfec_dmd_acq_sched``   earliest deadline, then the lowest
                                           channel
tracker reads     ``wfec_dmd_trk_fetch``   held request first, then round robin
symbol start      ``wfec_dmd_trk``         round robin over ready channels, at
                                           most every second cycle
fit               ``wfec_dmd_car_fit``     points in arrival order
group phase       ``wfec_dmd_car_out``     lowest channel that needs one
derotation        ``wfec_dmd_car_out``     round robin over ready channels
write request     ``wfec_dmd_demap``       round robin over channels with a
                                           complete request
write side        ``wfec_dmd_dma_wr``      report ahead of an LLR request
report            ``wfec_dmd_ctrl_rpt``    round robin over the fetch and the
                                           eight channels
early report      ``wfec_dmd_ctrl_fetch``  head first, then the oldest marked
                                           entry
``burst`` bus     ``wfec_dmd_ctrl``        one channel a cycle in turn
================  =======================  ====================================

Multipliers
-----------

No multiplier is shared between units. Inside a unit the sharing is as
listed.

=======================  =====  =================  ====================================
unit                     count  size               use
=======================  =====  =================  ====================================
``wfec_dmd_ddc``         32     12 x 16            mixer, four in each lane
                         16     24 x 12            gain, two in each lane
``wfec_dmd_mf``          16     17 x 16            all channels, each used twice an
                                                   output
``wfec_dmd_acq_corr``    8      16 x 16            sample powers of the new and the
                                                   leaving pair
                         2      16 x 16            segment power
                         2      8 x 30             threshold product in two halves
``wfec_dmd_acq_est``     4      20 x 20            complex multiplier, shared by every
                                                   estimator step
                         2      32 x 9             scalar multiplier, shared by every
                                                   estimator step
                         1      3 x 16             phase at the UW centre
``wfec_dmd_trk_interp``  8      16 x 16            mid and on-time interpolants of
                                                   every symbol
``wfec_dmd_trk_loop``    4      16 x 16            Gardner error
``wfec_dmd_car_fit``     8      29 x 9 to 32 x 21  UW mean and slope, lead, spacing,
                                                   pair product (one for all four parts
                                                   of ``P``), two recursion gains,
                                                   per-symbol frequency
``wfec_dmd_car_out``     4      16 x 16            derotation
                         1      29 x 19            group phase
``wfec_dmd_demap``       2      16 x 17            LLR gain
=======================  =====  =================  ====================================

Throughput and latency
----------------------

The figures below hold by construction and add to those of the
specification. The tracker's eight cycles a symbol, the carrier's fit cycles,
the buffer's read latency and the acquisition bound are given there.

=======  ================================================================
cycles   path
=======  ================================================================
16       input sample to ``ddc_valid`` of the CIC output it completes, no
         other queue waiting
8        ``ddc_valid`` of a pair's second input to ``mf_valid``, empty
         queue
1, 2     ``mf_valid`` of a word's fourth sample to its RAM write, to the
         ``wr_idx`` step
8G + 73  estimator start to done
17       CORDIC start to done (acquisition)
4, 7     symbol start to ``trk_valid``, to the loop update
1, 2     ``trk_valid`` to the store write or the point sum
5        derotation issue to ``car_valid``
3        ``car_valid`` to the output buffer write
59       conversion start to done
=======  ================================================================

Assertions
----------

Each module checks its own interface and invariants at its end. The RAM
wrappers and FIFOs check their usual rules.

=======================  ======================================================
module                   holds
=======================  ======================================================
``wfec_dmd_top``         in reset no APB ready, interrupt, AXI valid or ready
``wfec_dmd_ddc``         the queues together hold no more samples than channels
                         enabled, no push into a full queue, one-hot grants to
                         non-empty queues only
``wfec_dmd_ddc_lane``    the lane is empty at a restart, ``R`` within 4 to 256
                         while enabled, outputs at least ``R_MIN`` cycles apart
``wfec_dmd_mf``          queue within ``MF_QUEUE_DEPTH``, no push into a full
                         queue, no pop or output in two consecutive cycles, one
                         bank written at a time, the two product cycles of
                         consecutive outputs never overlap
``wfec_dmd_sbuf``        one read accepted a cycle and every request accepted
                         or held, one filter sample every second cycle at most,
                         refused requests stay stable, writes on word
                         boundaries
``wfec_dmd_acq``         reads held while refused, responses only for reads in
                         flight, no push into a full FIFO, one-hot take, legal
                         ``uw_len`` and ``W`` at the take, nothing in flight at
                         ``ACQ_DONE``, ``acq_req`` low after its take
``wfec_dmd_acq_sched``   at most one winner, and one whenever a request is
                         eligible
``wfec_dmd_acq_corr``    a dropping shift never follows a shift, candidates
                         within range, ``G`` within 2 to 4 while issuing
``wfec_dmd_acq_est``     CORDIC started only when idle, divider done by the
                         estimator's done, start only when idle, one complex
                         product in flight
``wfec_dmd_acq_cordic``  start only when idle, done only when idle
``wfec_dmd_trk``         read held while refused, starts at most every second
                         cycle, the next symbol's first word is this one's or
                         the next, one symbol in flight per channel, ``armed``
                         and ``late`` exclusive, ``acq_taken`` only for
                         requesting channels
``wfec_dmd_trk_fetch``   responses only with tags queued, no request into a
                         full tag FIFO, ask and got pointers within
                         ``TRK_AHEAD`` of the symbol, responses only for
                         channels with reads out
``wfec_dmd_trk_interp``  a symbol holds the multipliers for two cycles
``wfec_dmd_trk_loop``    the on-time interpolant follows its mid one in the
                         next cycle on the same channel, no two mid
                         interpolants in consecutive cycles
``wfec_dmd_car``         ``car_valid`` only with ``demap_space``, store writes
                         to a known address
``wfec_dmd_car_in``      symbols only with ``car_space``, no push into a full
                         point FIFO, store count within ``SSTORE_DEPTH``,
                         releases only of stored symbols
``wfec_dmd_car_fit``     pops only a valid point, ``F_BLK`` never for block 0,
                         a state held while refused
``wfec_dmd_car_out``     state queues within ``CAR_QUEUE``, available count
                         within the store, a ready channel has a state, no push
                         into a full output queue, symbols in flight bounded
``wfec_dmd_demap``       request and job FIFOs never overflow, no push into a
                         full beat FIFO, request and beat held while refused,
                         each channel within its 32 slots, a stale request
                         dropped only before its first beat is read, from a
                         stop until the channel forms its next request only
                         the request refused in the cycle before is offered,
                         formed requests within the burst's range, 16 beats
                         and one 4 KB page, with the padding on the last
``wfec_dmd_dma``         an LLR take only with its ready, report and LLR
                         responses never in one cycle
``wfec_dmd_dma_rd``      no push into a full buffer, read data only with reads
                         out, address held while refused and 32-byte aligned,
                         quiet in reset
``wfec_dmd_dma_wr``      bursts out within ``AXI_MAX_WR``, responses only for
                         issued bursts, parity FIFO in step, address and data
                         held while refused, bursts within 128 bytes and 4 KB,
                         legal LLR requests, every accepted beat sent, quiet in
                         reset
``wfec_dmd_ctrl``        one dispatch and one report taken a cycle, no new
                         descriptor read while halted
``wfec_dmd_ctrl_regs``   errors only with ready, quiet in reset, ring size
                         within 1 to 8, at most one injection armed, known
                         address in an access
``wfec_dmd_ctrl_fetch``  queue and reads within ``PREFETCH``, read and report
                         held while refused, one-hot dispatch to a free slot,
                         beats only for reads out, four beats a descriptor, no
                         failed entry converted or dispatched, a failed entry
                         reported within ``PREFETCH`` chances
``wfec_dmd_ctrl_conv``   start only when idle with legal ``R`` and ``W``,
                         remainder below ``R``
``wfec_dmd_ctrl_chan``   one pending and one running slot at most, dispatch
                         only into a free slot, ``armed`` and ``late`` only
                         after ``arm``, an ``armed`` burst running or met by
                         ``stop``, responses and takes owned by a slot,
                         report held while refused
``wfec_dmd_ctrl_rpt``    one source taken a cycle, responses only for a write
                         out, write held while refused, a waiting source taken
                         before any other is taken twice, queue count equal to
                         the reports stored, being read and at the head, no
                         push into a full queue
``wfec_dmd_ctrl_halt``   draining only while halted, no restart while draining
=======================  ======================================================

Memories
--------

Every RAM sits behind ``wfec_ram_2p`` or inside ``wfec_fifo_ram``, with one
parity bit per write unit, and returns data and error flags two cycles after
the read. Arrays over 4,096 bits map to IHP SG13G2 SRAM macros when
``WFEC_SRAM_MACROS`` is defined, chosen by ``wfec_ram_tile`` as for the engine
(the engine's microarchitecture document, Memories). Smaller arrays stay in
flops.

======================  =====================  ====================  ============
RAM                     owner                  words x bits          ports
======================  =====================  ====================  ============
sample buffer           ``wfec_dmd_sbuf``      1,024 x 4 x (33 + 1)  1W 1R, whole
symbol store            ``wfec_dmd_car``       4,096 x (33 + 1)      1W 1R
output buffer           ``wfec_dmd_demap``     256 x (65 + 1)        1W 1R
delay line banks        ``wfec_dmd_mf``        16 x 8 x (64 + 1)     1W 1R, whole
descriptor read buffer  ``wfec_dmd_dma_rd``    8 x (67 + 1)          FIFO
report queue            ``wfec_dmd_ctrl_rpt``  20 x (214 + 1)        1W 1R, whole
======================  =====================  ====================  ============

The added bit is the parity bit of each write unit. ``wfec_ram_tile`` picks
the tiling with the smallest total macro area.

======================  ====================================================
RAM                     mapping
======================  ====================================================
sample buffer           five ``RM_IHPSG13_2P_1024x32_c2_bm_bist`` in one
                        row, 1.32 mm2
symbol store            twelve ``RM_IHPSG13_2P_1024x16_c2_bm_bist``, four
                        rows of three, 1.86 mm2
output buffer           five ``RM_IHPSG13_2P_256x16_c2_bm_bist`` in one row,
                        0.29 mm2
delay line banks        flops, 520 bits a bank
descriptor read buffer  flops, 544 bits, behind the four-entry prefetch
                        queue of ``wfec_fifo_ram``
report queue            seven ``RM_IHPSG13_2P_64x32_c2`` in one row,
                        0.37 mm2
======================  ====================================================

The arrays below stay in flops although they hold more than 1,024 bits. They
come from a Yosys pass over the design without ``WFEC_SRAM_MACROS``
(``read_slang -f rtl/wfec_dmd.f --top wfec_dmd_top``, ``proc``,
``flatten``, ``memory_collect``), which lists every inferred memory with its
width and size and sums the flip-flop bits of each register. The descriptor
entries of the dispatch queue and the coefficient registers hold exactly
1,024 bits each.

============================  =======================  ==========================
array                         bits                     reason
============================  =======================  ==========================
``wfec_dmd_trk_fetch`` cache  8 x 4 x 132 = 4,224      two words of any channel
                                                       are read in the cycle a
                                                       symbol starts, while a
                                                       response is written
``wfec_dmd_acq_corr`` lines   2 x 64 x 32 = 2 x 2,048  shifted on every pair and
                                                       read 16 taps at a time at
                                                       any segment offset
``wfec_dmd_trk`` bursts       2 x 8 x 231 = 2 x 1,848  pending and active copies,
                                                       every channel's arming
                                                       condition and deadline are
                                                       evaluated in every cycle
``wfec_dmd_car_out`` queues   8 x 2 x 68 = 1,088       fit states, read for any
                                                       channel by the phase
                                                       preparation while the fit
                                                       writes
``wfec_dmd_acq`` word FIFO    8 x 132 = 1,056          below 4,096 bits
============================  =======================  ==========================

The same pass lists the constant tables as ROMs, which map to logic (Constant
tables). On an earlier tree it counted 50,271 flip-flop bits in registers
outside the memories. It has not been run on this tree, whose registers also
include the gain register of the front end (128 bits), the tracker fetch's
written flags (32 bits), the fetch's counts of bursts in flight (18 bits),
8 more tag bits in each of 4 dispatch entries and 16 slots, and the
demapper's stale counts.

Reset
-----

Reset is synchronous and active low. Registers that only carry data
beside a valid bit have no reset, and neither have the RAMs, the FIFO stores,
the fetch cache, the candidate delay lines, the burst copies of the tracker
and the per-channel fit state. Each of these is read only under a valid bit,
a count or a pointer that reset clears, so its content after reset is never
used (Clock and reset).

========================  ==================================================
part                      reset state
========================  ==================================================
pipelines                 every valid bit low
channel settings          ``CH_R`` 4, other settings, coefficient and UW
                          tables, written flags and enables zero
time base and its shadow  zero
load figures              ``2**24 / R_MIN`` with ``R_MIN`` as the converted
                          copy
RAM contents              not reset, masked by the fill count (delay lines),
                          the history check (sample buffer), the store count
                          (symbol store) and the pointers (output buffer,
                          report queue)
APB                       ``o_pready`` high from the second edge after
                          reset, through two registers
AXI                       valids and readies gated with ``i_rst_n``, the DMA
                          sides ready one cycle after reset
``o_irq``                 gated with ``i_rst_n``
========================  ==================================================

Constant tables
---------------

=======================  ===========  ======================================
module                   entries      contents and source
=======================  ===========  ======================================
``wfec_dmd_ddc_sine``    256 x 15     NCO quarter-wave sine,
                                      ``scripts/gen_dmd_tables.py``
``wfec_dmd_ddc_load``    253 x 25     load figure,
                                      ``scripts/gen_dmd_tables.py``
``wfec_dmd_car_sin``     257 x 15     carrier quarter-wave sine, no
                                      generator in the repository, equal to
                                      the model's table in
                                      ``dv/model/wfec_dmd_model/car.py``
``wfec_dmd_trk_interp``  64 x 4 x 16  interpolator taps, a function at
                                      elaboration
``wfec_dmd_acq_est``     256 x 16     reciprocals, an expression at
                                      elaboration
``wfec_dmd_car_fit``     2 x 33 x 17  recursion gains, functions at
                                      elaboration
``wfec_dmd_acq_cordic``  16 x 20      arctangents, literal constants
``wfec_dmd_car_fit``     14 x 16      arctangents, literal constants
=======================  ===========  ======================================

``scripts/gen_dmd_tables.py`` writes both front-end tables, and with
``--check`` compares them with the files instead. Both files carry a header
line that names the generator. The carrier table holds ``round(2**14 *
sin(pi r / 512))`` for ``r`` = 0 to 256, and ``wfec_dmd_car_sin`` derives the
cosine and the other quadrants from it.

Connections between units
-------------------------

Signals are named from the side that drives them. A ``valid`` without a
``ready`` cannot be refused. Per-channel pulses (``armed``, ``late``,
``overrun``, ``stop``) last one cycle.

Sample path
~~~~~~~~~~~

=============================  ==========  ==================================
signal                         from, to    meaning
=============================  ==========  ==================================
``ch_enable[CHANNELS]``        ctrl, ddc,  channel enabled, a rising edge
                               mf, sbuf    restarts the channel's lane, delay
                                           line and buffer
``ch_r[CHANNELS][R_W]``        ctrl, ddc   decimation R
``ch_gain[CHANNELS][GAIN_W]``  ctrl, ddc   gain register
``ch_nco[CHANNELS][NCO_W]``    ctrl, ddc   NCO frequency word
``ch_cset[CHANNELS][CSET_W]``  ctrl, mf    coefficient set
``coef[COEF_SETS][MF_COEFS]``  ctrl, mf    coefficients, ``COEF_W`` bits each
``ch_load[CHANNELS][LOAD_W]``  ddc, ctrl   the channel's load figure for the
                                           load rule
``uw[UW_SLOTS][2*UW_MAX]``     ctrl, acq,  the UW table, two bits a symbol
                               car
``threshold[THRESHOLD_W]``     ctrl, acq   ``THRESHOLD``, copied when a burst
                                           is taken
``loop_gain[32]``              ctrl, trk   ``LOOP_GAIN``, copied when a burst
                                           is armed
``time[TB_W]``                 ctrl        the time base, used by the
                                           conversion inside the controller
                                           and by no other unit
``ddc_valid``, ``ddc_smp``     ddc, mf     one ``dmd_smp_t`` a cycle at most
``mf_valid``, ``mf_smp``       mf, sbuf    one ``dmd_mf_smp_t`` every two
                                           cycles at most, ``err`` marks a
                                           sample whose delay line had a
                                           parity error
=============================  ==========  ==================================

Sample buffer ports
~~~~~~~~~~~~~~~~~~~

A buffer word holds ``SBUF_GROUP`` consecutive samples of one channel. Sample
index ``n`` of a channel (counted from zero at its enable) lies in word
``n / SBUF_GROUP`` of the channel's ring, at lane ``n mod SBUF_GROUP``.

==================================  ==========  ==================================
signal                              from, to    meaning
==================================  ==========  ==================================
``wr_idx[CHANNELS][SIDX_W]``        sbuf, trk   samples of the channel that can be
                                                read, always a multiple of
                                                ``SBUF_GROUP``
``hold_valid``, ``hold_idx``        trk, sbuf   per channel, the channel holds
                                                samples from ``hold_idx``
                                                (``SIDX_W`` bits) on
``overrun[CHANNELS]``               sbuf, ctrl  a write overwrote a held sample
``acq_rd_valid``, ``acq_rd``        acq, sbuf   read request (``dmd_sbuf_rd_t``,
                                                the index of the word's first
                                                sample), refused by
                                                ``acq_rd_ready``
``acq_rdata_valid``, ``acq_rdata``  sbuf, acq   ``dmd_sbuf_word_t`` in request
                                                order
``trk_rd_*``, ``trk_rdata_*``       trk, sbuf   second read port, the same form
==================================  ==========  ==================================

Burst flow
~~~~~~~~~~

========================================  ==========  ==================================
signal                                    from, to    meaning
========================================  ==========  ==================================
``arm[CHANNELS]``                         ctrl, trk   the channel has a pending burst
                                                      and none running
``burst``                                 ctrl, trk   pending burst (``dmd_burst_t``) of
                                                      channel ``burst.ch``, which turns
                                                      to the next channel every cycle
``active[CHANNELS]``                      ctrl, car,  the running burst
                                          demap       (``dmd_burst_t``) from the cycle
                                                      after ``armed`` until its last LLR
                                                      request is taken or it fails
``active_valid[CHANNELS]``                ctrl        a burst is running, no load in the
                                                      top
``llr_gain[CHANNELS][GAIN_W]``            ctrl,       the running burst's LLR gain,
                                          demap       fixed or from ``acq_done``
``armed[CHANNELS]``                       trk, ctrl   the burst is running and its span
                                                      start is held
``late[CHANNELS]``                        trk, ctrl   the span start had left the buffer
                                                      at arming
``acq_req``, ``acq_burst``                trk, acq    per channel, the span is in the
                                                      buffer and waits for acquisition
``acq_taken[CHANNELS]``                   acq, trk    acquisition started
``acq_done``, ``acq_ch``, ``acq_result``  acq, trk,   ``dmd_acq_result_t`` of one burst
                                          ctrl
``trk_valid``, ``trk_sym``                trk, car    one ``dmd_sym_t`` a cycle at most,
                                                      in burst order per channel (UW,
                                                      then data and pilots)
``car_space[CHANNELS]``                   car, trk    the channel may send one more
                                                      symbol
``trk_rate[CHANNELS][16]``                trk, ctrl   loop rate at the burst's last
                                                      symbol
``car_valid``, ``car_sym``                car, demap  one ``dmd_dsym_t``, data symbols
                                                      only
``demap_space``                           demap, car  the demapper takes a symbol
``stop[CHANNELS]``                        ctrl, acq,  end the channel's running burst
                                          trk, car,   now
                                          demap
========================================  ==========  ==================================

LLR writes
~~~~~~~~~~

==================================  ==========  ==================================
signal                              from, to    meaning
==================================  ==========  ==================================
``dmap_req_valid``, ``dmap_req``    demap, dma  LLR write request
                                                (``dmd_wr_req_t``), refused by
                                                ``dmap_req_ready``
``dmap_beat_valid``, ``dmap_beat``  demap, dma  its beats (``dmd_wr_beat_t``) in
                                                request order, refused by
                                                ``dmap_beat_ready``
``llr_offer``, ``llr_offer_ch``     dma, ctrl   a request is on offer, and its
                                                channel
``llr_take``, ``llr_take_ch``       dma, ctrl   the DMA took a request, its
                                                channel, and with
                                                ``llr_take_last`` its ``last``
                                                flag
``wr_resp_valid``, ``wr_resp``      dma, ctrl   ``dmd_wr_resp_t`` of each LLR
                                                burst in request order, with
                                                ``wr_resp_parity`` the parity flag
                                                of the request's final burst
==================================  ==========  ==================================

Descriptors and reports
~~~~~~~~~~~~~~~~~~~~~~~

=======================================  ==========  ==================================
signal                                   from, to    meaning
=======================================  ==========  ==================================
``desc_rd_valid``, ``desc_rd_addr``      ctrl, dma   read of one descriptor, refused by
                                                     ``desc_rd_ready``
``desc_beat_valid``, ``desc_beat_data``  dma, ctrl   its four beats in issue order,
                                                     ``desc_beat_last`` on the fourth
``desc_beat_err``, ``desc_beat_resp``    dma, ctrl   error response on the beat and its
                                                     code
``desc_beat_parity``                     dma, ctrl   parity error in the read buffer
``rpt_wr_valid``, ``rpt_wr_addr``        ctrl, dma   report write of the four beats of
                                                     ``rpt_wr_data``, refused by
                                                     ``rpt_wr_ready``
``rpt_resp_valid``, ``rpt_resp_err``     dma, ctrl   its response
``dma_idle``                             dma, ctrl   no request, burst or response
                                                     outstanding on either side
=======================================  ==========  ==================================

Parity injection
~~~~~~~~~~~~~~~~

Each unit with a parity-protected store takes ``inject_arm`` (its group is
selected in ``ERR_INJECT``) and returns ``inject_taken`` for the cycle whose
write took the injection. The controller then clears ``ERR_INJECT``. Both
vectors are indexed by ``dmd_group_e``. The report queue (``GRP_RPT``) is
served inside the controller, so its bits and those of group 0 are tied off
in the top.

==============  ===========  ====================================
group           from, to     store
==============  ===========  ====================================
``GRP_MF``      ctrl, mf     delay line banks
``GRP_SBUF``    ctrl, sbuf   sample buffer
``GRP_SSTORE``  ctrl, car    symbol store
``GRP_OUT``     ctrl, demap  output buffer
``GRP_DMA_RD``  ctrl, dma    descriptor read buffer
``GRP_RPT``     ctrl         report queue, inside the controller
==============  ===========  ====================================
