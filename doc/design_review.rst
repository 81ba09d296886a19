Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported only faults they could
show. A second review of the plan added cases 12 to 16. Each row gives the
failing case, its severity, the fix, and the test or run that covers it.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - no.
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A K = 40 turbo job (M = 12) never writes addresses 12 to 15 of the
       last word, and a convolutional job writes lane 0 only. A wrapper that
       checks whole words reports parity errors on healthy jobs.
     - high
     - One parity bit and one error flag per write unit. A reader acts only
       on the flags of the units it consumes.
     - ``tc_k40_after_random`` (random initial RAM contents)
   * - 2
     - Job 7 fails admission while job 5 executes for about 47,500 cycles.
       Ring order holds its completion far past 2,000 cycles.
     - high
     - The recovery figure counts from the later of the event and the
       completion write of the job ahead, with ring space free.
     - ``builtin_err_*`` (recovery time measured for the oldest and a younger
       job)
   * - 3
     - A completion write gets SLVERR and the engine halts. Jobs behind it
       never complete, the engine is never idle and ``RING_SIZE`` cannot
       restart it.
     - high
     - A halt flushes and drains every job, records the first ring index
       without a completion, and counts as idle.
     - ``builtin_fatal``
   * - 4
     - Reset with a write burst half sent and reads outstanding. The first
       fetch after reset receives stale beats.
     - high
     - ``i_rst_n`` is asserted together with the interconnect's reset. The
       testbench resets its AXI model with the engine.
     - ``builtin_reset``, ``reset_mid_traffic``, ``reset_during_load``
   * - 5
     - A HARQ job combines and writes the buffer during Load, then fails.
       The retry combines the same LLRs twice.
     - medium
     - HARQ write-back happens in Write-back, only for a job without error,
       and the completion reports none, partial or full.
     - ``harq_failed_first``, ``harq_two_attempts``
   * - 6
     - At M = 416 window 0 writes a segment's start metric before the
       previous segment's last window reads it, and at M = 64 the two meet
       on one port.
     - high
     - The segment-crossing vectors are held in registers and copied at the
       end of each half-iteration.
     - ``tc_m64_m68_m416``, SISO unit testbench at M = 12, 64, 68 and 416
   * - 7
     - Encoder input bits pass through the LLR unpacker, which drops bits 7
       and 6.
     - high
     - The load stream has a raw mode for encoder input.
     - ``enc_tc``, ``enc_cc``
   * - 8
     - With P1 and P2 in one RAM each parity beat needs two writes, and the
       first K = 4096 load overruns its budget.
     - medium
     - P1 and P2 are separate RAMs with one masked write each per beat.
     - ``tc_throughput``
   * - 9
     - Firmware reads ``CPL_TAIL``, writes ``CPL_HEAD``, then clears a
       write-1-to-clear completion bit, losing a completion that arrived in
       between.
     - medium
     - The completion interrupt is the level ``CPL_TAIL != CPL_HEAD``.
     - ``builtin_irq``
   * - 10
     - Rate 1/3 Viterbi with every LLR at +31 reaches an ACS difference of
       558, past a 10-bit modulo range.
     - high
     - Viterbi path metrics are 11 bits in flops. The formal spread check
       covers the Viterbi ACS.
     - ``cc_k40``, ``cc_k512``, ``formal/vit`` (bounded), Viterbi unit
       testbench
   * - 11
     - The final CRC at one bit per lane a cycle takes 1,024 cycles at
       M = 1,024.
     - medium
     - The partial CRCs take eight bits per lane a cycle.
     - ``tc_throughput``
   * - 12
     - Two attempts of one block are queued as jobs n and n + 1 with one
       HARQ buffer. Job n + 1 reads the buffer before job n writes it back,
       and attempt n is lost.
     - high
     - A job's HARQ read waits until every older HARQ job has finished its
       write-back or stopped.
     - ``harq_back_to_back``
   * - 13
     - The first attempt of a block with ``harq_en`` combines with stale
       contents of the HARQ buffer.
     - medium
     - Descriptor bit ``harq_first`` skips the read and still writes back.
     - ``harq_two_attempts`` (first attempt with ``harq_first``)
   * - 14
     - An abort or bus error stops a job whose read never returns. Only a
       watchdog flush had a drain limit, so the engine waits forever.
     - high
     - Every stop starts the drain timer, and its expiry halts the engine
       with the bus-hang cause.
     - ``builtin_err_hang``
   * - 15
     - Two long jobs are queued with a watchdog set for one. Counting from
       load to completion kills the second while it only waits.
     - medium
     - The watchdog counts only while the job occupies Load, Execute or
       Write-back.
     - ``builtin_err_wdog_pause``
   * - 16
     - With a ring of two entries, three jobs can be in flight and two share
       a ring index, so ``ABORT`` is ambiguous.
     - medium
     - Fetch stops while the jobs in flight equal the ring size.
     - ``builtin_err_small_ring``, ``tc_ring2``

