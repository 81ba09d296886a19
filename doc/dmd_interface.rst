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
512-word RAM per channel (``GRP_SSTORE``). An armed injection is taken by the
next store write.

``stop[ch]`` ends the channel's burst at once. Stored symbols of the channel,
symbols already read for derotation but not yet sent, and a symbol arriving in
the same cycle are dropped, and the fit state is cleared. No ``car_sym`` of the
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
one request are all sent before those of the next. Beats can be offered before
their request has been accepted, so the DMA takes them in request order. Requests of one channel are
offered in address order. Requests of different channels are offered in the
order in which their last words were completed, and the model treats that
order as free.

The output buffer holds 32 words per channel (``GRP_OUT``), two requests of 16
beats. A word stays in it until its beat has been read. ``demap_space`` is low
while any channel holds more than 30 words, so a stalled channel holds back
all channels. An armed injection is taken by the next word written.

``stop[ch]`` discards the channel's partial word and every completed word that
no offered request covers. Requests already offered are sent in full with their
beats, so writes already requested drain and nothing new is requested.

Burst flow and report order
---------------------------

Errors, abort and watchdog
--------------------------

Parity and error injection
--------------------------

Accesses that meet
------------------
