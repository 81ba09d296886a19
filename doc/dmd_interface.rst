Demodulator interface specification
===================================

The demodulator takes one beam's complex baseband samples, which carry up to
eight MF-TDMA carriers, finds each burst that firmware has scheduled by its
unique word (UW), recovers its timing and carrier, and writes one signed 6-bit
LLR per byte to memory in the format that the engine reads. Firmware places
32-byte burst descriptors in a ring in memory and the block writes one 32-byte
report per descriptor to a second ring.

Clock and reset
---------------

The demodulator has one clock, ``i_clk``, and one synchronous active-low
reset, ``i_rst_n``. APB, AXI, the sample port and the datapath run on this
clock and form a single reset domain.

While ``i_rst_n`` is low:

* ``o_pready`` and ``o_pslverr`` are low and ``o_prdata`` is zero, so no APB
  transfer completes.
* Every AXI valid (``o_arvalid``, ``o_awvalid``, ``o_wvalid``) and every ready
  (``o_rready``, ``o_bready``) is low.
* ``o_irq`` is low.
* ``i_smp_valid`` is ignored. A sample presented in reset is not counted by
  the time base and does not enter any channel.

Every register takes its reset value at the first rising edge of ``i_clk``
with ``i_rst_n`` low. This includes the coefficient sets, the UW table, the
written flags of the UW slots and the time base, which restarts at zero.
``o_pready`` rises in the cycle after the first edge with ``i_rst_n`` high. An
APB access whose setup phase ends at that first edge completes with one wait
state. A sample presented in the first cycle with ``i_rst_n`` high is counted.
RAM contents (sample buffers, symbol stores, output and DMA buffers) are not
reset, and a burst never consumes an entry that it has not written itself.

AXI4 gives a master no way to abandon a burst, so ``i_rst_n`` must be asserted
together with the reset of the interconnect and of every slave that the block
can have bursts outstanding with.

Ports
-----

=================  =====  =====  ==============================================
port               dir    width  use
=================  =====  =====  ==============================================
``i_clk``          in     1      clock
``i_rst_n``        in     1      synchronous reset, active low
``i_psel``         in     1      APB select
``i_penable``      in     1      APB enable
``i_pwrite``       in     1      APB write
``i_paddr``        in     12     APB byte address
``i_pwdata``       in     32     APB write data
``i_pstrb``        in     4      APB write strobes
``i_pprot``        in     3      APB protection, ignored
``o_prdata``       out    32     APB read data
``o_pready``       out    1      APB ready
``o_pslverr``      out    1      APB error
``o_ar*``          out           AXI read address channel (id 4, addr 32, len 8,
                                 size 3, burst 2, lock 1, cache 4, prot 3)
``i_arready``      in     1
``i_rid``          in     4      AXI read data channel
``i_rdata``        in     64
``i_rresp``        in     2
``i_rlast``        in     1
``i_rvalid``       in     1
``o_rready``       out    1
``o_aw*``          out           AXI write address channel, as ``o_ar*``
``i_awready``      in     1
``o_wdata``        out    64     AXI write data channel
``o_wstrb``        out    8
``o_wlast``        out    1
``o_wvalid``       out    1
``i_wready``       in     1
``i_bid``          in     4      AXI write response channel
``i_bresp``        in     2
``i_bvalid``       in     1
``o_bready``       out    1
``i_smp_valid``    in     1      input sample valid, at most one a cycle
``i_smp_i``        in     12     in-phase sample, two's complement
``i_smp_q``        in     12     quadrature sample, two's complement
``o_irq``          out    1      interrupt, level, active high
=================  =====  =====  ==============================================

The sample port has no backpressure. Every cycle with ``i_smp_valid`` high
outside reset carries one sample, which is counted by the time base and offered
to every enabled channel.

The AXI master uses ``AxID`` 0 for reads and 1 for writes, ``AxSIZE`` 3,
INCR bursts, ``AxLOCK`` 0, ``AxCACHE`` ``4'b0010`` and ``AxPROT`` ``3'b010``.
Every address is 8-byte aligned. A transfer of ``n`` bytes from address ``a``
is split at every 128-byte boundary, so no burst has more than 16 beats or
crosses a 4 KB boundary, and it moves ``ceil(n / 8)`` beats. The last beat of a
write carries strobes for its ``n mod 8`` low bytes (all 8 when ``n`` is a
multiple of 8), every other beat all 8. Descriptor reads are one 4-beat burst
and report writes one 4-beat burst with all strobes.

``o_rready`` and ``o_bready`` rise in the cycle after the first edge with
``i_rst_n`` high and then stay high until the next reset. A read burst is issued
only when its beats can be accepted, and a write address only when every beat
of its burst is ready to send, so the block never stalls the R, W or B
channels. At most two read bursts and two write bursts are outstanding. Write
data is sent in write-address order. A response other than OKAY or EXOKAY on
any beat of a read burst, or on a write burst, is an error response.

APB
---

The slave is APB4 with zero wait states after reset. Every access is a 32-bit
word access. ``o_pslverr`` is asserted, and a write has no effect, for:

* an address that is not in the register map,
* a write to a read-only register,
* a write with ``i_pstrb`` other than ``4'b1111``,
* a write of an illegal value or at an illegal time, where the register
  description says so.

Reads never fail inside the map. Reads of write-only bits and of unassigned
bits return zero, and writes to unassigned bits are ignored. A write takes
effect at the clock edge that ends its access phase, so a register read in the
next access returns the new value.

Registers
---------

Ring pointers follow the engine's convention. Pointers are free running with
one wrap bit above the ring index. With a ring of ``2**L`` entries a pointer
has ``L + 1`` bits and the bits above it read as zero. The ring index of a
pointer is its low ``L`` bits. The distance from pointer ``a`` to pointer
``b`` is ``(b - a) mod 2**(L+1)``.

=======  =================  ======  ===========  ==============================
offset   name               access  reset        fields
=======  =================  ======  ===========  ==============================
0x000    ``ID``             RO      0x5744_0100  [31:16] block code, [15:0]
                                                 version
0x004    ``STATUS``         RO      0            [0] enabled, [1] busy, [2]
                                                 halted, [16:8] bursts in
                                                 flight
0x008    ``CTRL``           RW      0            [0] enable
0x010    ``DESC_BASE``      RW      0            [31:5] descriptor ring base,
                                                 [4:0] read as zero
0x014    ``RPT_BASE``       RW      0            [31:5] report ring base,
                                                 [4:0] read as zero
0x018    ``RING_SIZE``      RW      8            [3:0] L, both rings hold
                                                 ``2**L`` entries, 1 to 8
0x020    ``DESC_TAIL``      RW      0            [8:0] producer pointer
                                                 (doorbell)
0x024    ``DESC_HEAD``      RO      0            [8:0] pointer past the last
                                                 descriptor read
0x028    ``RPT_HEAD``       RW      0            [8:0] consumer pointer
0x02C    ``RPT_TAIL``       RO      0            [8:0] report pointer
0x030    ``IRQ_STATUS``     RO/W1C  0            [0] report pending (RO), [1]
                                                 fatal, [2] abort miss, [3]
                                                 load refused (W1C)
0x034    ``IRQ_ENABLE``     RW      0            [3:0] enables for
                                                 ``IRQ_STATUS``
0x038    ``WDOG_LIMIT``     RW      0            [31:0] watchdog limit in
                                                 cycles, 0 disables
0x03C    ``ABORT``          WO      0            [15:0] descriptor number to
                                                 abort
0x040    ``ERR_INJECT``     RW      0            [3:0] group for a one-shot
                                                 parity inversion, 0 to 6
0x044    ``FATAL_INFO``     RO      0            [3:0] cause, [16:8]
                                                 ``RPT_TAIL`` after the drain,
                                                 [28:20] ``DESC_HEAD`` at the
                                                 halt
0x048    ``FATAL_ADDR``     RO      0            address of the failed report
                                                 write
0x050    ``TIME_LO``        RW      0            [31:0] time base bits 31:0
0x054    ``TIME_HI``        RW      0            [15:0] time base bits 47:32
0x058    ``CH_ENABLE``      RW      0            [7:0] channel enables
0x05C    ``THRESHOLD``      RW      0            [15:0] detection threshold,
                                                 format in Acquisition
0x060    ``LOOP_GAIN``      RW      0            [13:8] KI, [5:0] KP,
                                                 format in Timing recovery
0x064    ``LATE_COUNT``     RW      0            [31:0] bursts reported late
0x068    ``MISSED_COUNT``   RW      0            [31:0] bursts reported with
                                                 no UW
0x06C    ``OVERRUN_COUNT``  RW      0            [31:0] bursts reported with
                                                 an overrun
=======  =================  ======  ===========  ==============================

Channel ``c`` (0 to 7) has four registers at ``0x100 + 16 * c``.

=======  ===========  ======  ===========  ===================================
offset   name         access  reset        fields
=======  ===========  ======  ===========  ===================================
+0x0     ``CH_R``     RW      4            [8:0] decimation R, 4 to 256
+0x4     ``CH_GAIN``  RW      0            [15:0] gain, format in Front end
+0x8     ``CH_CSET``  RW      0            [1:0] coefficient set
+0xC     ``CH_NCO``   RW      0            [31:0] NCO frequency word, format
                                           in Front end
=======  ===========  ======  ===========  ===================================

The coefficient sets occupy ``COEF`` words 0 to 31 at ``0x200 + 4 * k`` (RW,
reset 0). Word ``k`` holds coefficients ``2 * (k mod 8)`` in [15:0] and
``2 * (k mod 8) + 1`` in [31:16] of set ``k / 8``, each a 16-bit two's
complement value whose use is given in Matched filter. The UW table occupies
``UW`` words 0 to 15 at ``0x300 + 4 * k`` (RW, reset 0). Word ``k`` holds
symbols ``16 * (k mod 4)`` to ``16 * (k mod 4) + 15`` of slot ``k / 4``.
Symbol ``i`` of a word is in bits ``[2 * i + 1 : 2 * i]`` as ``{b1, b0}`` and
stands for ``((1 - 2 * b0) + j * (1 - 2 * b1)) / sqrt(2)``. A UW of length
``L`` uses the first ``L`` symbols of its slot. Every address from 0x000 to
0x3FC that no table names is unmapped.

Status and control
~~~~~~~~~~~~~~~~~~

``STATUS.enabled`` is ``CTRL.enable``. ``STATUS.busy`` is set while a
descriptor read is outstanding, any fetched descriptor has no report written,
a report write is outstanding or a halt is draining. Bursts in flight is the
distance from ``RPT_TAIL`` to ``DESC_HEAD``. Clearing ``CTRL.enable`` stops
descriptor fetching, and descriptors already fetched run to their reports.

Rings
~~~~~

``DESC_BASE``, ``RPT_BASE`` and ``RING_SIZE`` can be written only while
``CTRL.enable`` is 0 and ``STATUS.busy`` is 0. A write at another time, or a
``RING_SIZE`` value outside 1 to 8, gets ``o_pslverr`` and has no effect. A
successful write of ``RING_SIZE`` also sets ``DESC_HEAD``, ``DESC_TAIL``,
``RPT_HEAD`` and ``RPT_TAIL`` to zero, restarts the descriptor numbers at
zero and clears the halted state.

``DESC_TAIL`` is written as the doorbell. A write whose distance from
``DESC_HEAD`` to the new value exceeds the ring size, or is smaller than the
number of descriptor reads that have been decided and have not received their
last beat, gets ``o_pslverr`` and has no effect. ``RPT_HEAD`` is written after firmware has consumed reports. A
write whose distance from the new value to ``RPT_TAIL`` exceeds the ring size
gets ``o_pslverr`` and has no effect.

Interrupt
~~~~~~~~~

``IRQ_STATUS[0]`` is the level ``RPT_TAIL != RPT_HEAD``. Writing 1 to it has
no effect. Bits 1 to 3 are events, set by hardware in the cycle after their
cause and cleared by writing 1. ``o_irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``,
registered, so it follows a change of either register one cycle later.

Time base
~~~~~~~~~