Lesser points, also fixed in the plan: an ``ABORT`` naming a job whose
completion record is formed is an abort miss, the phase bit starts at 1 after
ring initialization, and a watchdog flush that cannot drain halts the engine
with a bus-hang cause.

Demodulator
-----------

The demodulator's plan was reviewed in the same way before its design work,
by a reviewer who worked concrete cases through it and ran floating-point
trials of the detector and the carrier loop.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - no.
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - Channel 0 at R = 4, channels 1 to 7 at R = 28, 64-symbol UWs, W = 8,
       channel 0's window closing one cycle after the others. Served in
       window-close order, channel 0 waits seven acquisitions and its window
       start is overwritten during its own acquisition.
     - high
     - Acquisition serves the waiting burst with the earliest deadline. The
       history bound is shown for every mix of R that the load rule accepts,
       with the stall allowance per R.
     - ``dmd_history_mix``, ``dv/unit/dmd_acq`` (service order),
       ``dv/unit/dmd_front`` (the mix of the case),
       ``dv/model/dmd_study_history.py``
   * - D2
     - Bursts of 2,487 data symbols at Es/N0 = -0.43 dB. A decision-directed
       QPSK loop started from the UW's frequency estimate falls into a 90
       degree false lock on most bursts.
     - high
     - Feed-forward carrier recovery from the UW and pilot blocks with three
       blocks of look-ahead through a symbol store of 512 symbols per channel.
     - ``dv/model/dmd_study_carrier.py`` (floating point),
       ``dv/model/dmd_study_car_fixed.py`` (fixed point),
       ``dv/unit/dmd_car``
   * - D3
     - A 9,216-symbol burst runs on a channel at R = 256. The pending burst
       behind it is aborted, or the next descriptor of the channel is illegal.
       In ring order its report waits about 9.5 million cycles.
     - medium
     - A burst that never becomes active reports at once, ahead of older
       bursts. Every descriptor is checked when it arrives, so an illegal one
       neither takes a slot nor holds dispatch.
     - ``dv/unit/dmd_ctrl``, ``dmd_abort_illegal``
   * - D4
     - W = 0 with a 64-symbol UW. The fractional timing uses neighbours half a
       symbol outside the span that the buffer keeps, so the result depends on
       other channels' traffic.
     - medium
     - The span includes one sample on each side and the interpolator's lead
       and lag, and the buffer holds it from arming.
     - ``dmd_window_edges``, ``dv/unit/dmd_acq`` (W = 0 and both edges)
   * - D5
     - A parity injection into a coefficient RAM fails every later burst on
       the channels that use the set until firmware rewrites it.
     - medium
     - Coefficient sets and the UW table are registers that read back. A bad
       matched-filter delay-line word marks the samples that use it and
       leaves within 32 samples.
     - ``dmd_err_parity_mf``, ``dv/unit/dmd_front`` (parity injection)

Demodulator code review and proofs
----------------------------------

