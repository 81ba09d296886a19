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

Ports
-----

APB
---

Registers
---------

Descriptor
----------

Report
------

Time base and sample index
--------------------------

The time base counts the valid samples at the sample port (Registers). The
time of a sample is the counter value before it is counted. A channel takes
every valid sample in or after the first cycle in which its ``ch_enable`` bit
is high, until the bit falls. ``E_c``, the time of the channel's first sample,
is therefore the time base value in the cycle in which the bit rises, whether
or not that cycle carries a sample. The channel's input samples are numbered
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

Timing recovery
---------------

Carrier recovery
----------------

LLRs and output
---------------

Burst flow and report order
---------------------------

Errors, abort and watchdog
--------------------------

Parity and error injection
--------------------------

Accesses that meet
------------------