The time base is a 48-bit counter of the valid input samples since reset,
wrapping at ``2**48``. A sample's time is the counter value before the sample
is counted, so the first sample after reset has time 0. A read of
``TIME_LO`` returns the low 32 bits and copies the high 16 bits into a
shadow, which a later read of ``TIME_HI`` returns, so the pair reads as one
value. The shadow is reset to 0.

``TIME_LO`` and ``TIME_HI`` can be written only while ``CH_ENABLE`` is 0,
otherwise the write gets ``o_pslverr``. A write replaces its 32 or 16 bits of
the counter, and a sample valid in the cycle of the write is not counted, so
the next valid sample has the written time.

Channels
~~~~~~~~

``CH_ENABLE`` enables the channels whose bits are set. The write is refused,
with ``o_pslverr``, no effect and ``IRQ_STATUS[3]`` set, when the sum of the
``ch_load`` figures (Front end) of the channels in the written value exceeds
``2**24``. The figure of a channel is taken from its ``CH_R`` at the time of
the write. A refused write changes no channel, including those it would have
disabled.

A channel's bit changes at the clock edge that ends the access phase of the
write, so it rises or falls in the next cycle. A channel whose bit rises
restarts its front end and sample buffer, and the controller records its
enable time ``E_c``, both as stated in Time base and sample index. A channel
whose bit falls ends every burst of the channel as described in Errors, abort
and watchdog.

``CH_R``, ``CH_GAIN`` and ``CH_CSET`` of an enabled channel cannot be written.
A write to them while the channel is enabled, or a ``CH_R`` value outside 4 to
256, gets ``o_pslverr``. ``CH_NCO`` can be written at any time and takes
effect as stated in Front end.

A write to a coefficient word gets ``o_pslverr`` while any enabled channel
has its ``CH_CSET`` equal to the word's set. A write to a UW word gets
``o_pslverr`` while a dispatched burst that uses the word's slot has no report.
A UW slot counts as written once each of its four words has been written at
least once since reset. Written flags are not readable.

Counters
~~~~~~~~

``LATE_COUNT``, ``MISSED_COUNT`` and ``OVERRUN_COUNT`` count reports with
status late (7), no UW (6) and overrun (8), in the cycle that the report is
queued. They saturate at ``2**32 - 1``. A write of any value clears the
counter. A count in the same cycle as a clearing write leaves the counter
at 1.

Abort and error injection
~~~~~~~~~~~~~~~~~~~~~~~~~

A write to ``ABORT`` names a descriptor number (Burst flow and report order).
The outcome is given in Errors, abort and watchdog. ``ERR_INJECT`` is
described in Parity and error injection. A value above 6 gets ``o_pslverr``.

Descriptor
----------

A descriptor is 32 bytes, eight little-endian 32-bit words, at
``DESC_BASE + 32 * index``. It is read with one 4-beat burst.

====  =======  ==============  ================================================
word  bits     field           meaning
====  =======  ==============  ================================================
0     [2:0]    channel         0 to 7
0     [7:4]    W               search half-width in symbols, 0 to 8
0     [9:8]    uw_index        UW slot
0     [11:10]  uw_length       0 for 32, 1 for 48, 2 for 64 symbols, 3 illegal
0     [16:12]  Pl              pilot symbols per block, 0 to 16, 0 for none
0     [27:17]  Pp              data symbols between pilot blocks, 16 to 1,024
0     [28]     gain_fixed      1 uses the fixed gain, 0 the measured gain
1     [31:0]   start           time of the UW's first symbol, modulo ``2**32``
2     [13:0]   N               data symbols, 64 to 9,216
2     [31:16]  gain            fixed LLR gain, format in LLRs and output
3     [31:0]   output          LLR byte address, 8-byte aligned
====  =======  ==============  ================================================

Every other bit is reserved and must be zero: word 0 bits 3 and 31:29, word 2
bits 15:14, and words 4 to 7. Pp is reserved when Pl is 0, and gain is
reserved when gain_fixed is 0.

Checks
~~~~~~

A descriptor is checked in the cycle after the last beat of its read
arrives, against ``CH_ENABLE`` and the written flags of the UW slots in that
cycle. An error response or a parity error on that beat is taken in the same
cycle. Every check is evaluated. A descriptor that fails ends with status 3
(illegal parameters) and ``detail`` set to the lowest failing check number.
It is reported at once, whatever waits for dispatch ahead of it, makes no bus
transfer and takes no channel slot. A descriptor whose read ended in an error
response or a parity error is not checked.

===  ==========================================================================
no.  failed when
===  ==========================================================================
1    a reserved bit is set
2    the channel's ``CH_ENABLE`` bit is 0
3    W is above 8
4    uw_length is 3
5    the UW slot has not been written
6    N is outside 64 to 9,216
7    Pl is above 16, or Pl is nonzero and Pp is outside 16 to 1,024
8    output is not a multiple of 8
===  ==========================================================================

Start time and nominal position
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A descriptor that passes is converted once every older descriptor in the
dispatch queue (Burst flow and report order) has been dispatched or reported.
Its channel has decimation ``R`` and sample 0 of the channel (at 2 samples per
symbol) has time ``T0_c``, which Time base and sample index derives from
``E_c``. Sample ``n`` of the channel then has time ``T0_c + 2 * R * n``. With
``now`` the time base value in the cycle in which the conversion starts, and
all quantities exact integers:

* ``S = now + d``, where ``d`` is ``(start - now) mod 2**32`` read as a
  signed 32-bit value, so ``start`` must lie within ``2**31`` samples of the
  time at which the descriptor is converted.
* ``x = (S - T0_c) mod 2**48``, read as a signed 48-bit value. This is the
  exact difference when sample 0 lies before time 0 (a channel enabled less
  than ``floor(31 * R / 2) + 2`` samples after reset) and across a wrap of
  the time base.
* ``nominal = floor((x + R) / (2 * R))``, the sample nearest to ``S`` with
  halves rounded up, or late when ``x + R`` is negative.
* ``window = nominal - 2 * W``, the earliest candidate.
* ``span_start = window - 1 - SPAN_LEAD``, late when negative.
* ``span_end = nominal + 2 * W + 2 * L - 1 + SPAN_LAG``, the last sample of
  the span, with ``L`` the UW length in symbols.
* ``span = span_end - span_start + 1``, which equals
  ``4 * W + 2 * L + SPAN_LEAD + SPAN_LAG + 1``.
* ``deadline = (T0_c + 2 * R * (window + 512 - span)) mod 2**32``.

``SPAN_LEAD`` is 2 and ``SPAN_LAG`` is 2 (package constants). A descriptor
found late here ends with status 7 without dispatch and without traffic, and
is reported at once. Because the conversion is made in ring order, a
descriptor behind one that waits for its channel's slot is found late only
when that one has been dispatched or reported.
``nominal``, ``span_start`` and ``span_end`` are passed on modulo ``2**32``
in ``dmd_burst_t``. The division is done iteratively, one quotient bit a
cycle, and the conversion takes at most 64 cycles.

Report
------

A report is 32 bytes, eight little-endian words, written with one 4-beat burst
at ``RPT_BASE + 32 * (RPT_TAIL mod size)``.

====  =======  =============  =================================================
word  bits     field          meaning
====  =======  =============  =================================================
0     [7:0]    index          ring index of the descriptor
0     [10:8]   channel        channel field of the descriptor
0     [15:12]  status         0 OK, 1 bus error, 2 parity error, 3 illegal
                              parameters, 4 watchdog, 5 abort, 6 no UW, 7 late,
                              8 overrun
0     [23:16]  detail         see Errors, abort and watchdog
0     [31]     phase          1 on the first pass around the ring
1     [31:0]   metric         detection metric of the winning candidate, or of
                              the best candidate with status 6
2     [31:0]   threshold      threshold product at that candidate
3     [15:0]   offset         detected UW start minus ``nominal``, in 1/64
                              symbol, two's complement
3     [31:16]  frequency      frequency estimate, two's complement
4     [15:0]   phase_est      phase estimate, two's complement
4     [31:16]  amplitude      amplitude estimate
5     [15:0]   esn0           Es/N0 estimate
5     [31:16]  rate           timing-loop rate after the last symbol, two's
                              complement
6     [14:0]   llr_bytes      LLR bytes written
6     [31:16]  seq            descriptor number (Burst flow and report order)
7     [15:0]   gain           LLR gain used for the burst
====  =======  =============  =================================================

All other bits are zero. The formats of words 1 to 5 are given in
Acquisition and Timing recovery. ``phase`` is the inverse of the wrap bit of
the ``RPT_TAIL`` value at which the report is written, so it is 1 on the first
pass after ``RING_SIZE`` is written and toggles on each wrap. Firmware clears
the report ring before it initializes the rings.

Words 1 to 5, except ``rate``, and word 7 are filled when the burst's
``acq_done`` arrived, which it does for every burst that was not stopped
before its acquisition result. They are zero for a burst stopped earlier and
for one that never ran. Words 1 to 5 then hold ``metric``, ``thr_prod``,
``offset``, ``freq``, ``phase``, ``amp`` and ``esn0`` of ``acq_result``
unchanged. ``gain`` is the value that ``llr_gain[c]`` takes from that
``acq_done``, the fixed gain with gain_fixed 1 and ``acq_result.gain``
otherwise. ``rate`` is filled only for status 0. ``llr_bytes`` is the sum,
over the burst's LLR write requests that completed with OKAY responses and no
parity error, of the bytes that the request carried (8 per beat less the
padding of the last word). With status 0 it is ``2 * N``.

A burst that ends at its acquisition result writes no LLRs, so ``rate`` and
``llr_bytes`` are zero. With no UW (status 6), words 1 and 2 hold the metric
and threshold product of the best candidate, words 3 to 5 are zero because
the result carries zeros there, and ``gain`` is the fixed gain with
gain_fixed 1 and zero otherwise. With a parity error in acquisition (status
2, detail 1), words 1 to 5 hold the result as delivered, whether or not
``found`` is set, and ``gain`` follows the same rule.

A descriptor read that ends in an error response or a parity error gives a
report with the ``index`` and ``seq`` of its read, ``channel`` from word 0
bits 2:0 as received, which may be unreliable, and every other field zero
except status and detail.

Time base and sample index
--------------------------

The time base counts the valid samples at the sample port (Registers). The
time of a sample is the counter value before it is counted. A channel takes
every valid sample in or after the first cycle in which its ``ch_enable`` bit
is high, until the bit falls. ``E_c``, the time of the channel's first sample,
is therefore the time base value in the cycle in which the bit rises, which
is the cycle after the access phase of the ``CH_ENABLE`` write, whether or
not that cycle carries a sample. The channel's input samples are numbered
``m = 0, 1, 2, ...`` from ``E_c`` on, counting valid samples only.

The front end turns input samples into filter inputs at 4 samples per symbol
(CIC outputs, numbered ``j``) and into buffer samples at 2 samples per symbol
(filter outputs, numbered ``n``). CIC output ``j`` is formed after input
sample ``m = j * R + R - 1``, and filter output ``n`` after CIC output
``j = 2 * n + 1``. Both filters are symmetric, so every sample has an exact
centre in input samples. The centre of buffer sample ``n`` is at time

    ``E_c + 2 * R * n - (31 * R + 4) / 2``

which is an integer for even ``R`` and lies halfway between two input samples
for odd ``R``. The CIC contributes ``2 * R + 1`` input samples of delay and
the matched filter 15.5 CIC outputs.

For the conversion of start times (Descriptor) the time of sample 0 is taken
as the integer

    ``T0_c = E_c - floor(31 * R / 2) - 2``

so sample ``n`` has time ``T0_c + 2 * R * n``. For odd ``R`` this is half an
input sample later than the exact centre. With ``S`` the start time of the
UW's first symbol extended to 48 bits and ``x = S - T0_c``, the nominal index
of the UW's first symbol is

    ``nominal = floor((x + R) / (2 * R))``

the nearest sample with halves rounded up. Written with ``D = S - E_c`` this is
``floor((D + floor(33 * R / 2) + 2) / (2 * R))``. Sample indices are 32-bit
values (``SIDX_W``) and wrap modulo ``2**32`` in every unit, and so does
``nominal``.

Front end
---------

