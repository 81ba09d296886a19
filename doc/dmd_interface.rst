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

Candidate ``k`` of the window is detected when ``metric(k) >= thr(k)``.
``THRESHOLD`` is bits [15:0] of the threshold register (``i_threshold``),
an unsigned number with 8 fraction bits that stands for ``32 * rho``. Bits
[31:16] of the register are not used. Here
``rho = metric / (32 * power)`` is the normalized correlation, between 0 and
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

============  ==============================  =================================
mode          start                           iteration i, direction
============  ==============================  =================================
vectoring     ``(x, y, z) = (vx, vy, 0)``,    ``y >= 0``: ``x + dx``, ``y - dy``,
              or ``(-vx, -vy, 2^19)`` when     ``z + ATAN[i]``; otherwise
              ``vx < 0``                      ``x - dx``, ``y + dy``,
                                              ``z - ATAN[i]``
rotation      ``(x, y, z) = (vx, 0, za)``,    ``z >= 0``: ``x - dx``, ``y + dy``,
              or ``(-vx, 0, za - 2^19)`` when ``z - ATAN[i]``; otherwise
              ``za >= 2^18`` or               ``x + dx``, ``y - dy``,
              ``za < -2^18``                  ``z + ATAN[i]``
============  ==============================  =================================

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
