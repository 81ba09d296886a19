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

Front end
---------

Matched filter
--------------

Sample buffer
-------------

Acquisition
-----------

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
* the channel has no burst in the tracker, and no symbol of a stopped burst is
  still in flight;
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

Symbol ``k`` is read with two requests on ``trk_rd``, the words that hold
samples ``m - 2`` and ``m + 2`` (``idx = (m - 2) & ~3`` and that plus 4), in
this order. It starts only when ``wr_idx[c] - (m + 2) >= 1``. After the
symbol's loop update ``hold_idx[c]`` is ``m - 2`` of the next position, so
every sample that the next symbol needs stays held. ``hold_valid[c]`` is high
from ``armed[c]`` until the burst leaves the tracker.

Rate and credit
~~~~~~~~~~~~~~~

The tracker computes at most one interpolant a cycle over all channels, so at
most one symbol starts every two cycles and ``trk_rd`` carries at most one
request a cycle. A channel has at most one symbol in flight and its next
symbol starts only after the previous one's loop update, at least 8 cycles
after it. With the buffer's read latency of 3 cycles and no stall, the
symbols of one channel start 12 cycles apart, against 16 cycles a symbol in
real time at R = 4. Channels that can start are served in round-robin order.

A symbol of channel ``c`` starts only in a cycle in which ``car_space[c]`` is
high. It appears on ``trk_valid`` later, and the channel's next symbol starts
at least 4 cycles after that, so ``car_space[c]`` may count the symbols that
it has received up to 3 cycles late.

Stop
~~~~

``stop[c]`` ends channel ``c``'s active burst. From the next cycle no symbol
of the burst appears on ``trk_valid``, ``acq_req[c]`` and ``hold_valid[c]``
are low and a later ``acq_done`` for the burst is ignored. A symbol in flight
still makes its reads, and is dropped without a loop update. ``trk_rate[c]`` stays 0. A channel without
an active burst ignores ``stop[c]``, and the pending slot is kept.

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