Each channel has its own lane: an NCO, a complex mixer, a four-stage CIC
decimator by ``R`` and a gain stage. The lanes run at the input rate and see
every valid input sample. Each lane's outputs, 16 bits per rail at 4 samples
per symbol, wait in a queue of the channel until a round-robin arbiter passes
them, one a cycle at most, to the matched filter.

Restart
~~~~~~~

A rising edge of ``ch_enable`` restarts the lane in the cycle of the edge. The
NCO phase, the four integrators, the four comb delays and the decimation
counter become zero and the channel's queue is emptied. A sample valid in the
cycle of the edge is the lane's input sample 0 and sees this cleared state.
While ``ch_enable`` is low the lane takes no samples, and every sample of the
channel already inside the lane, its queue or the later units is dropped in
the cycle it sees the low level, so no sample taken before a fall reaches the
sample buffer after the next rise.

NCO and mixer
~~~~~~~~~~~~~

The NCO is a 32-bit phase accumulator ``p``. Input sample ``m`` is mixed with
phase ``p_m``, where ``p_0 = 0`` and ``p_(m+1) = (p_m + F_m) mod 2**32``, and
``F_m`` is the channel's ``ch_nco`` (register ``CH_NCO``) in the cycle in
which sample ``m`` is at the port. A channel at frequency ``f`` (in cycles per
input sample, as a fraction of ``Fs``) is moved to zero by
``F = round(f * 2**32) mod 2**32``. A new ``CH_NCO`` value applies from the
next sample on and does not reset the phase.

The top 10 bits of the phase, ``a = p_m >> 22``, address a sine table. The
table holds a quarter wave of 256 unsigned 15-bit entries

    ``T[i] = floor(32767 * sin(2 * pi * (i + 0.5) / 1024) + 0.5)``, ``i = 0 .. 255``

With quadrant ``q = a >> 8`` and ``i = a mod 256``, and with
``A = T[i]`` and ``B = T[255 - i]``, the 16-bit signed values ``s`` and ``k``
(sine and cosine of ``2 * pi * (a + 0.5) / 1024``) are:

===  ======  ======
q    s       k
===  ======  ======
0    ``A``   ``B``
1    ``B``   ``-A``
2    ``-A``  ``-B``
3    ``-B``  ``A``
===  ======  ======