A review of the demodulator's RTL and its first SymbiYosys proofs found the
faults below after the block ran at the top level. Each was fixed in the RTL
or in the specification, and each has the test or proof named.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - no.
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - The report queue's RAM is never written, because its four entries fit
       in the prefetch stage of the RAM FIFO in front of it.
     - low
     - The queue holds 20 reports (the dispatch queue and every burst slot),
       every one written to a two-port RAM with parity and injection.
     - ``dmd_err_parity_rpt``, ``dmd_report_queue_full``,
       ``dmd_report_queue_early``
   * - C2
     - The demodulator's DMA repeats the engine's address split and burst
       issue.
     - low
     - ``wfec_dmd_dma_rd`` and ``wfec_dmd_dma_wr`` use ``wfec_dma_addr``
       and ``wfec_dma_split``. AXI traces of every case are unchanged.
     - every top-level case, mutants m74 to m77
   * - C3
     - The acquisition-heaviest mix of the budget (four channels at R = 4,
       64 data symbols, every input cycle valid) is never run.
     - medium
     - None needed. The case passes with no overrun or late burst.
     - ``dmd_throughput_r4_short``
   * - C4
     - Carrier recovery at pilot spacings above 120 symbols is untested.
     - medium
     - Measured at 128 to 1,024. The specification states 128 as the largest
       spacing at which the slip figure holds, and the rest are known issues.
     - ``make accuracy-dmd DMD_FIGURE=spacing``
   * - C5
     - With the report queue full, the descriptor behind a failed head is
       converted and dispatched, against the specification's order.
     - medium
     - A reported head keeps its dispatch entry until its report is in the
       report queue.
     - ``dmd_report_queue_failed_head``
   * - C6
     - After ``stop[c]`` the demapper offers a request formed in the stop's
       cause cycle, or one queued behind another channel's request, and the
       controller can count it against another slot.
     - high
     - A stop discards every formed request of the channel except the one on
       offer in the cycle before.
     - ``formal/dmd_demap``, ``dv/unit/dmd_demap``
   * - C7
     - A failed descriptor reports before an older waiting burst, ``RPT_TAIL``
       advances, and the fetch reads the older burst's ring slot again, so
       two bursts in flight carry one index.
     - high
     - Reports and ``ABORT`` name a burst by its 16-bit descriptor number,
       which no two bursts in flight share, so the fetch reads a slot again
       without waiting for its report.
     - ``formal/dmd_ctrl_fetch``, ``dmd_ring_slot_reuse``,
       ``dmd_ring_long_burst``, ``dmd_ring_reuse_abort``
   * - C8
     - An ``ABORT`` in the cycle of ``armed[c]``, or one cycle before it,
       reports the burst as pending and sends no stop, so the tracker runs it
       and its LLRs are written after its report.
     - high
     - The abort sends a stop. In the cycle of ``armed`` it reports a running
       abort, one cycle before a pending one after the stop has settled.
     - ``formal/dmd_ctrl_chan``, ``dv/unit/dmd_ctrl`` (``armed_before``,
       ``disable_armed``)

Stops, errors and races
-----------------------

