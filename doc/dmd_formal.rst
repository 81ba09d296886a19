Demodulator proofs
==================

The SymbiYosys proofs of the demodulator are in ``formal/dmd_*``. Each harness
drives one unit from free inputs, under assumptions that restate what the
specification requires of the units around it, and checks the unit's own
promises with immediate assertions. The sizes are reduced through defines of
``wfec_dmd_pkg`` (``WFEC_DMD_CHANNELS``, ``WFEC_DMD_RING_LOG2`` and
``WFEC_DMD_SBUF_DEPTH``), so the RTL is proved as written. Every property is
also written as a concurrent assertion at the end of its unit, or in
``wfec_dmd_ctrl`` for the properties of the controller as a whole, and these
run in every demodulator top-level test. The exceptions are the two bounds of
the channel-slot proof, which count the harness's own response times, its
checks of LLR requests against reports and of the detail of a burst withdrawn
before ``armed``, which follow the harness's own record of the tracker's
bursts, and the invariants that only help the induction of the demapper proof.
In simulation the slot assertions that every take belongs to a running or
settling slot and every response to a slot with requests outstanding stand in
for the request checks.

``make formal`` runs the default tasks of every ``.sby`` file and requires
``DONE (PASS`` from each. The tasks that show a known fault are not default
tasks and are run by name (``sby -f`` with the file and the task).

Proofs
------

==========================  ====================  ===============  ==========
proof                       method and depth      sizes            time
==========================  ====================  ===============  ==========
``formal/dmd_acq_sched``    k-induction, closed   four channels    3 s
                            at depth 3
``formal/dmd_sbuf``         bounded, depth 30     two channels,    213 s
                                                  8 samples
``formal/dmd_demap``        k-induction, closed   two channels     32 s
                            at depth 4
``formal/dmd_ctrl_fetch``   bounded, depth 24     two channels,    378 s
                                                  ring of four,
                                                  3-bit numbers
``formal/dmd_ctrl_chan``    bounded, depth 30     one channel,     513 s
                                                  2-bit numbers
==========================  ====================  ===============  ==========

The times are wall-clock times of all default tasks of one file, cover
included, run with ``sby -j 1`` beside other jobs on the shared machine.

Acquisition order
~~~~~~~~~~~~~~~~~

``formal/dmd_acq_sched`` proves that the acquisition scheduler takes only a
request in its second cycle or later, never a stopped channel, exactly one
channel and only while the unit is idle, and that it takes the request with
the earliest deadline by the signed 32-bit difference, the lower channel on a
tie. An idle unit with an eligible request always takes one. The harness
requires that a request keeps its deadline until it is taken and falls in the
cycle after a take or a stop, and that the deadlines of waiting requests lie
within 2**30 cycles of one another. The specification orders deadlines that
lie within 2**31 cycles of one another, but three or more such deadlines can
form a cycle in which no request is earliest.

Sample buffer hold
~~~~~~~~~~~~~~~~~~

``formal/dmd_sbuf`` watches one word of one channel from the cycle in which
the word is in the history and covered by the hold, as long as the hold keeps
covering it. A read of the word accepted in that time must return the four
samples that were written into it, unless the channel's overrun pulses
between the start of the watch and the response. Each filter output carries
its own sample index and a set ``err`` flag, so a response from another word
or a refused read cannot match. The hold stays at or behind the write index,
filter outputs come at most every other cycle and never in the first cycle of
an enable, and error injection is off. At depth 30 a channel writes up to 15
samples, which fills its ring, overwrites the first word and reads it back.
Indices stay below 256, so the wrap of the 32-bit index is not covered.

LLR requests
~~~~~~~~~~~~

``formal/dmd_demap`` proves without a bound that every request the demapper
forms lies inside its burst's output range, from ``out_addr`` to
``out_addr + 8 * ceil(N / 4)``, has 1 to 16 beats, stays in one 4 KB page,
carries ``last`` exactly when it ends the range and carries the padding
``8 * ceil(N / 4) - 2 * N`` on the last request and zero on the others. The
harness holds a burst's output address and length from its first symbol until
its last request is formed or a stop, and ranges do not wrap at ``2**32``.
Symbol values and gains are zero and the output buffer is a cut point, because
no request depends on them. The requests are checked where the demapper forms
them, and the request queue in front of the port is taken as correct.

The same proof covers the stop rule. From the cycle of ``stop[c]`` until the
harness arms the channel's next burst, a request of the channel is on offer
only if it was on offer and not accepted in the cycle before. This includes a
request formed in the cycle of the cause and one queued behind another
channel's request. The induction holds through invariants that count each
channel's requests in the queue and its stale ones, and relate the request
kept over the stop to the harness's record of offers. The concurrent assertion
in ``wfec_dmd_demap`` checks the rule from the stop until the channel forms
its next request, because the demapper does not see the next burst armed.

Report paths
~~~~~~~~~~~~

The controller is proved in two parts, because a harness around the whole of
``wfec_dmd_ctrl`` reached only depth 23 in five minutes.

``formal/dmd_ctrl_fetch`` proves that no descriptor number is given to a
read while a burst with that number is in flight, that ``DESC_HEAD`` counts the
reads whose last beat has arrived, that the reads decided, which a
``DESC_TAIL`` write must keep, include a decision in the current cycle, that
a read goes to the slot of its own pointer, that every fetched descriptor
leaves the dispatch queue once, by a report of its own or by a dispatch to its
channel, that dispatches keep ring order, and that a descriptor that fails its
read or a check, or is aborted before dispatch, is reported within
``(PREFETCH + 1) * (CHANNELS + 1)`` cycles of the last beat of its read or of
the ``ABORT`` write, whichever is later. At two channels that is 15 cycles, and
at eight it is the specification's 45. The harness computes the checks of
Checks in the specification from the beats itself. The conversion is replaced
by a stand-in that answers within four cycles with a free late flag, reads are
ready and every beat arrives within three cycles, and a waiting report is
taken within ``CHANNELS + 1`` cycles. ``DESC_TAIL`` stays within a ring of
``DESC_HEAD`` and never withdraws a read that has been decided, as the
registers enforce. ``RPT_TAIL`` advances only over
descriptors that have left the dispatch queue, in any order, and the harness
names the descriptor number of each report that it passes. Descriptor
numbers are 3 bits wide in the proof. They wrap only after about 28 cycles,
beyond the depth, so the wait at the start of a half is left to a directed
test of the fetch in ``dv/unit/dmd_ctrl``, built with 3-bit numbers, which
holds burst 0 in flight and requires the fetch to wait at number 0 of the
next lap until that burst's report. The first descriptor can
arrive by cycle 6, so a miss of the bound can show within depth 24 only for
the first few descriptors.

``formal/dmd_ctrl_chan`` proves for one channel's two burst slots that every
report names a dispatched burst that has no report yet, that bursts that ran
report in the order in which they ran, that an ``ABORT`` of the running burst
stops it in the next cycle, that an aborted pending burst is reported within 8
cycles, and that a slot without a burst running or armed is reported within 16
cycles. An ``ABORT`` or a disable in the cycle of ``armed`` finds the burst
running, so it is stopped in the next cycle, and an aborted burst that was
armed is reported with detail 2. An ``ABORT`` in the cycle before ``armed``
meets a ``stop`` in the cycle of ``armed`` and gives detail 1. The tracker
never runs a burst without a stop unless the channel presents it as active,
and no LLR request of a burst is taken or answered after its report, nor is
one outstanding at the report. The harness's tracker takes the pending burst
up in a cycle with ``arm`` high and ``stop`` low and answers in the next
cycle, as Arming in the specification requires, and the ``ABORT`` and the
enable are free in every cycle, the one before ``armed`` included. A disable
lowers ``arm`` in its own cycle and therefore cannot come one cycle before
``armed``. Requests, write responses and the report handshake each complete
within three cycles, and the watchdog is off. Each write response of the
harness ends its request, so an error response on an earlier burst of a
request is checked only by the top-level cases. The checks of responses
against reports take most of the proof's time.

The report queue and ring (``wfec_dmd_ctrl_rpt``) are not part of either
proof. The assertions in ``wfec_dmd_ctrl`` check the whole path in simulation:
one report queued and one written per fetched descriptor, no descriptor
number given twice to bursts in flight, dispatch in ring order, the order of bursts that ran on each channel, the bound of 45
cycles while the report queue takes reports, and the stop after an abort of a
running burst. The bound there starts from the fetch unit's own check result, where the
proof computes the checks itself.