The mixer multiplies the sample ``x = xi + j * xq`` (12-bit two's complement)
by ``exp(-j * theta)``. With exact integer sums

    ``ui = xi * k + xq * s`` and ``uq = xq * k - xi * s``

the mixer outputs are ``mi = floor((ui + 2**11) / 2**12)`` and
``mq = floor((uq + 2**11) / 2**12)``, 16-bit two's complement with 3 bits
below the input LSB. Their magnitude stays below 23,200, so no saturation is
needed.

CIC decimator
~~~~~~~~~~~~~

Each rail has four integrators and four combs of 48 bits (``CIC_W``). All
arithmetic is modulo ``2**48`` on two's complement values. For every input
sample the four integrators update together from their old values:

    ``I1 <- I1 + mi``, ``I2 <- I2 + I1``, ``I3 <- I3 + I2``, ``I4 <- I4 + I3``

so ``I4`` after input sample ``m`` is the response of
``z**-3 / (1 - z**-1)**4``. The decimation counter counts input samples from 0
to ``R - 1`` and wraps, so it is ``m mod R``. After the update for an input
sample with counter value ``R - 1``, ``I4`` is passed to the combs, which are
clocked once per CIC output:

    ``c1 = I4 - d1``, ``c2 = c1 - d2``, ``c3 = c2 - d3``, ``c4 = c3 - d4``

after which each delay ``dk`` takes the input of its own comb (``d1 <- I4``,
``d2 <- c1``, ``d3 <- c2``, ``d4 <- c3``). ``c4`` is CIC output ``j``. Its gain
is ``R**4`` and it always fits 48 bits, because ``R**4 * 2**15 <= 2**47``.

Gain
~~~~

``ch_gain`` (register ``CH_GAIN``) has two fields.

========  =========  =======================================================
bits      field      meaning
========  =========  =======================================================
[15:11]   shift      right shift ``e``, 0 to 31
[10:0]    mantissa   unsigned multiplier ``g``, 0 to 2,047, in units of
                     ``2**-10``
========  =========  =======================================================

The gain is ``g * 2**-(e + 10)``. For each CIC output ``c4``, per rail:

1. ``v = floor((c4 + h) / 2**e)`` with ``h = 2**(e - 1)`` for ``e >= 1`` and
   ``h = 0`` for ``e = 0``, then saturated to 24 bits, [``-2**23``,
   ``2**23 - 1``].
2. ``y = floor((v * g + 2**9) / 2**10)``, saturated to 16 bits, [-32768,
   32767].

``y`` is the lane's output sample ``j`` (``ddc_smp.i`` and ``ddc_smp.q``).
For a signal of input amplitude ``A`` (in input LSBs) the output amplitude is
about ``A * 8 * R**4 * g * 2**-(e + 10)``. The matched filter has no gain of
its own beyond that of its coefficients, so the gain register sets the level
of the buffer samples.

Load figure
~~~~~~~~~~~

``ch_load[c]`` is the channel's share of the filter input rate, ``1 / R``
rounded up to 24 fractional bits (``LOAD_FRAC``):

    ``ch_load = ceil(2**24 / R)``

a 25-bit value (``LOAD_W``). It depends on ``ch_r`` only, not on the enable.
For ``ch_r`` outside 4 to 256 the figure is ``2**24``. The figure is
registered and follows a change of one channel's ``ch_r`` in the next cycle.
When several channels' ``ch_r`` change in one cycle, and after reset, every
figure is correct within 8 cycles.

The controller refuses an enable whose figures sum to more than ``2**24``.
Because every figure is rounded up, every accepted set has ``sum(1 / R) <= 1``
exactly. The rounding refuses a few sets that meet the exact rule: those whose
exact sum lies within ``n * 2**-24`` of 1 (``n`` enabled channels) and whose
rounded sum exceeds ``2**24``. Examples are six channels at ``R = 6`` and
five at ``R = 5``. Every set of powers of two that meets the rule is
accepted.

Arbiter and queues
~~~~~~~~~~~~~~~~~~

A lane output enters its channel's queue. Each cycle the arbiter takes the
head of one queue that was not empty at the start of the cycle, searching from
the channel after the last one granted, in increasing channel order modulo 8,
and sends it to the filter as ``ddc_valid``, ``ddc_smp``. After reset the
search starts at channel 0. Samples of one channel leave in their own order.

No queue ever overflows. Lane ``c`` produces at most one output per ``R_c``
input samples, and the port carries at most one sample a cycle, so in any
``L`` consecutive cycles lane ``c`` produces at most ``floor((L - 1) / R_c) + 1``
outputs. Take a cycle ``t`` and the latest cycle ``b <= t`` whose start found
every queue empty. From ``b + 1`` to ``t`` a queue was non-empty at the start of
each cycle, so the arbiter sent ``t - b`` samples, while at most
``sum(floor((t - b) / R_c) + 1) <= (t - b) * sum(1 / R_c) + n <= t - b + n``
arrived from ``b`` to ``t``. All queues together therefore never hold more than
``n <= 8`` samples, whatever the phases of the lanes and the gaps in the input.
Each queue has ``DDC_QUEUE_DEPTH = 8`` entries, and an assertion checks that
the total never exceeds the number of enabled channels.

Accesses that meet
~~~~~~~~~~~~~~~~~~

* A ``CH_NCO`` write is seen from the cycle after its access phase. A sample in
  the access phase cycle still steps the phase by the old value.
* A sample valid in the cycle that ``ch_enable`` rises is the channel's first
  sample. A sample in the cycle that it falls is not taken.
* Lane outputs of several channels in one cycle are queued together and leave
  in round-robin order.

Matched filter
--------------

One filter serves every channel. Each channel has a delay line of its last 32
filter inputs, stored as 16 pairs in RAM with parity, and one staging register
for the first sample of a pair. Every second input of a channel completes a
pair, and each completed pair produces one output, so filter inputs ``2n`` and
``2n + 1`` of a channel give output ``n``. Of every four inputs counted from
the enable, the second and the fourth produce outputs.

Coefficients
~~~~~~~~~~~~

A set holds 16 coefficients ``h[0]`` to ``h[15]`` (``coef[set][k]``, 16-bit
two's complement, weight ``h / 2**15``). The 32 taps are
``h[0], h[1], ..., h[15], h[15], ..., h[1], h[0]``, so ``h[0]`` weighs the
newest and the oldest input and ``h[15]`` the two in the middle. The channel
uses the set ``ch_cset``. Firmware folds the CIC droop correction into the
coefficients.

Output
~~~~~~

With ``x[0]`` the newest input (``2n + 1``) and ``x[31]`` the oldest
(``2n - 30``), per rail:

    ``acc = sum(h[k] * (x[k] + x[31 - k]))`` over ``k = 0 .. 15``

an exact 37-bit sum, and the output is ``floor((acc + 2**14) / 2**15)``
saturated to [-32768, 32767]. Inputs before the channel's input 0 count as
zero, so right after an enable the delay line reads as all zeros whatever the
RAM holds, and output 0 uses ``x[0]`` and ``x[1]`` only.

Outputs leave in the order their pairs completed, one every two cycles at
most. A completed pair waits for the filter in a queue of
``MF_QUEUE_DEPTH = 5`` entries. From any cycle ``b`` at which the queue was
empty to a cycle ``t``, the inputs complete at most
``((t - b + 1) + n) / 2`` pairs (each channel may have one staged sample at
``b``), and the filter starts ``floor((t - b) / 2)`` of them, so the queue
never holds more than ``n / 2 + 1 = 5`` pairs. An assertion checks the bound.

Parity
~~~~~~

Each stored pair carries parity. A pair read with a parity error marks the
output with ``err`` (``mf_smp.err``) if the pair is used by that output. Pairs
before the channel's input 0 are never used and their parity is ignored. The
newest pair of an output comes from the staging path, not from the RAM, so a
bad pair written with output ``n`` marks outputs ``n + 1`` to ``n + 15`` and is
overwritten after output ``n + 16``: a bad word leaves within 32 samples. The
sample value is computed as usual from the bits read.

With ``inject_arm`` high, the next pair written into any delay line stores
inverted parity and ``inject_taken`` pulses in that cycle. The pair written is
the one completed by the channel's input ``2n + 1`` for output ``n``, so the
outputs marked are ``n + 1`` to ``n + 15`` of that channel.

Accesses that meet
~~~~~~~~~~~~~~~~~~

* Pairs completed by two channels in consecutive cycles are both queued, and
  the later output follows two cycles after the earlier.
* The write of a pair and the read of the same channel's delay line never fall
  in one cycle, because a channel's next read starts at least two cycles after
  the previous one and the write follows its read by one cycle.

Sample buffer
-------------

Each channel has a circular buffer of 512 samples (``SBUF_DEPTH``) at 2
samples per symbol, stored as 128 words of four samples (``SBUF_GROUP``). Its
sample ``n`` lies in word ``(n / 4) mod 128`` of the channel's ring, at lane
``n mod 4``. A word holds, per sample, the 16-bit I and Q values and the
``err`` flag of the filter output, and every sample carries its own parity.

Writes
~~~~~~

Filter outputs of a channel are staged until four have arrived, then the word
is written. ``wr_idx[c]`` is the number of the channel's samples written since
its enable, modulo ``2**32``, so it is always a multiple of 4. It steps by 4 in
the cycle after the word's write. A rising edge of ``ch_enable`` sets
``wr_idx`` to 0 and empties the staging. A channel's buffer is never written
while it is disabled, and ``wr_idx`` keeps its value until the next rise.

Hold and overrun
~~~~~~~~~~~~~~~~

The tracker marks the samples that a burst still needs with ``hold_valid[c]``
and ``hold_idx[c]``. The buffer never stalls. A write of the word that starts
at sample ``w`` (``w = wr_idx``) replaces samples ``w - 512`` to ``w - 509``,
and if ``hold_valid[c]`` is high in that cycle and
``hold_idx[c] - (w - 508)``, taken modulo ``2**32`` as a signed value, is
negative, a held sample is lost and ``overrun[c]`` pulses in the cycle after
the write. Every such write gives its own pulse.

Reads
~~~~~

The acquisition and the tracker have one read port each. A request carries the
channel and the index of the first sample of a word (the two low bits of
``idx`` are ignored). The buffer accepts one request a cycle. When both ports
request in one cycle, the port that lost the last such conflict is accepted,
starting with the acquisition port after reset. A request that is not accepted
stays valid. Each accepted request is answered exactly 3 cycles later
(``*_rdata_valid``), so every port's responses come in request order.

The response is the word as written, with ``err`` of each sample set if the
filter marked it or its parity fails on the read. It is served from memory
only if its four samples are in the history when the request is accepted:
with ``d = (wr_idx - idx) mod 2**32`` (``idx`` with its low bits cleared) and
``H = min(wr_idx since the enable, 512)``, the word is in the history for
``4 <= d <= H``, except ``d = 512`` in a cycle in which the channel's oldest
word is being overwritten. Any other request (a word not yet written, one
overwritten, or one from before the enable) is answered with four zero
samples and ``err`` clear.

With ``inject_arm`` high, the next word written into any channel's buffer
stores inverted parity in all four samples and ``inject_taken`` pulses in that
cycle. Every later read of the word reports ``err`` on its four samples.

History bound
~~~~~~~~~~~~~

A burst holds its span from arming on, and no sample is lost as long as the
held region, from ``hold_idx`` to ``wr_idx``, stays within 512 samples. The
region is largest when the tracker takes over after the acquisition, because
from then on the tracker serves the channel at least as fast as samples
arrive. It starts a symbol every 2 cycles over all channels and serves ready
channels in round-robin order, so a channel gets at least one symbol per 16
cycles, which is the real-time rate at ``R = 4``.

The bound is proved for bursts with a 64-symbol UW and ``W <= 8``, a span of
at most 165 samples, and every mix of ``R`` that the load rule accepts, under
the following figures:

* An acquisition takes at most 384 cycles when its reads are accepted at once.
  Each of its reads waits at most one cycle for the tracker port, and it makes
  at most 48, so it takes at most ``C = 432`` cycles.
* Bursts of a channel do not overlap and carry at least 64 data symbols, so
  the channel's acquisition requests are at least 240 samples (``480 * R``
  cycles) apart. The acquisition load is then at most ``432 / 480 = 0.9``.
* A request takes part in the choice 2 cycles after the span is complete, and
  the tracker moves the hold at most 4 cycles after ``acq_done``.
* Word granularity adds up to 7 samples and the tracker's service jitter up to
  8 samples.

The unit is non-preemptive and serves by the key deadline
``Dkey = (512 - 2 * span) * 2 * R - 2`` cycles after the request. Take a burst
``b`` of channel ``c`` that completes at ``f`` and the last time ``t1`` before
``b`` starts at which the unit was idle or started a job with a later key than
``b``. From ``t1`` to ``f`` the unit runs at most one such job and otherwise
only jobs released after ``t1`` with keys no later than ``b``'s. With
``L = key(b) - t1``, channel ``d`` contributes at most
``floor((L - Dkey_d) / (480 * R_d)) + 1`` of them (none for ``L < Dkey_d``),
so the response time of ``b`` is at most

    ``C * (1 + sum over d of jobs_d(L)) - (L - Dkey_c)``

for some ``L >= Dkey_c``. Because ``t1`` and ``f`` lie in one busy period of
the unit, ``L`` is at most ``Dkey_c`` plus the longest busy period, 22,896
cycles. The study script ``dv/model/dmd_study_history.py`` takes the largest
value over ``L`` and over every accepted mix, for every ``R`` from 4 to 256,
with a knapsack over the other channels' job counts. The response time is also
never longer than the busy period. The held region at the tracker's start is
at most ``span + 7 + ceil((response + 6) / (2 * R)) + 8`` samples.

====  ===============  ============  =================  ==================
R     response         held at       stall allowance    stall allowance
      (cycles)         start         at start (cycles)  tracking (cycles)
====  ===============  ============  =================  ==================
4     2,160            451           488                3,936
5     2,432            424           880                4,920
8     3,888            424           1,408              7,872
16    6,396            381           4,192              15,744
32    11,548           361           9,664              31,488
64    21,908           352           20,480             62,976
128   22,896           270           61,952             125,952
256   22,896           225           146,944            251,904
====  ===============  ============  =================  ==================

The largest held region over all ``R`` is 451 samples, at ``R = 4``.

The stall allowance is the time for which the tracker may take no symbol of
the channel (for example while the carrier unit has no space because LLR
writes stall) before a write overruns the hold, ``(512 - held) * 2 * R``
cycles. The first column applies right after the acquisition in the worst
case. Once the tracker has caught up the region holds at most 20 samples, and
the second column applies. The symbol store in front of the LLR writes adds
its own allowance.

Bursts with 32 or 48-symbol UWs have shorter spans, but their requests can come
as little as 176 samples apart. The bound holds for them only if their
acquisitions take correspondingly less than 432 cycles, which the script
checks with other figures.

Accesses that meet
~~~~~~~~~~~~~~~~~~

* Both read ports requesting in one cycle: the loser of the previous conflict
  wins, the other request waits.
* A read of the word being written in the same cycle cannot be served, because
  that word is not yet in the history (``d = 0``), or is being overwritten
  (``d = 512``). Both are answered with zeros.
* A change of ``hold_idx`` in the cycle of a write is seen by that write's
  overrun check.

Acquisition
-----------

One acquisition unit serves every channel. It takes one waiting burst at a
time, reads the burst's samples from the sample buffer, correlates the UW at
every candidate start of the search window, decides whether the UW is present
and, if it is, estimates the timing, frequency, phase, amplitude and noise of
the burst from the best candidate. Every value below is an integer function of
the samples read, the UW table, the threshold and the burst fields, so the
unit's result can be reproduced exactly.

Notation
~~~~~~~~

``x >> k`` is an arithmetic shift right (floor of ``x / 2^k``) and ``x << k``
a shift left, both on unbounded integers. ``rnd(x, k) = (x + 2^(k-1)) >> k``
rounds half up. ``nbits(v)`` of an integer ``v >= 0`` is the number of bits
of its binary form (zero for zero). Sample indices are taken modulo 2^32.

Service order
~~~~~~~~~~~~~

A channel waits for acquisition while its ``acq_req`` is high, and
``acq_burst`` of that channel holds its burst. When the unit is idle it takes
one waiting burst in a cycle and pulses ``acq_taken`` of that channel in the
same cycle. A burst takes part in the choice from the second cycle in which its
``acq_req`` is high. Among those, the unit takes the one with the earliest
``deadline``. Burst ``a`` is earlier than burst ``b`` when the 32-bit
difference ``a.deadline - b.deadline``, read as a signed number, is negative.
Equal deadlines go to the lower channel number. The order is defined for
deadlines within 2^31 cycles of one another. A channel whose ``stop`` is
asserted is not taken in that cycle. The tracker must lower ``acq_req`` in the
cycle after ``acq_taken`` and after ``stop``.

The unit is idle again in the cycle after its ``acq_done`` and also once a
stopped acquisition has received every read response it requested (see
below). The threshold and the burst's UW pattern are copied when the burst is
taken, so register writes during an acquisition act from the next burst on.

Samples read
~~~~~~~~~~~~

Let ``c`` be the channel, ``n0`` the burst's ``nominal`` (the buffer index of
the UW's first symbol at its nominal position), ``W`` its ``w`` and ``L`` its
``uw_len`` (32, 48 or 64 symbols). The unit uses the samples ``y(s0 + t)``
for ``t = 0 .. 4W + 2L``, where ``s0 = n0 - 2W - 1``. These are the
``4W + 3`` candidate starts ``s0 .. s0 + 4W + 2`` and the ``L`` on-time samples
of each. The burst's span (``span_start`` to ``span_end``) contains all of
them.

The unit reads the buffer words whose first sample index is
``4 * floor(s0 / 4)`` up to ``4 * floor((s0 + 4W + 2L) / 4)``, in increasing
order, one request a cycle at most, on channel ``c``. A sample ``y`` is the
pair ``(yi, yq)`` of 16-bit two's complement rails of ``dmd_iq_t``. Lanes of
the first and last word outside the used range are ignored, also for parity.

The result's ``err`` is the OR of the ``err`` bits of every used sample.
Everything else is computed from the sample values as read, also when ``err``
is set.

UW symbols
~~~~~~~~~~

``i_uw_table`` is the flat concatenation of the UW table registers. Bit
``b`` (0 or 1) of symbol ``m`` of slot ``u`` is
``i_uw_table[(u * UW_MAX + m) * 2 + b]``. The burst uses slot ``uw_idx``,
symbols ``m = 0 .. L - 1``. Symbol ``m`` is ``u(m) = ur(m) + j uq(m)`` with
``ur(m) = 1 - 2 b0`` and ``uq(m) = 1 - 2 b1``.

Candidates and segment sums
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Candidate ``k`` (``k = 0 .. 4W + 2``) starts at sample ``s0 + k`` and reads the
on-time samples ``y(s0 + k + 2m)``, ``m = 0 .. L - 1``. Candidates ``1 .. 4W +
1`` are the window (UW start from ``n0 - 2W`` to ``n0 + 2W`` in half-symbol
steps). Candidates ``0`` and ``4W + 2`` are computed only as neighbours for the
fractional timing and can never be detected.

The UW splits into ``G = L / 16`` segments of 16 symbols. Segment ``g`` of
candidate ``k`` is the exact correlation with the conjugate UW, formed with
additions and sign changes only:

.. code-block:: text

   Sr(k, g) = sum over m = 16g .. 16g + 15 of   yi * ur(m) + yq * uq(m)
   Si(k, g) = sum over m = 16g .. 16g + 15 of   yq * ur(m) - yi * uq(m)
              with (yi, yq) = y(s0 + k + 2m)

``Sr`` and ``Si`` need 22 bits. Both rails are then rounded to 16 bits,
``Tr = rnd(Sr, 6)`` and ``Ti = rnd(Si, 6)`` (``-16384 .. 16384``), and every
later use of a segment takes ``Tr`` and ``Ti``.

Metric, power and detection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   metric(k) = sum over g of  Tr(k, g)^2 + Ti(k, g)^2          (32 bits, at most 2^31)
   p(n)      = (yi(n)^2 + yq(n)^2) >> 8                          (24 bits)
   power(k)  = sum over m = 0 .. L - 1 of  p(s0 + k + 2m)        (30 bits)
   thr(k)    = min((THRESHOLD * power(k)) >> 12, 2^32 - 1)       (32 bits)

Candidate ``k`` of the window is detected when ``metric(k) >= thr(k)`` and
``thr(k) > 0``, so a candidate with too little power for a nonzero threshold
product is never detected. A silent window (every sample with
``yi**2 + yq**2 < 256``) has no UW, and no burst is detected while
``THRESHOLD`` is 0.
``THRESHOLD`` is bits [15:0] of the threshold register (``i_threshold``),
an unsigned number with 8 fraction bits that stands for ``32 * rho``. Bits
[31:16] of the register are not used. Here
``rho = metric / (2 * power)`` is the normalized correlation, between 0 and
1, which in white noise follows a Beta(G, L - G) distribution. A false
detection rate of 1e-3 per 33-candidate window needs ``rho`` near 0.25 for a
64-symbol UW (``THRESHOLD`` = 0x0800), 0.28 for 48 symbols (0x0910) and 0.35
for 32 symbols (0x0B20). One register serves every burst, so it is set for the
shortest UW in use.

The winner ``kw`` is the detected candidate with the largest metric, the
lowest ``k`` on a tie. Without a detected candidate the burst has no UW, and
``found`` is 0.

Timing
~~~~~~

The metrics of the winner's neighbours, ``mm = metric(kw - 1)`` and
``mp = metric(kw + 1)``, give the fractional timing by a parabola through the
three metrics. With ``d = 2 * metric(kw) - mm - mp`` and ``a = |mp - mm|``:

.. code-block:: text

   q    = 0                                    if d <= 0
          min(16, (32 * a + d) / (2 * d))      otherwise, integer quotient
   frac = q if mp >= mm, else -q               (1/64 symbol, -16 .. 16)

The UW's first
symbol is placed at buffer position ``start + frac / 32`` (in samples), where
``start = s0 + kw``. The report's offset from the nominal position in 1/64
symbol is ``offset = 32 * (kw - 2W - 1) + frac``.

Angles and the CORDIC
~~~~~~~~~~~~~~~~~~~~~

Angles are computed by one iterative CORDIC of 16 iterations, shared by every
estimate. Its ``x`` and ``y`` are 20-bit signed and its angle ``z`` is 20-bit
two's complement in units of ``2^-20`` turn, wrapping modulo 2^20. The
arctangent table is ``ATAN[i] = round(atan(2^-i) * 2^20 / (2 pi))`` for
``i = 0 .. 15`` (``ATAN[0]`` = 131072). Both modes use
``dx = y >> i`` and ``dy = x >> i`` of the values before the iteration.

============  ==================================  =====================================
mode          start                               iteration i, direction
============  ==================================  =====================================
vectoring     ``(x, y, z) = (vx, vy, 0)``,        ``y >= 0``: ``x + dx``, ``y - dy``,
              or ``(-vx, -vy, 2^19)`` when        ``z + ATAN[i]``; otherwise
              ``vx < 0``                          ``x - dx``, ``y + dy``,
                                                  ``z - ATAN[i]``
rotation      ``(x, y, z) = (vx, 0, za)``,        ``z >= 0``: ``x - dx``, ``y + dy``,
              or ``(-vx, 0, za - 2^19)`` when     ``z - ATAN[i]``; otherwise
              ``za >= 2^18`` or                   ``x + dx``, ``y - dy``,
              ``za < -2^18``                      ``z + ATAN[i]``
============  ==================================  =====================================

A vector goes into vectoring mode after a block shift that keeps both parts
below 2^16 in magnitude: ``h = max(0, nbits(max(|vx|, |vy|)) - 16)`` and the
inputs are ``vx >> h`` and ``vy >> h``. The angle of the vector is
``ang16 = rnd(z, 4) mod 2^16``, a 16-bit two's complement angle in units of
``2^-16`` turn, and the final ``x`` (the magnitude times the CORDIC gain, about
1.6468) is kept together with ``h``.

Frequency
~~~~~~~~~

The product of consecutive segment sums of the winner is summed over the
segment pairs, with exact products:

.. code-block:: text

   Fr = sum over g = 1 .. G - 1 of  Tr(g) Tr(g-1) + Ti(g) Ti(g-1)
   Fi = sum over g = 1 .. G - 1 of  Ti(g) Tr(g-1) - Tr(g) Ti(g-1)

``theta`` is ``ang16`` of ``(Fr, Fi)``, the phase advance over 16 symbols.
The result's ``freq`` is ``theta``, which reads as the frequency offset in
units of ``2^-20`` cycle per symbol (the range is ``+-1/32`` cycle per
symbol).

Phase and amplitude
~~~~~~~~~~~~~~~~~~~

The segments are combined coherently after removing the frequency. The CORDIC
in rotation mode with ``vx = 9949`` (``round(2^14 / 1.6467602579)``) and
``za = -(theta << 4) mod 2^20`` gives ``cr`` (final ``x``) and ``ci`` (final
``y``), ``2^14`` times the cosine and sine of ``-theta``. Then, from the last
segment down:

.. code-block:: text

   (Xr, Xi) = (Tr(G-1), Ti(G-1))
   for g = G-2 down to 0:
       (Xr, Xi) = (Tr(g) + rnd(Xr cr - Xi ci, 14),  Ti(g) + rnd(Xr ci + Xi cr, 14))

``(Xr, Xi)`` goes through the CORDIC in vectoring mode, giving ``ang16`` as
``psi``, the final ``x`` as ``xm`` and the block shift ``h``. The phase of the
UW at its centre is

.. code-block:: text

   phase = (psi + (((G - 1) * theta + 1) >> 1)) mod 2^16

in units of ``2^-16`` turn. The amplitude of the UW symbols (the square root of
their signal power, in sample units) is

.. code-block:: text

   amp = min(65535, rnd(xm * AMPC(L) << h, 16))

with ``AMPC`` = 56281, 37521 and 28141 for L = 32, 48 and 64, which is
``round(2^16 * 64 / (1.6467602579 * sqrt(2) * L))``.

Noise, Es/N0 and LLR gain
~~~~~~~~~~~~~~~~~~~~~~~~~

Powers below are in units of 256 times the square of a sample unit.

.. code-block:: text

   pw    = (power(kw) * RL(L)) >> 22         RL = 131072, 87381, 65536 for L = 32, 48, 64
   a2    = (amp * amp) >> 8
   noise = max(pw - a2, pw >> 10, 1)

The reciprocal of ``noise`` comes from a table of 256 entries. With
``e = nbits(noise) - 1`` and ``i = ((noise << 8) >> e) - 256`` (the eight bits
below the leading one), ``RCP[i] = round(2^24 / (2i + 513))``, and
``1 / noise`` is taken as ``RCP[i] * 2^-(15 + e)``.

.. code-block:: text

   esn0 = min(65535, rnd(a2 * RCP[i], 7 + e))
   gain = min(65535, rnd(((amp * RCP[i]) * 46341), 19 + e))

``esn0`` is the linear ratio of signal power to noise power per symbol with 8
fraction bits. ``gain`` is ``8 sqrt(2) amp / sigma^2`` with 16 fraction bits,
where ``sigma^2`` is the noise variance per complex sample in sample units and
46341 is ``round(8 sqrt(2) * 2^12)``. A symbol ``z`` on the scale of the buffer
samples then has the LLR ``gain * z / 2^16`` in the engine's LLR scale
(channel LLR times 4).

Result
~~~~~~

``acq_done`` is a one-cycle pulse with ``acq_ch`` and ``acq_result``. It comes
for every burst taken, except one whose ``stop`` is asserted at or before the
cycle of its ``acq_done``. A stopped acquisition ends at once, and its
outstanding read responses are received and dropped before the unit takes the
next burst.

=============  ====  ==========================================================
field          bits  value
=============  ====  ==========================================================
``found``      1     a candidate of the window was detected
``err``        1     parity error in a used sample, set with or without ``found``
``start``      32    ``s0 + kw``, buffer index of the winner's first UW sample
``frac``       6     fractional timing in 1/64 symbol, two's complement
``offset``     16    ``32 * (kw - 2W - 1) + frac``, signed, 1/64 symbol
``freq``       16    ``theta``, signed, 2^-20 cycle per symbol
``phase``      16    UW phase at its centre, 2^-16 turn
``amp``        16    ``amp``, sample units
``esn0``       16    ``esn0``, 8 fraction bits
``gain``       16    ``gain``, 16 fraction bits
``metric``     32    ``metric(kw)``
``thr_prod``   32    ``thr(kw)``
=============  ====  ==========================================================

Without a detection ``found`` is 0, ``metric`` and ``thr_prod`` are those of
the window candidate with the largest metric (the lowest ``k`` on a tie), and
every other field except ``err`` is zero.

An acquisition with ``L = 64`` and ``W = 8`` ends within 384 cycles of its
``acq_taken`` when the buffer accepts every read request at once and answers
it 3 cycles later, as in Sample buffer. The unit keeps at most 8 words
requested and not yet used.

Timing recovery
---------------

The tracker (``wfec_dmd_trk``) arms each channel's bursts, asks for their
acquisition and then runs one timing loop per channel. Every symbol of a burst
is interpolated from the channel's sample buffer at the loop's position, and
its on-time interpolant goes to the carrier unit on ``trk_sym``. All indices
below are sample indices of the channel at 2 samples per symbol, and a
difference of two indices is taken modulo ``2**32`` and read as a signed
32-bit value.

Arming
~~~~~~

The tracker keeps one pending burst per channel. In every cycle in which
``arm[burst.ch]`` is high it copies ``burst`` into the pending slot of
channel ``burst.ch``. While ``arm[c]`` is high the controller must present
channel ``c``'s pending burst on ``burst`` at least once every ``CHANNELS``
cycles, always with the same content. The slot is emptied when ``arm[c]`` is
low, so the controller withdraws a pending burst by lowering ``arm[c]``.
``arm[c]`` is ignored in the cycle of ``armed[c]`` or ``late[c]`` and in the
two cycles after it, and by then the controller has lowered it or presents its
next pending burst.

A pending burst of channel ``c`` is taken up in a cycle in which all of the
following hold:

* the slot is full and ``arm[c]`` is high;
* the channel has no burst in the tracker, and no symbol or read of a stopped
  burst is still in flight;
* ``stop[c]`` is low;
* ``wr_idx[c] - span_start >= 0``.

The word that holds the span start is at distance
``d = wr_idx[c] - (span_start & ~3)``. If ``d > 508`` (``SBUF_DEPTH -
SBUF_GROUP``), the channel's next word write replaces that word or it has
already left the history. ``late[c]`` is pulsed, nothing is held and the burst
leaves the tracker. The limit is one word short of the history of Sample
buffer, so a burst is never armed on a word that its hold cannot protect.
Otherwise ``armed[c]`` is pulsed and the burst becomes the channel's active
burst. In the cycle of the pulse
``hold_valid[c]`` is high with ``hold_idx[c] = span_start``. The pulse comes
one cycle after the cycle in which the conditions held, so a ``stop[c]`` in
the cycle of ``armed[c]`` applies to the new burst. The active burst also
copies ``LOOP_GAIN``, which it uses to its end.

Because the pulse answers ``arm[c]`` of the cycle before, ``armed[c]`` can
come in a cycle in which ``arm[c]`` is already low. A burst is withdrawn for
certain only from the cycle after the one in which ``arm[c]`` is low. A
controller that withdraws a pending burst while ``arm[c]`` is high therefore
raises ``stop[c]`` in the next cycle, which ends the burst if ``armed[c]``
comes with it and is ignored otherwise.

Acquisition request
~~~~~~~~~~~~~~~~~~~

Once ``wr_idx[c] - span_end >= 1`` (the span's last sample can be read),
``acq_req[c]`` is raised with ``acq_burst[c]`` set to the active burst, and
both stay unchanged until the cycle of ``acq_taken[c]``. ``acq_req[c]`` is
low from the cycle after ``acq_taken[c]``. The channel then waits for
``acq_done`` with ``acq_ch = c``:

* with ``found`` 1 and ``err`` 0 the burst starts tracking from
  ``acq_result.start`` and ``acq_result.frac``;
* otherwise the burst leaves the tracker in the cycle after ``acq_done``
  without a symbol.

An ``acq_done`` for a channel that does not wait for one is ignored. The
acquisition serves one burst at a time, so a result for a stopped burst
always comes before the next burst of the channel is taken.

Loop state
~~~~~~~~~~

Each channel keeps:

=========  ======  ==========================================================
state      bits    meaning
=========  ======  ==========================================================
``P``      56      position of the next on-time interpolant in units of
                   ``2**-24`` sample, modulo ``2**56``. ``m = P >> 24``
                   (modulo ``2**32``) is the sample at or before it and
                   ``j = (P >> 18) & 63`` the interval in 1/64 sample
``V``      16      loop integrator, signed, in ``2**-24`` sample per symbol
``prev``   2 x 16  on-time interpolant of the previous symbol
``k``      15      symbols produced so far
=========  ======  ==========================================================

At the start of tracking ``P = start * 2**24 + frac * 2**19``, where
``frac`` is read as a signed 6-bit value in 1/64 symbol, ``V = 0`` and
``k = 0``.

Interpolator
~~~~~~~~~~~~

The interpolator is a cubic Lagrange interpolator on four samples. Its
coefficients come from a table of 64 intervals with four signed 16-bit taps
each (14 fraction bits). With ``D = 6 * 64**3 = 1572864``, tap ``i`` of
interval ``j`` is ``C[j][i] = floor((2**15 * n_i(j) + D) / (2 * D))``, where

* ``n_0(j) = -j * (j - 64) * (j - 128)``
* ``n_1(j) = 3 * (j + 64) * (j - 64) * (j - 128)``
* ``n_2(j) = -3 * (j + 64) * j * (j - 128)``
* ``n_3(j) = (j + 64) * j * (j - 64)``

For example ``C[0] = (0, 16384, 0, 0)`` and
``C[32] = (-1024, 9216, 9216, -1024)``. The interpolant at base ``b`` with
interval ``j`` is, for the I and the Q rail separately,

``y = sat16(floor((sum over i of C[j][i] * x[b - 1 + i] + 2**13) / 2**14))``

where ``x[n]`` is the rail of sample ``n`` and ``sat16`` clamps to -32768 and
32767. Each symbol has two interpolants with the same ``j``: the mid
interpolant at base ``m - 1`` and the on-time interpolant at base ``m``.
Together they read samples ``m - 2`` to ``m + 2``, so the interpolator's lead
and lag are both 2 samples.

Timing error and loop
~~~~~~~~~~~~~~~~~~~~~

For symbol ``k`` with mid interpolant ``mid`` and on-time interpolant
``cur``, the Gardner error is the exact integer

``e = mid.i * (prev.i - cur.i) + mid.q * (prev.q - cur.q)``

which fits 34 bits, and ``e = 0`` for ``k = 0``. With ``KP`` and ``KI`` from
the burst's copy of ``LOOP_GAIN``, ``rnd(e, s) = e`` for ``s = 0`` and
``floor((e + 2**(s - 1)) / 2**s)`` otherwise, and ``satN`` clamping to
``N`` bits signed, the loop update is

* ``p = sat20(rnd(e, KP))``
* ``V = sat16(V + sat16(rnd(e, KI)))``
* ``P = P + 2**25 + p + V`` (the new ``V``)
* ``prev = cur``, ``k = k + 1``

The loop runs on every symbol, UW and pilot symbols included. A shift of 34
or more turns its term off.

================  ======  =====================================================
``LOOP_GAIN``     bits    meaning
================  ======  =====================================================
``KP``            [5:0]   proportional shift
``KI``            [13:8]  integral shift
reserved          others  read as 0
================  ======  =====================================================

The loop gain grows with the signal power at the matched filter's output.
``KP = 7`` and ``KI = 16`` suit a mean symbol power ``i**2 + q**2`` near
``2**24`` and track a symbol clock offset of 100 ppm at an Es/N0 of -1 dB.
A level 6 dB lower needs both shifts reduced by 2.

Symbols of a burst
~~~~~~~~~~~~~~~~~~

A burst with a UW of ``L`` symbols (``burst.uw_len``), ``Nd`` data symbols,
and pilot blocks of ``Pl`` symbols after every ``Pp`` data symbols produces

``N = L + Nd + Pl * floor((Nd - 1) / Pp)``

symbols, and ``N = L + Nd`` when ``Pl`` is 0. In order these are the ``L``
UW symbols, then blocks of ``Pp`` data symbols each followed by ``Pl`` pilot
symbols, and then the last data block of ``Nd - Pp * floor((Nd - 1) / Pp)``
symbols, which no pilot block follows. ``trk_sym`` carries no symbol kind.

Every symbol appears once on ``trk_valid`` with ``trk_sym.ch`` the channel and
``trk_sym.i``, ``trk_sym.q`` its on-time interpolant. Symbols of one channel
appear in this order. Symbols of different channels interleave in an order
that depends on timing. ``trk_sym.err`` is set when any of the samples
``m - 2`` to ``m + 2`` read for the symbol carried ``err``. Such a symbol's
interpolants are computed from the data as read and the loop goes on.

After the last symbol's loop update the burst leaves the tracker and
``trk_rate[c]`` takes ``V``. ``trk_rate[c]`` is 0 from ``armed[c]`` until
then, and keeps its value after the burst until the next ``armed[c]``.

Hold and read order
~~~~~~~~~~~~~~~~~~~

A symbol uses the two buffer words that hold samples ``m - 2`` and ``m + 2``,
words ``b = (m - 2) >> 2`` and ``b + 1`` (word ``w`` starts at sample
``4 * w``). The loop moves ``P`` by 2 samples and less than 1/16 sample more,
so the next symbol's ``b`` is ``b`` or ``b + 1``. Each channel therefore reads
its words ahead of its symbols into a cache of four words
(``TRK_CACHE_WORDS``), and every word of a burst is read once.

From its second cycle of tracking the channel requests its words on ``trk_rd``
in increasing order, starting with word ``b`` of the first symbol. A word is
requested once it is in the history (``wr_idx[c] - 4 * w >= 4``) and lies
less than 3 words (``TRK_AHEAD``) ahead of ``b`` of the channel's next
symbol. A symbol starts once both of its words have been received, which
implies ``wr_idx[c] - (m + 2) >= 1``. After the symbol's loop update
``hold_idx[c]`` is ``m - 2`` of the next position, so every sample that the
next symbol needs stays held. ``hold_valid[c]`` is high from ``armed[c]`` until
the burst leaves the tracker.

Rate and credit
~~~~~~~~~~~~~~~

The tracker computes at most one interpolant a cycle over all channels, so at
most one symbol starts every two cycles. ``trk_rd`` carries at most one
request a cycle, and a channel that has caught up with its samples reads one
word every two symbols. A channel has at most one symbol in flight and its
next symbol starts only after the previous one's loop update, at least 8
cycles after it. Because the words are already read, a channel whose samples
are in the buffer starts a symbol every 8 cycles when nothing stalls it, twice
the real-time rate of 16 cycles a symbol at R = 4. Channels that can start a
symbol are served in round-robin order, and so are channels that can read.

A symbol of channel ``c`` starts only in a cycle in which ``car_space[c]`` is
high. It appears on ``trk_valid`` later, and the channel's next symbol starts
at least 4 cycles after that, so ``car_space[c]`` may count the symbols that
it has received up to 3 cycles late.

Stop
~~~~

``stop[c]`` ends channel ``c``'s active burst. From the next cycle no symbol
of the burst appears on ``trk_valid``, ``acq_req[c]`` and ``hold_valid[c]``
are low and a later ``acq_done`` for the burst is ignored. A symbol in flight
is dropped without a loop update, and a read already requested is answered
and dropped. ``trk_rate[c]`` stays 0. A channel without an active burst
ignores ``stop[c]``, and the pending slot is kept.

Carrier recovery
----------------

``wfec_dmd_car`` removes the carrier phase from the timing-corrected symbols of
each channel. The estimate is feed-forward from the known symbols of the burst
(the UW and the pilot blocks), so no decision-directed loop is involved. Each
channel has its own symbol store for the data symbols, its own correlators and
its own fit state. One CORDIC and one fit datapath are shared by all channels.

Notation
~~~~~~~~

All quantities are integers. ``x >> k`` is an arithmetic right shift, which is
``floor(x / 2**k)``. ``rnd(x, k) = (x + 2**(k-1)) >> k`` rounds half up.
``wrap(x, n) = ((x + 2**(n-1)) mod 2**n) - 2**(n-1)`` maps ``x`` into
[-2**(n-1), 2**(n-1)). Angles are fractions of a turn: a value in turn units of
``2**-n`` wraps modulo ``2**n``.

Burst layout
~~~~~~~~~~~~

The burst parameters are read from ``active[ch]`` when the first symbol of a
burst arrives on ``trk_sym``. Symbols of a burst are numbered ``t = 0, 1, ...``
in arrival order. The burst starts with the UW of ``uw_len`` symbols (32, 48 or
64, slot ``uw_idx``). Data follows in groups of ``Pp`` symbols. When ``Pl`` is
at least 1, a pilot block of ``Pl`` symbols follows every group after which
more data follows, so the burst never ends with a pilot block. Pilot symbol
``k`` of every block is UW symbol ``k`` of the burst's slot. With ``Pl = 0``
there are no pilots and ``Pp`` is ignored.

=========================  ====================================================
figure                     value
=========================  ====================================================
pilot blocks ``J``         ``ceil(ndata / Pp) - 1`` when ``Pl >= 1``, else 0
block spacing ``S``        ``Pp + Pl``
first symbol of block j    ``p(j) = uw_len + j * Pp + (j - 1) * Pl``, j = 1 to J
doubled centre of block j  ``C(j) = 2 * p(j) + Pl - 1``
doubled centre of the UW   ``C(0) = uw_len - 1``
data group g               the data symbols between block g and block g + 1
                           (group 0 follows the UW, group J ends the burst),
                           g = 0 to J
look-ahead ``L``           3 if ``4 * Pp <= 512``, else 2 if ``3 * Pp <= 512``,
                           else 1 if ``2 * Pp <= 512``, else 0
=========================  ====================================================

The known symbol for UW symbol ``k`` is taken from ``i_uw_table``, in which bit
``2 * (slot * UW_MAX + k) + b`` is bit ``b`` of symbol ``k``. The symbol is
((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2), as in the modulation.

Correlation
~~~~~~~~~~~

For a known symbol with bits (b0, b1), let ``a = 1 - 2 b0`` and
``c = 1 - 2 b1``. The received symbol (``zi``, ``zq``, 16 bits each) adds

* ``a * zi + c * zq`` to the real part,
* ``a * zq - c * zi`` to the imaginary part

of the sum of its phase point. Each UW segment of 16 symbols (UW symbols
``16 u`` to ``16 u + 15``, ``u = 0`` to ``U - 1`` with ``U = uw_len / 16``) and
each pilot block is one phase point. Sums are exact in 22 bits.

CORDIC
~~~~~~

The angle of a phase point with sum (``x``, ``y``), both in [-2**21, 2**21), is
``cordic(x, y)`` in turn units of ``2**-16``:

1. If ``x < 0``, set ``x, y = -x, -y`` and ``a = 32768``, else ``a = 0``.
2. For ``i = 0`` to 13: if ``y >= 0``, set ``x, y, a = x + (y >> i),
   y - (x >> i), a + A(i)``, else ``x, y, a = x - (y >> i), y + (x >> i),
   a - A(i)``. The updates of one step use the values from before the step.
3. The result is ``a mod 2**16``.

``A(i) = round(2**16 * atan(2**-i) / (2 pi))``, so A(0) to A(13) are 8192,
4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1. ``x`` and ``y`` stay
within 25 bits.

UW estimate
~~~~~~~~~~~

The U segment angles ``s(u)`` are unwrapped against each other:
``d(0) = 0``, ``d(u) = d(u-1) + wrap(s(u) - s(u-1), 16)``. With
``Sd = d(0) + ... + d(U-1)`` and ``N = sum of w(u) * d(u)``:

=====  ==============  ======  =======
U      w(0) to w(U-1)  R(U)    K(U)
=====  ==============  ======  =======
2      -1, 1           32768   65536
3      -1, 0, 1        21845   32768
4      -3, -1, 1, 3    16384   6554
=====  ==============  ======  =======

* UW phase, at doubled position ``C(0)``, turn units of ``2**-20``:
  ``th_uw = ((s(0) << 4) + rnd(Sd * R(U), 12)) mod 2**20``.
* UW frequency, turn units of ``2**-28`` per symbol (26 bits signed):
  ``w_uw = rnd(N * K(U), 8)``.

``R(U) = round(2**16 / U)`` and ``K(U) = round(2**20 / D(U))`` with D = 16, 32
and 160 are the mean and least-squares slope of segment phases spaced 16
symbols apart.

Pilot fit
~~~~~~~~~

Bursts with ``J >= 1`` refine the UW estimate with every pilot block. The fit
state is a phase ``th`` (turn units of ``2**-20``, modulo ``2**20``) at the
centre of the newest point and a frequency ``wb`` (turn units of ``2**-20`` per
block spacing, 32 bits signed and kept modulo ``2**32``). It is started from
the UW:

* ``th = (th_uw + rnd(w_uw * (uw_len - Pl), 9)) mod 2**20``, which is the UW
  line at doubled position ``C(1) - 2 S``, one spacing ahead of block 1,
* ``wb = rnd(w_uw * S, 8)``.

Let ``m0 = min(max(L, 1), J)``. When ``m0 >= 2``, the frequency is refined
before any block is fitted. With ``B(j)`` the complex sum of block j,
``P = sum over j = 2 .. m0 of B(j) * conj(B(j-1))`` (both parts within 46 bits
signed). ``P`` is shifted right arithmetically by the smallest ``k >= 0`` that
brings both parts into [-2**21, 2**21), and ``aP = cordic(Pr >> k, Pi >> k)``.
Then ``wb = wb + wrap((aP << 4) - (wb mod 2**20), 20)``, which keeps the whole
turns of the UW frequency and takes the fraction from the pilots.

Block j (1 to J) with angle ``s(j) = cordic(B(j))`` then updates the state:

1. ``n = min(j + 1, 32)``
2. ``pr = (th + wb) mod 2**20``
3. ``e = wrap((s(j) << 4) - pr, 20)``
4. ``th = (pr + rnd(AL(n) * e, 15)) mod 2**20``
5. ``wb = wb + rnd(BE(n) * e, 15)``

with ``AL(n) = floor((2**17 * (2n - 1) + n (n + 1)) / (2 n (n + 1)))`` and
``BE(n) = floor((6 * 2**16 + n (n + 1)) / (2 n (n + 1)))``, which are
``2**15 * 2 (2n - 1) / (n (n + 1))`` and ``2**15 * 6 / (n (n + 1))`` rounded
half up. Up to 32 points this is the least-squares line through the UW point
and the blocks, with equal weights. Blocks 1 to ``m0`` are fitted when block
``m0`` has arrived, later blocks when they arrive. The state after block j is
state j. Its per-symbol frequency is ``w(j) = rnd(wb * rS, 16)`` in turn units
of ``2**-28``, with ``rS = floor((2**25 + S) / (2 S))``, and its position is
``C(j)``. State 0 is the UW line: phase ``th_uw``, frequency ``w_uw``,
position ``C(0)``.

Derotation
~~~~~~~~~~

Data group g is derotated with state ``m(g) = min(g + L, J)``. A burst without
pilots (or with ``J = 0``) is derotated from state 0. For the data symbol at
position ``t`` with state (``th``, ``w``, ``C``):

1. Phase in turn units of ``2**-28``:
   ``ph = (((th << 9) + w * (2 t - C)) >> 1) mod 2**28``
2. Table index: ``k = rnd(ph, 18) mod 1024``
3. ``co = round(2**14 * cos(2 pi k / 1024))``, ``si = round(2**14 * sin(2 pi k
   / 1024))``
4. ``i = sat16(rnd(zi * co + zq * si, 14))``,
   ``q = sat16(rnd(zq * co - zi * si, 14))``, where ``sat16`` limits to
   [-32768, 32767]

Rounding in step 3 is to the nearest integer (no value of the table lies
halfway).

Release and order
~~~~~~~~~~~~~~~~~

A data symbol of group g is released for derotation once state ``m(g)`` is
computed. Symbols of one channel leave on ``car_sym`` in burst order, data
symbols only, with ``last`` set on the burst's last data symbol. The order
between channels is free.

UW and pilot symbols are not stored. ``car_space[ch]`` is high when the
channel's store holds fewer than 512 data symbols or the channel's next symbol
is a UW or pilot symbol, so the pilot block that completes a look-ahead is
always taken. It is low from the burst's last symbol until its last data symbol
has been read from the store, so the next burst of the channel never meets the
tail of the previous one. It is also low on every channel while the queue of
phase points waiting for the fit holds more than five points. Between bursts
it stays low until no symbol or phase point of the previous burst, finished or
stopped, is left in the unit. With ``L`` chosen as above,
``(L + 1) * Pp <= 512`` and a burst never waits for space that only its own
release could free.

The unit keeps ``w(j)`` modulo ``2**29``. This changes ``w * (2 t - C)`` by a
multiple of ``2**29`` at most, so every phase ``ph`` is unchanged.

Pilot spacing
~~~~~~~~~~~~~

The carrier slip limit (at most 1e-3 of bursts with more than 2 % of their
data symbols derotated beyond 45 degrees, at Es/N0 = -0.43 dB with 2,487 data
symbols, a 64-symbol UW and ``Pl = 8``) holds on the fixed-point model at
``Pp = 120`` (``make accuracy-dmd``) and ``Pp = 128``
(``make accuracy-dmd DMD_FIGURE=spacing``). 128 is the largest spacing
measured at which it holds. Every ``Pp`` from 16 to 1,024 is accepted and
processed as stated above, but a wider spacing shortens the look-ahead and
leaves the UW frequency estimate to carry the phase across a whole spacing, so
the slip rate rises steeply. The rates measured above 128 are listed with the
known issues of the README.

Throughput
~~~~~~~~~~

The derotator reads one stored symbol a cycle. The fit takes 16 cycles for a
UW segment and 22 for a pilot block after block ``m0``. The burst's last UW
segment takes up to 47 cycles and block ``m0`` up to 74. With a phase point
every 16 or 17 symbols on all eight channels and no stall downstream, the unit
takes 0.74 symbols a cycle, three times the real-time rate of 0.25.

Errors and stop
~~~~~~~~~~~~~~~

``err`` on ``car_sym`` is set when the symbol arrived with ``err``, when its
store word was read with a parity error, or when any UW or pilot symbol that
state ``m(g)`` was built from arrived with ``err``. The symbol store is a
RAM of 512 words per channel, one RAM for all channels (``GRP_SSTORE``). An armed injection is taken by the
next store write.

``stop[ch]`` ends the channel's burst at once. Stored symbols of the channel,
symbols already read for derotation but not yet sent, and a symbol arriving in
the same cycle are dropped, and the fit state is not used again, because the
channel's next burst builds its own. No ``car_sym`` of the
channel is valid in the cycle of the stop. The channel's next symbol starts a
new burst.

LLRs and output
---------------

``wfec_dmd_demap`` turns each derotated data symbol (``zi``, ``zq``) into two
LLRs with the burst's gain ``llr_gain[ch]``, an unsigned 16-bit factor with 16
fraction bits (G = ``llr_gain`` / 2**16). The acquisition's gain and the
descriptor's fixed gain use this format.

* ``LLR(b0) = clamp(rnd(G16 * zi, 16), -31, 31)``
* ``LLR(b1) = clamp(rnd(G16 * zq, 16), -31, 31)``

where ``G16`` is ``llr_gain`` as an integer. A positive LLR means a zero bit.
Each LLR takes one byte, sign-extended from 6 bits. Data symbol ``i`` of the
burst (from 0) gives byte ``2 i`` (b0) and byte ``2 i + 1`` (b1).

Output words
~~~~~~~~~~~~

Bytes are packed little-endian into 64-bit words per channel: byte ``8 w + k``
is bits ``[8k+7:8k]`` of word ``w``. The burst has ``Nw = ceil(ndata / 4)``
words at addresses ``out_addr + 8 w``, and the bytes of the last word past
``2 * ndata`` are zero. A beat carries ``err`` when its word was read from the
output buffer with a parity error or when any symbol in it arrived with
``err``.

Write requests
~~~~~~~~~~~~~~

The requests of a burst depend only on ``out_addr`` and ``ndata``. Starting at
word 0, each request takes the next ``n`` words, with ``n`` the smallest of 16,
``(4096 - (addr mod 4096)) / 8`` and the words left, where ``addr`` is the
address of its first word. A request carries:

=============  ================================================================
field          value
=============  ================================================================
``addr``       address of its first word
``beats``      ``n``
``ch``         channel
``pad_bytes``  ``8 * Nw - 2 * ndata`` on the burst's last request, else 0
``last``       set on the burst's last request
=============  ================================================================

A request is offered on ``dmap_req`` once all of its words are in the output
buffer. Its beats follow on ``dmap_beat`` in address order, and the beats of
one request are all sent before those of the next. Beats can be offered once
their request is on offer, before it has been accepted, so the DMA takes them
in request order. Requests of one channel are offered in address order. The
order among requests of different channels is not specified.

The output buffer holds 32 words per channel (``GRP_OUT``), two requests of 16
beats. A word stays in it until its beat has been read. ``demap_space`` is low
while any channel holds more than 30 words, so a stalled channel holds back
all channels. An armed injection is taken by the next word written.

``stop[ch]`` discards the channel's partial word and every formed request of
the channel that the DMA has not accepted, except the one on offer in the cycle
before the stop (Errors, abort and watchdog). A discarded request is never
offered and none of its beats is sent. Its words are freed, as are the
completed words that no formed request covers. Accepted requests and the request kept are
sent in full with their beats, so writes already requested drain and nothing
new is requested.

Burst flow and report order
---------------------------

Fetched descriptors are held in a dispatch queue of four entries in ring
order. An entry is freed when its descriptor is dispatched, or when its
descriptor has been reported and every older entry has been freed.

1. Fetch. The fetch reads the ring at its own read pointer, which equals
   ``DESC_HEAD`` plus the reads decided whose last beat has not arrived. While
   ``CTRL.enable`` is 1, the block is not halted, the read pointer differs
   from ``DESC_TAIL``, the dispatch queue has a free entry, the number of
   bursts in flight is below the ring size and the next descriptor number is
   free (below), a read of that slot is decided and the read pointer advances.
   The descriptor is read into a free entry. Descriptor reads complete in
   issue order, and ``DESC_HEAD`` advances in the cycle after the last beat of
   a read, so it passes a slot only when nothing more is read from it.
2. Check. Every descriptor is checked in the cycle after the last beat of
   its read arrives (Checks), and an error on that beat is taken in that
   cycle. A descriptor that fails, or whose read failed,
   is reported at once and is never converted or dispatched, whatever waits
   ahead of it. The same holds for a descriptor in the queue that is aborted,
   and for one that passed its checks and finds its channel's ``CH_ENABLE``
   bit low in a later cycle (status 5, detail 0).
3. Convert and dispatch. A descriptor that passed its checks is converted
   as stated under Descriptor once every older descriptor of the queue has
   been dispatched or reported, and a late one is reported. Each channel has
   two burst slots. A converted descriptor goes to a free slot of its channel
   as the channel's pending burst. A channel holds at most one pending burst.
   While the channel of the converted descriptor has a pending burst, that
   descriptor waits, and the descriptors behind it wait for their
   conversion. A descriptor behind it that fails its checks, fails its read
   or is aborted is still reported at once.
4. Arm. ``arm[c]`` is high while channel ``c`` has a pending burst and no
   running burst. The tracker answers with ``armed[c]`` (the burst is now
   running) or ``late[c]`` (status 7, reported at once).
5. Run. The running burst is presented on ``active[c]``. ``llr_gain[c]`` takes
   the burst's gain in the cycle after its ``acq_done``: the fixed gain with
   gain_fixed 1, otherwise the measured one. An ``acq_done`` without a
   detection ends the burst with status 6. The burst stops running when the
   demapper's request carrying ``last`` for the channel is accepted by the
   DMA, or when it ends with an error.
6. Write-out. A burst that is no longer running waits for the write
   responses of all its LLR requests. Its slot stays occupied, and the
   channel's next burst can be armed meanwhile.
7. Report. Once the last response has arrived, the report is queued.
   Reports are written in the order of the queue. A report write is issued
   when the report ring has space (distance from ``RPT_HEAD`` to ``RPT_TAIL``
   below the ring size) and no other report write is outstanding.
   ``RPT_TAIL`` advances when its write response arrives with OKAY, and the
   slot or queue entry is freed.

Every fetched descriptor gets exactly one report. Reports are in completion
order, not ring order, and the order among reports of bursts that complete
within a few cycles of each other is not specified. A testbench matches
reports to descriptors by ``seq``. Two bursts that both became running on
one channel are reported in ring order, because the younger one's report
waits for the older one's. A burst that never ran (illegal, late, aborted
while pending or before dispatch, or failed in its descriptor read) is
reported as soon as it ends, ahead of older bursts of its channel and ahead
of older descriptors that wait for dispatch.

While the report queue has a free entry in every cycle, the report of a
descriptor that fails its checks is queued within 45 cycles of the cycle of
its read's last beat. The report of a descriptor aborted before dispatch is
queued within 45 cycles of the access phase of the ``ABORT`` write, or of the
last beat of its read if that comes later. The figure allows for four other
reports of the dispatch queue ahead of it and for the eight other report
sources served in turn before each. A burst that waits for its channel's slot
delays neither.

LLR write requests of a channel are counted against the channel's running
burst when the DMA accepts them. Their responses are returned in request
order, so the responses of a burst in write-out always precede those of the
running burst of the same channel.

The report queue holds 20 reports, as many as the dispatch queue and the
burst slots of all channels hold together. When it is full, a burst that has
finished stays in its slot, and a descriptor that has failed or been aborted
keeps its entry of the dispatch queue until a report queue entry is free. The
queue cannot fill while the ring has 16 entries or fewer, because at most 16
bursts are then in flight.

A burst is in flight from the issue of its descriptor read until
``RPT_TAIL`` advances over its report. Because reports are in completion
order, ``RPT_TAIL`` can pass the report of a younger burst while an older one
is still in flight. A ring slot can then be read again while the burst read
from it earlier is in flight, and two bursts in flight can share a ring
index. The number of bursts in flight never exceeds the ring size.

Each descriptor read gets a 16-bit descriptor number, the number of
descriptors read before it since the last successful ``RING_SIZE`` write,
modulo ``2**16``. Its low ``L`` bits are the ring index, so firmware knows the
number of every descriptor that it posts. The report carries the number in
``seq`` and ``ABORT`` names it. No two bursts in flight have the same number:
the fetch does not decide a read whose number is a multiple of ``2**15`` while
a burst in flight has a number in the same half of the number space, which can
only be a burst read at least ``2**15`` descriptors earlier. The fetch waits
there until that burst's report has been written. Ring slots never hold up the
fetch.

Firmware writes a descriptor into the slot at ``DESC_TAIL`` before it moves
``DESC_TAIL`` past it. A descriptor slot can be written again once
``DESC_HEAD`` has passed it, even while the burst read from it is in flight.
Each report and each ``ABORT`` then names its burst by descriptor number,
whatever the slot holds now. A report slot is free again when firmware has
moved ``RPT_HEAD`` past it.

Errors, abort and watchdog
--------------------------

The first error of a burst decides its status. Later errors of the same burst
change nothing.

======  ===============  =========================  ===========================
status  cause            action                     detail
======  ===============  =========================  ===========================
1       error response   stop the burst, drain its  [3:0] 0 descriptor read, 1
        on the           writes                     LLR write. [5:4] the
        descriptor read                             response of a descriptor
        or an LLR write                             read, 0 for an LLR write
2       parity error     stop the burst, drain its  [3:0] 1 acquisition result,
                         writes                     2 LLR write, 3 descriptor
                                                    read
3       illegal          no dispatch, no traffic    check number
        parameters
4       watchdog         as abort                   [1:0] 2
5       abort            stop the burst, drain its  [1:0] 0 before dispatch,
                         writes                     1 pending, 2 running or in
                                                    write-out
6       no UW            no LLRs                    0
7       late             no LLRs                    0
8       overrun          stop the burst, drain its  0
                         writes
======  ===============  =========================  ===========================

A running burst is stopped by a pulse on ``stop[c]`` in the cycle after the
cause. The acquisition, tracker, carrier and demapper end their work on the
channel's running burst, and the demapper offers no new LLR write request for
it. From the cycle of ``stop[c]`` on, the demapper may offer for the channel
only the request that it was already offering in the cycle before, which the
DMA still accepts and which belongs to the stopped burst. At most one LLR
write request of the burst is therefore accepted after the cycle of the cause,
so the requests that can add to ``llr_bytes`` are those accepted up to and
including that cycle and this one request, if it was on offer. The channel's
next burst is armed only once two cycles have passed after ``stop[c]`` with no
request of the channel offered. A stop is also sent when a running burst ends
with status 6, so that every unit leaves the burst. The burst's requests
already accepted by the DMA are written out and their responses awaited (the
drain), then the report is queued. A burst in write-out that meets an error
gets no stop, because it has no work left in the units, and only awaits its
responses.

The causes reach the controller as follows: ``overrun[c]`` from the sample
buffer for the running burst, ``acq_result.err`` with ``acq_done``, the
``err`` flag of ``wr_resp`` with the response of each LLR write burst, its
``parity`` flag with the response of a request's last burst, and the DMA's
error and parity flags on descriptor reads.

Abort
~~~~~

A write to ``ABORT`` names a descriptor number. If a fetched burst with that
number has not finished, it ends with status 5. A burst that reached a channel
has finished when its report is ready to be queued. A burst that never reached
a channel has finished once its outcome is decided (a failed check, a late
placement, a failed descriptor read or an earlier abort), even while its
report waits for the report queue. A descriptor in the dispatch queue is
reported at once with detail 0, or once the last beat of its read has arrived
if that comes later. A pending burst is reported with detail 1, at once if
``arm[c]`` is low in the cycle of the access. If ``arm[c]`` is high, the
tracker may take the burst up in that cycle (Arming), so ``stop[c]`` is pulsed
in the next cycle and the report is queued no earlier than two cycles after
the stop. A running burst is stopped and drained. A burst in write-out awaits
its responses. Otherwise ``IRQ_STATUS[2]`` (abort miss) is set in the cycle
after the access, so a read that follows the write sees it, and no burst
changes. Because no two bursts in flight share a descriptor number, at most
one burst matches. A burst that already has an error keeps its status.

A fall of a channel's ``CH_ENABLE`` bit aborts, as above, the channel's
pending and running bursts and every descriptor of the channel that passed
its checks and waits for dispatch. A descriptor of the channel whose read
completes later fails check 2.

Watchdog
~~~~~~~~

With ``WDOG_LIMIT`` nonzero, each burst counts the cycles from the cycle after
its ``armed`` until it finishes. A burst whose count reaches
``WDOG_LIMIT`` ends with status 4, stopped as for an abort if it is running.
The count of a burst in write-out keeps running, so a bus that holds back a
response also ends the burst with status 4, and its report still waits for
the response.

Halt
~~~~

An error response on a report write cannot be reported in the ring, and
neither can a report that fails its parity check when it leaves the report
queue (the latter is not written). Either halts the block with cause 1
(``FATAL_ADDR`` is the report's address). In the cycle after the cause,
``STATUS.halted`` and ``IRQ_STATUS[1]`` are set and ``FATAL_INFO`` takes the
cause and the current ``DESC_HEAD``. The block then stops fetching, stops
every running burst and every pending burst whose ``arm[c]`` is high (Arming),
drops every fetched descriptor, slot and queued report,
and waits for its outstanding reads and writes, with ``STATUS.busy`` set.
A descriptor read decided before the halt and still waiting for the bus
goes out once the bus takes it, and its data is dropped.
When drained it sets ``FATAL_INFO[16:8]`` to ``RPT_TAIL`` and is no longer
busy. No report is written after the halt. A burst without a report written
before the halt gets none, and its LLR bytes may be partly written, so
firmware runs it again. A ``RING_SIZE`` write restarts the block. Channels
stay enabled through a halt, and the time base keeps counting.

Recovery
~~~~~~~~

After any error or abort, the next burst of the channel runs exactly as it
would after a reset of the channel by ``CH_ENABLE``, except that the channel's
sample index keeps counting. A burst never consumes RAM contents written for
an earlier burst.

Parity and error injection
--------------------------

Each parity-protected store belongs to a group. ``ERR_INJECT`` selects one.

=====  ===========  ===========================================================
group  name         store
=====  ===========  ===========================================================
1      MF           matched-filter delay lines
2      SBUF         sample buffers
3      SSTORE       symbol stores
4      OUT          demapper output buffer
5      DMA_RD       DMA descriptor read buffer
6      RPT          report queue
=====  ===========  ===========================================================

A nonzero write arms a one-shot inversion: ``inject_arm`` is high towards the
unit that owns the group. The next write into any store of that group stores
inverted parity, the unit pulses ``inject_taken``, and ``ERR_INJECT`` reads 0
from the cycle after. Writing 0 disarms. A write to ``ERR_INJECT`` in the
cycle of ``inject_taken`` is kept, and arms for a later write. What a bad
word does in each store is given in that store's section. A bad word in the
DMA descriptor read buffer ends the descriptor's burst with status 2 and
detail 3. A bad word in the report queue halts the block.

The DMA passes LLR beats from the demapper's output buffer to the W channel
and takes a beat that the demapper marked bad (``err``) as failed. A failed
beat never reaches memory. An AXI4 burst cannot be cut short, so that beat and
every later beat of the same request go out with ``WSTRB`` zero, including the
beats of bursts issued afterwards, and the request ends as it would have
without the error. Its response is returned with the parity flag, which ends
the burst with status 2 and detail 2, and the request adds nothing to
``llr_bytes``. If the same request also receives an error response, the bus
error is reported, by the ranking under Accesses that meet.

Accesses that meet
------------------

* A ``DESC_TAIL`` write in the same cycle as a fetch decision is seen by the
  fetch logic in the next cycle. No doorbell is lost. The read decided in
  that cycle counts among the reads that the write must not withdraw, so a
  write of the current ``DESC_HEAD`` value whose access ends at the edge of a
  decision gets ``o_pslverr``, as it does from then until ``DESC_HEAD`` has
  passed the slot.
* An ``RPT_HEAD`` write in the cycle in which ``RPT_TAIL`` advances is
  applied. ``IRQ_STATUS[0]`` and the ring-space check use both new values from
  the next cycle on.
* An ``ABORT`` write in the cycle in which the named burst finishes is a hit
  that changes nothing, and the burst reports its own outcome. From the next
  cycle on it is an abort miss. An ``ABORT`` write
  and an error of the same burst in one cycle give the error.
* Several causes of one burst in one cycle are ranked: bus error, parity
  error, overrun, watchdog, abort, no UW.
* An ``ABORT`` write or a fall of ``CH_ENABLE`` in the cycle of ``armed[c]``
  for the burst finds it running. ``stop[c]`` follows in the next cycle and
  the burst is reported with detail 2 after its drain.
* An ``ABORT`` write in the cycle before ``armed[c]`` for the burst finds it
  pending, with ``arm[c]`` still high. The burst is reported with detail 1.
  ``stop[c]`` in the cycle after the write (the cycle of ``armed[c]``) ends
  it in the tracker, so it never forms an LLR write request, and its report
  is queued only after that stop. A fall of ``CH_ENABLE`` lowers ``arm[c]``
  in its own cycle, so it cannot precede ``armed[c]`` by one cycle.
* An ``ABORT`` write or a fall of ``CH_ENABLE`` in the cycle of ``late[c]``
  for the pending burst is a hit. The burst is reported as aborted (status 5,
  detail 1), not as late.
* A ``CH_ENABLE`` write is seen by the checks from the next cycle on. A
  write that disables the channel in the cycle of the last beat of a
  descriptor's read makes check 2 fail (status 3, detail 2). A descriptor
  checked in the cycle of such a write, the cycle after its last beat, passes
  check 2 and is then aborted (status 5, detail 0) before dispatch.
* An ``ABORT`` write in the cycle of the last beat of the named descriptor's
  read aborts a descriptor still being read. It reports status 5, also when it
  then fails its checks or its last beat carries an error.
* An ``ABORT`` write in the cycle after that beat meets the check. The
  descriptor reports status 3 if it fails its checks and status 5 otherwise.
  A descriptor whose last beat carried an error response or a parity error
  reports its own status 1 or 2, and the write is not an abort miss.
* An ``ABORT`` write that names a descriptor that failed its checks or its
  read is a miss, even while that descriptor's report waits for the report
  queue.
* The report of a failed or aborted descriptor and the dispatch of the
  converted descriptor ahead of it can fall in one cycle, and neither delays
  the other.
* An ``IRQ_STATUS`` clear in the cycle of a hardware event on the same bit
  leaves the bit set.
* A counter clear in the cycle of a count leaves the counter at 1.
* A ``TIME_LO`` or ``TIME_HI`` write in a cycle with ``i_smp_valid`` high wins
  and the sample is not counted.
* ``ERR_INJECT`` written in the cycle of ``inject_taken`` keeps the written
  value.
* A ring or channel register written at a time the register table forbids is
  refused as stated there.