A later review of both blocks' RTL and layout constraints worked stops, errors
and same-cycle accesses through the design and found the faults S1 to S9
below. The randomized race campaign (``doc/test_plan.rst``) found S10. Each
was fixed in the RTL, the constraints or the specification, and each has the
test named, which fails on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - no.
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A turbo job aborted while it waits for Write-back leaves its buffer
       marked as held, and the next job is given the buffer that the job
       ahead still writes out. The job ahead reports success with wrong
       bytes.
     - high
     - The turbo unit sees every load start. A load that starts during a
       turbo write-back marks the write-back's buffer as the held one.
     - ``builtin_err_abort_wb_wait``, ``builtin_err_stop_wb_stall``,
       ``builtin_err_stop_wb_late_b``
   * - S2
     - A load stopped by an error leaves read-modify-write entries in the
       rate de-matcher's combining buffers, which later write into the
       buffer half that an encoder's write-back reads.
     - high
     - A stop clears the combining buffers' queue before the done.
     - ``enc_after_load_stop``, ``builtin_err_load_stop_bus``,
       ``builtin_err_load_stop_other``
   * - S3
     - Demodulator: ``DESC_HEAD`` passes a slot when the read is queued, so
       a slot rewritten while ``ARREADY`` is low is read with the new
       descriptor and the old one is lost.
     - high
     - ``DESC_HEAD`` advances in the cycle after a read's last beat.
     - ``dmd_desc_rewrite_held_read``, ``dmd_slot_rewrite`` and its three
       variants
   * - S4
     - Demodulator: one long burst in flight stops the fetch at its ring
       slot, and the bursts behind it are reported late.
     - high
     - Reports and ``ABORT`` name a burst by its descriptor number, and the
       fetch never waits at a ring slot (review table row C7).
     - ``dmd_ring_long_burst``, ``dmd_fetch_long_ring2``,
       ``dmd_fetch_long_ring4``, ``dmd_fetch_long_mix``
   * - S5
     - A write error response or a failed write word does not end the job's
       write-back. Up to 64 more bursts go out and the record comes 8,000
       cycles after the error.
     - medium
     - After an error or a failed word, no new burst of the request is
       issued, and the done follows the bursts already issued.
     - ``builtin_err_out_stop``, ``builtin_err_out_stop_short``,
       ``builtin_err_harq_write_stop``, ``builtin_err_out_inject_stop``,
       ``builtin_err_write_stop_*``, ``dv/unit/dma_wr``
   * - S6
     - An error is taken only with the unit's done, so an ``ABORT`` or a
       watchdog expiry before it decides the code, and the drain timer starts
       late. Demodulator: an LLR write error waits for the request's last
       response.
     - medium
     - The controller takes bus errors in the cycle after their response,
       and parity errors of the load, Execute and write-back units in the
       cycle they are found. The drain timer starts at the first stop. The demodulator
       passes every LLR burst's response on at once.
     - ``builtin_err_first``, ``builtin_err_first_*``,
       ``builtin_err_drain_start``, ``builtin_err_drain_timer``,
       ``builtin_err_vit_parity_stop``, ``builtin_err_enc_parity_stop``,
       ``builtin_err_hard_parity_stop``,
       ``dmd_err_llr_bus_abort``, ``dmd_err_first_*``
   * - S7
     - A ``DESC_TAIL`` write in the cycle of a fetch decision withdraws the
       descriptor being fetched. ``DESC_HEAD`` passes ``DESC_TAIL`` and stale
       slots run as jobs (both blocks).
     - high
     - The refusal covers the decision's own cycle (the demodulator: every
       decided read until ``DESC_HEAD`` passes it).
     - ``builtin_err_tail_withdraw``, ``builtin_err_tail_race``,
       ``dmd_desc_tail_meets_fetch``, ``dmd_withdraw_queue``,
       ``dmd_withdraw_ring_full``
   * - S8
     - A stop as the rate de-matcher leaves its drain gives two load dones.
       A stop cuts the Viterbi best-state search, which its assertion did not
       allow. The front end's lane assertion did not count a channel in the
       cycle of its disable.
     - low
     - The pending done is dropped. The assertions allow a stopped search
       and count a channel in the cycle of its disable.
     - ``builtin_err_abort_load_end``, ``builtin_err_drain_stop``,
       ``builtin_err_vit_stop``, ``builtin_err_search_stop``,
       ``dmd_disable_pulses``, ``dmd_enable_fall_r4``, ``_r8``, ``_r12``
   * - S9
     - Layout parts were timed with the same port delays on every port, so
       each part could pass while a path through two or three parts failed.
       No output load, input drive or clock uncertainty was set.
     - medium
     - Ports between parts split the period, outputs between parts are
       decided by registers and inputs of their own part, and the
       integration's load, drive and uncertainty are set
       (``syn/README.md``). The top level's gates are merge modules, each in
       one part, and a cut part drops the wires that join two other parts.
     - ``make pnr`` (see the README's known issues)
   * - S10
     - An ``ABORT`` one or two cycles after a job's first bus error response
       gave code 5. Read bursts of a stopped job were still issued two to six
       cycles after the stop.
     - medium
     - Bus errors are taken in the cycle after the response, and the DMA
       issues no read burst of a job in its stop or in the cycle of its
       first error response.
     - ``race_abort_after_load_error``, ``race_abort_after_output_error``,
       ``race_abort_first_load_read``, ``race_load_error_late_read``,
       ``race_harq_read_error_late_read``
