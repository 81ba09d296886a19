Wapakoneta-FEC interface specification
======================================

The engine decodes and encodes blocks of a tail-biting turbo code with ARP
interleaving and of a 256-state tail-biting convolutional code. Firmware places
32-byte descriptors in a ring in system memory and writes a doorbell register.
The engine fetches the descriptors over its AXI4 master, reads the input, runs
the job, writes the result and then a 16-byte completion record to a second
ring, and raises a level interrupt. Every descriptor that the engine fetches
ends in exactly one completion record, and completion records are written in
ring order.

This document states everything that can be seen at the ports and registers.
A value or rule that verification needs is given here once.

Clock and reset
---------------

The engine has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. APB, AXI and the datapath run on this clock, so there is no clock
domain crossing. The engine has a single reset domain.

While ``i_rst_n`` is low:

* ``o_pready`` and ``o_pslverr`` are low and ``o_prdata`` is zero, so no APB
  transfer completes.
* Every AXI valid (``o_arvalid``, ``o_awvalid``, ``o_wvalid``) and every ready
  (``o_rready``, ``o_bready``) is low.
* ``o_irq`` is low.

Every register takes its reset value at the first rising edge of ``i_clk`` with
``i_rst_n`` low. ``o_pready`` rises in the cycle after the first edge with
``i_rst_n`` high. An APB access whose setup phase ends at that first edge
completes with one wait state. Memory contents inside the engine are not reset
and a job never consumes an entry that it has not written itself.

AXI4 gives a master no way to abandon a burst. ``i_rst_n`` must therefore be
asserted together with the reset of the interconnect and of every slave that
the engine can have bursts outstanding with. A reset of the engine alone while
bursts are outstanding leaves the interconnect with orphaned transfers, and the
outcome is undefined.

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
``o_irq``          out    1      interrupt, level, active high
=================  =====  =====  ==============================================

APB
---

The slave is APB4 with zero wait states after reset. Every access is a 32-bit
word access. ``o_pslverr`` is asserted, and a write has no effect, for:

* an address that is not in the register map,
* a write to a read-only register,
* a write with ``i_pstrb`` other than ``4'b1111``,
* a write of an illegal value or at an illegal time, where the register table
  says so.

Reads never fail inside the map. Reads of write-only bits return zero.
Reads of unassigned bits return zero, and writes to them are ignored.

Registers
---------

Pointers are free running with one wrap bit above the ring index. With a ring
of ``2**L`` entries a pointer has ``L + 1`` bits and the bits above it read as
zero. The ring index of a pointer is its low ``L`` bits. Two pointers are equal
when all ``L + 1`` bits are equal. The distance from pointer ``a`` to pointer
``b`` is ``(b - a) mod 2**(L+1)``.

========  ==============  ======  ===========  ================================
offset    name            access  reset        fields
========  ==============  ======  ===========  ================================
0x000     ``ID``          RO      0x5746_0100  [31:16] block code, [15:0]
                                               version
0x004     ``STATUS``      RO      0x0000_0000  [0] enabled, [1] busy, [2]
                                               halted, [16:8] jobs in flight
0x008     ``CTRL``        RW      0            [0] enable
0x010     ``DESC_BASE``   RW      0            [31:5] descriptor ring base,
                                               [4:0] read as zero
0x014     ``CPL_BASE``    RW      0            [31:4] completion ring base,
                                               [3:0] read as zero
0x018     ``RING_SIZE``   RW      8            [3:0] L, ring of ``2**L``
                                               entries, 1 to 8
0x020     ``DESC_TAIL``   RW      0            [8:0] producer pointer
                                               (doorbell)
0x024     ``DESC_HEAD``   RO      0            [8:0] fetch pointer
0x028     ``CPL_HEAD``    RW      0            [8:0] consumer pointer
0x02C     ``CPL_TAIL``    RO      0            [8:0] completion pointer
0x030     ``IRQ_STATUS``  RO/W1C  0            [0] completion pending (RO),
                                               [1] fatal (W1C), [2] abort
                                               miss (W1C)
0x034     ``IRQ_ENABLE``  RW      0            [2:0] enables for
                                               ``IRQ_STATUS``
0x038     ``WDOG_LIMIT``  RW      0            [31:0] watchdog limit in
                                               cycles, 0 disables
0x03C     ``ABORT``       WO      0            [7:0] ring index to abort
0x040     ``ERR_INJECT``  RW      0            [3:0] RAM group for a one-shot
                                               parity inversion
0x044     ``FATAL_INFO``  RO      0            [3:0] cause, [16:8] pointer
                                               of the first job without a
                                               completion
0x048     ``FATAL_ADDR``  RO      0            address of the failed
                                               completion write
========  ==============  ======  ===========  ================================

``STATUS.busy`` is set while any descriptor fetch is outstanding, any job is in
flight, a completion write is outstanding or a flush is draining. Jobs in flight
is the distance from ``CPL_TAIL`` to ``DESC_HEAD``.

``DESC_BASE``, ``CPL_BASE`` and ``RING_SIZE`` can be written only while
``CTRL.enable`` is 0 and ``STATUS.busy`` is 0. A write at another time, or a
``RING_SIZE`` value outside 1 to 8, gets ``o_pslverr`` and has no effect. A
successful write of ``RING_SIZE`` also sets ``DESC_HEAD``, ``DESC_TAIL``,
``CPL_HEAD`` and ``CPL_TAIL`` to zero and clears the halted state. A halted
engine whose flush has drained is not busy, so ``RING_SIZE`` restarts it
without a reset.

``DESC_TAIL`` is written as the doorbell. A write whose distance from
``DESC_HEAD`` to the new value exceeds the ring size gets ``o_pslverr`` and has
no effect. ``CPL_HEAD`` is written by firmware after it has consumed completion
records. A write whose distance from the new value to ``CPL_TAIL`` exceeds the
ring size gets ``o_pslverr`` and has no effect.

Clearing ``CTRL.enable`` stops descriptor fetching. Descriptors already fetched
run to completion.

``IRQ_STATUS[0]`` is the level ``CPL_TAIL != CPL_HEAD``. Writing 1 to it has no
effect. Bits 1 and 2 are events, set by hardware and cleared by writing 1. A
hardware set and a firmware clear of the same bit in one cycle leave the bit
set. ``o_irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``, registered, so it follows a
change of either register one cycle later.

A write to ``ABORT`` names the job with that ring index. The outcome is given
under Errors, abort and watchdog.

``ERR_INJECT`` arms a one-shot parity inversion. A nonzero write selects a RAM
group (table below). The next write access that the engine makes to any RAM of
that group stores inverted parity for every unit it writes, and the register
reads 0 from the second cycle after that access on (from the next cycle for
group 5). A job that later reads such a unit ends with a
parity error. Writing 0 disarms it. For group 8 the access is the next beat
pushed into either read buffer, and for group 9 the next beat pushed into the
output or HARQ write buffer. When both write buffers push in the same cycle,
the output buffer takes the injection and the HARQ word is written with good
parity. For group 10 the access is the next beat pushed into the completion
buffer, so that record is not written and the engine halts (see Drain limit
and halt).

======  ==================================
group   RAMs
======  ==================================
1       LLR systematic, both halves
2       LLR parity 1, both halves
3       LLR parity 2, both halves
4       extrinsic
5       boundary metrics and MAP window stores
6       hard decisions
7       Viterbi survivors
8       DMA load and HARQ read buffers
9       DMA output and HARQ write buffers
10      DMA completion buffer
======  ==================================

Accesses that meet
~~~~~~~~~~~~~~~~~~

* A ``DESC_TAIL`` write in the same cycle as a fetch decision is seen by the
  fetch logic in the next cycle. No doorbell is lost.
* Firmware never moves ``DESC_TAIL`` backward. A write of the current
  ``DESC_HEAD`` value while a fetch has been decided but ``DESC_HEAD`` has not
  yet advanced gets ``o_pslverr``, because it would withdraw a descriptor that
  is already being read.
* A ``CPL_HEAD`` write in the cycle in which ``CPL_TAIL`` advances is applied.
  ``IRQ_STATUS[0]`` and the ring-space check use both new values from the next
  cycle on.
* An ``ABORT`` write in the cycle in which the named job's completion record is
  formed is an abort miss. The job completes with its own outcome.
* An ``IRQ_STATUS`` clear in the cycle of a hardware event on the same bit
  leaves the bit set.
* A ring register written while enabled or busy is refused as stated above.
* ``ERR_INJECT`` written in the cycle of a write to the armed group takes
  effect on a later write only.

Descriptor
----------

A descriptor is 32 bytes, eight little-endian 32-bit words, at
``DESC_BASE + 32 * index``. It is read with one 4-beat burst.

====  =======  ================  ==============================================
word  bits     field             meaning
====  =======  ================  ==============================================
0     [2:0]    opcode            0 TC_DEC, 1 CC_DEC, 2 TC_ENC, 3 CC_ENC, 4 to 7
                                 reserved
0     [3]      harq_en           HARQ soft combining (TC_DEC only)
0     [7:4]    max_iter          TC_DEC: full iterations, 1 to 15. CC_DEC:
                                 passes, 1 to 4
0     [31:8]   crc_poly          CRC polynomial without its ``x**L`` term,
                                 coefficient of ``x**i`` in bit ``8 + i``
1     [12:0]   k                 information bits
1     [28:13]  e                 received LLRs (decoders) or output bits
                                 (encoders), at least 1
1     [30:29]  crc_len           0 none, 1 16 bits, 2 24 bits
1     [31]     stop_on_crc       early stop after two passing half-iterations
2     [14:0]   rv_start          circular-buffer offset, below Ncb
2     [15]     cc_rate           0 rate 1/2, 1 rate 1/3 (convolutional jobs)
2     [28:16]  P0                interleaver step (turbo jobs)
2     [29]     harq_first        first attempt, store without combining
3     [12:0]   Q0                turbo jobs
3     [28:16]  Q1                turbo jobs
3     [8:0]    g0                convolutional jobs
3     [17:9]   g1                convolutional jobs
3     [26:18]  g2                convolutional jobs, rate 1/3
4     [12:0]   Q2                turbo jobs
4     [28:16]  Q3                turbo jobs
5     [31:0]   source            LLR bytes, or information bits for encoders
6     [31:0]   output            decoded or encoded bits
7     [31:0]   harq              HARQ buffer
====  =======  ================  ==============================================

Bits that the table does not assign to the job's opcode are reserved and must
be zero (admission check 2). Word 4 of a convolutional job and word 7 of a job
without ``harq_en`` are not checked.

Completion record
-----------------

A completion record is 16 bytes, four little-endian words, written with one
2-beat burst at ``CPL_BASE + 16 * (CPL_TAIL mod size)``.

====  =======  ===============  ===============================================
word  bits     field            meaning
====  =======  ===============  ===============================================
0     [7:0]    index            ring index of the descriptor
0     [10:8]   opcode           opcode field of the descriptor
0     [15:12]  err_code         0 none, 1 bus error, 2 parity error, 3 illegal
                                parameters, 4 watchdog timeout, 5 abort
0     [16]     crc_checked      a CRC was evaluated on the returned decisions
0     [17]     crc_ok           that CRC passed
0     [18]     tb_ok            Viterbi: the traced survivor bites
0     [20:19]  harq_written     0 not written, 1 partly, 2 fully
0     [25:21]  iters_used       half-iterations (TC_DEC) or passes (CC_DEC)
0     [31]     phase            1 on the first pass around the ring
1     [7:0]    err_detail       see Errors
2     [31:0]   cycles           cycles from admission to the record, saturating
3     [31:0]   reserved         zero
====  =======  ===============  ===============================================

All other bits are zero. ``phase`` is the inverse of the wrap bit of the
``CPL_TAIL`` value at which the record is written, so it is 1 on the first pass
after ``RING_SIZE`` is written and toggles on each wrap. Firmware clears the
completion ring before it initializes the rings. ``cycles`` is informative. Its
exact value depends on bus timing and is not part of bit-exact checking.

A job that ends with an error has ``crc_checked``, ``crc_ok``, ``tb_ok`` and
``iters_used`` zero. ``harq_written`` still reports how far the HARQ
write-back went (HARQ below). The output buffer of a job that ends with an
error may be partly written, with any values.

Job flow
--------

Jobs pass through the steps below in ring order. Each step holds one job.

1. Fetch. While ``CTRL.enable`` is 1, the engine is not halted,
   ``DESC_HEAD != DESC_TAIL``, fewer than four fetched descriptors wait for
   admission and the number of jobs in flight is below the ring size, the
   engine reads the descriptor at ``DESC_HEAD`` and advances ``DESC_HEAD`` when
   it queues the read for the bus, at or before ``ARVALID``. The last condition keeps every job in flight at a
   distinct ring index.
2. Admission. The oldest fetched descriptor is checked. A rejected job skips
   the remaining steps and makes no RAM access and no bus transfer.
3. Load, into a free half of the input buffer. A Load waits while a
   Write-back that goes through the rate matcher runs.
4. Execute, on that half.
5. Write-back of the result to the output address, and of the HARQ buffer. A
   Write-back that goes through the rate matcher (TC_ENC, CC_ENC, and TC_DEC
   with ``harq_en``) reads its half through the load path, so it starts only
   while no job loads. An encoder job therefore completes only after the next
   job's load has ended.
6. Completion. The record is written once every data write of the job has
   received its response, every older job's record has been written and the
   completion ring has space (distance from ``CPL_HEAD`` to ``CPL_TAIL`` below
   the ring size). ``CPL_TAIL`` advances when the record's write response
   arrives with OKAY, at the second clock edge after the edge at which the
   write response is accepted.

Firmware can write a descriptor slot again only after the completion record
of the job that used it has been written. The input buffer has two halves, so
one job can load while the previous one executes. A job waiting for ring space holds the completion step and the jobs
behind it wait.

Admission checks
~~~~~~~~~~~~~~~~

Every check is evaluated. The job is rejected with ``err_code`` 3 and
``err_detail`` set to the lowest failing check number.

===  ==========================================================================
no.  rejected when
===  ==========================================================================
1    opcode is 4 to 7
2    a reserved bit is set
3    k is outside 40 to 6,144 (turbo) or 40 to 512 (convolutional)
4    e is zero
5    rv_start is not below Ncb
6    max_iter is outside 1 to 15 (TC_DEC) or 1 to 4 (CC_DEC)
7    crc_len is 3, or stop_on_crc is set with crc_len 0, or crc_len is 1 and
     crc_poly[23:16] is nonzero
8    source, output or (with harq_en) harq address is not 8-byte aligned
9    harq_first is set without harq_en
10   P0 is even or not below Kn
11   P0 and Kn have a common factor
12   Q0, Q1, Q2 or Q3 is not below Kn
13   the four values ``(P0 * i + Qi) mod 4`` for i = 0 to 3 are not distinct
14   g0 or g1 is zero, g2 is zero at rate 1/3, or g2 is nonzero at rate 1/2
===  ==========================================================================

Checks 10 to 13 apply to turbo jobs and check 14 to convolutional jobs. Check 7
applies to TC_DEC. For the other opcodes the CRC fields are reserved. Check 9
and ``harq_en`` apply to TC_DEC. For the other opcodes both bits are reserved.

AXI master
----------

=================  ============================================================
signal             value
=================  ============================================================
``AxID``           0
``AxSIZE``         3 (8 bytes)
``AxBURST``        INCR
``AxLEN``          0 to 15
``AxLOCK``         0
``AxCACHE``        ``4'b0010``
``AxPROT``         ``3'b010``
=================  ============================================================

Every address is 8-byte aligned. A transfer of ``n`` bytes from address ``a``
is split at every 128-byte boundary, so no burst crosses a 4 KB boundary and the
first burst can be shorter than 16 beats. It moves ``ceil(n / 8)`` beats. The
last beat of a write carries strobes for the ``n mod 8`` low bytes (all 8 when
``n`` is a multiple of 8), every other beat all 8. Descriptor reads are one
4-beat burst and completion writes one 2-beat burst with all strobes.

``o_rready`` and ``o_bready`` rise in the cycle after the first edge with
``i_rst_n`` high and then stay high until the next reset. A
read burst is issued only when its beats can be accepted, and a write address
only when every beat of its burst is ready to send, so the engine never stalls
the R, W or B channels. At most four read bursts and two write bursts are
outstanding. Write data is sent in address order. A response other than OKAY or
EXOKAY on any beat of a job's read, or on a job's write, ends the job with a
bus error. Read data from such a burst is not used.

A write request is one transfer of a job: its output, its HARQ write-back or
its completion record. No burst of a write request is issued after an error
response to one of its bursts. The bursts issued before the response complete,
and because at most two write bursts are outstanding, that is at most one
burst besides the failing one. The request then ends, and the job's record
follows as for any stopped job.

The completion record of a job is written only after the write responses of
all the job's output and HARQ writes have arrived, so a record that software
reads describes data that is already in memory.

Rate matching
-------------

Sizes
~~~~~

A turbo block of K information bits is coded at the native size Kn, the
smallest multiple of 16 not below K that is not a multiple of 7. F = Kn - K
filler bits lead the block. Kn is at most 6,144, F is below 32 and below
Kn / 4. The segment length is M = Kn / 4. The circular buffer holds
Ncb = 3 * Kn - F values.

A convolutional block of K bits at rate 1/R (R is 2 or 3) has Ncb = R * K.

Circular buffer
~~~~~~~~~~~~~~~

For a turbo block, circular-buffer position c holds:

* for c below Kn - F, the systematic value of bit F + c;
* otherwise, with d = c - (Kn - F), parity 1 of bit d / 2 when d is even and
  parity 2 of bit (d - 1) / 2 when d is odd.

Parity indices run over all Kn bits, filler bits included. For a convolutional
block, position c = R * t + j holds output j of bit t.

De-matching
~~~~~~~~~~~

The source buffer holds E bytes. Byte e holds the LLR ``v(e)`` in bits [5:0]
as a 6-bit two's complement value. Bits [7:6] are ignored and -32 is read as
-31. A positive LLR means a zero bit. LLR e belongs to position
``(rv_start + e) mod Ncb``.

Each position starts at ``h(c)`` (zero unless HARQ combining is on) and every
LLR that belongs to it is added in order of increasing e, saturating the sum to
[-31, 31] after every addition. A position that receives no LLR keeps ``h(c)``.
Filler bits get a systematic value of +31.

HARQ
~~~~

With ``harq_en`` and without ``harq_first``, ``h(c)`` is byte c of the HARQ
buffer, read in the same way as an LLR, for c from 0 to Ncb - 1. With
``harq_first``, ``h(c)`` is 0 and the buffer is not read. A TC_DEC job with
``harq_en`` that has met no error writes its Ncb combined values back to the
HARQ buffer during write-back, as bytes sign-extended from 6 bits, in
circular-buffer order. A job that ends with an error before its write-back
leaves the buffer untouched and reports ``harq_written`` 0. A job stopped
during its write-back reports 1 once its first HARQ write burst has been
issued, whatever responses its bursts receive, because an error response does
not say whether the memory kept the data. A job stopped before that burst is
issued reports 0. A job whose HARQ write-back has received every response with
OKAY before it stops reports 2.

After a write-back that reports ``harq_written`` 1, every byte of the HARQ
buffer may hold its old or its new value, and the engine does not say which.
The engine combines with whatever the buffer holds, so firmware must restart
such a block with ``harq_first`` or rewrite its buffer before the next
attempt.

A job does not read its HARQ buffer until every older job with ``harq_en`` has
finished its HARQ write-back, with all its responses, or has stopped. Two
attempts of one block queued back to back therefore combine in order.

Interleaver
-----------

The interleaver of a turbo block maps index j of the second constituent to
``pi(j) = (P0 * j + Q(j mod 4)) mod Kn`` for j from 0 to Kn - 1. Admission
checks 10 to 13 make pi a permutation. Position p of a block lives in segment
``p div M`` at address ``p mod M``. Because M is a multiple of 4 and P0 is odd,
the four indices ``s * M + t`` (s = 0 to 3) at one step t fall at one address
``(P0 * t + Q(t mod 4)) mod M`` of four distinct segments, so the four MAP
processors never meet on one memory bank.

Turbo decoding
--------------

Constituent code
~~~~~~~~~~~~~~~~

Both constituents are the eight-state recursive code with feedback
``1 + D**2 + D**3`` and parity ``1 + D + D**3``. The state is
``S = 4 * r1 + 2 * r2 + r3``, where r1 is the most recent register bit. For
input bit u:

* ``a = u xor r2 xor r3``
* parity ``p = a xor r1 xor r3``
* next state ``S' = 4 * a + 2 * r1 + r2``

Inputs
~~~~~~

``ys(k)``, ``y1(k)`` and ``y2(k)`` are the de-matched systematic, parity 1 and
parity 2 values of bit k (6 bits, [-31, 31]). ``ext(k)`` holds the extrinsic
value of bit k (7 bits, [-63, 63]).

The decoder runs half-iterations h = 1, 2, ... Odd h runs decoder 1 and even h
decoder 2. Step i of a half-iteration has:

* decoder 1: bit ``k = i``, ``Ls = ys(k)``, ``Lp = y1(i)``,
  ``La = ext(k)``;
* decoder 2: bit ``k = pi(i)``, ``Ls = ys(k)``, ``Lp = y2(i)``,
  ``La = ext(k)``.

``La`` is 0 in half-iteration 1. Each step's outputs go to bit k: the new
``ext(k)`` and the hard decision of bit k.

Branch metrics
~~~~~~~~~~~~~~

With ``Lsa = Ls + La``, the branch from state S with input u and parity p has
``g(u, p) = (u == 0 ? Lsa : 0) + (p == 0 ? Lp : 0)``. Metrics are maximized.

Segments and windows
~~~~~~~~~~~~~~~~~~~~

The Kn steps form four segments of M steps, step ``i = s * M + t`` being step t
of segment s. Each segment is cut into windows of 32 steps, window w covering
steps t from ``32 * w`` to ``min(32 * w + 32, M) - 1``. There are
``Nw = ceil(M / 32)`` windows and the last can be shorter.

Forward metrics ``A_t(S)`` run through a segment:
``A_{t+1}(S') = max over (S, u) leading to S' of A_t(S) + g(u, p)``.

Backward metrics run through each window from its end:
``B_t(S) = max over u of B_{t+1}(S'(S, u)) + g(u, p)``.

Initial values
~~~~~~~~~~~~~~

Each decoder keeps its own initial values, written by its previous
half-iteration. In the first half-iteration of each decoder (h = 1 and 2)
every initial vector is zero. Otherwise, for segment s:

* ``A_0`` of segment s is ``A_M`` of segment ``(s - 1) mod 4`` from that
  decoder's previous half-iteration;
* ``B`` at the end of window w below ``Nw - 1`` is ``B_{32(w+1)}`` of the same
  segment from that decoder's previous half-iteration;
* ``B_M`` of segment s (the end of its last window) is ``B_0`` of segment
  ``(s + 1) mod 4`` from that decoder's previous half-iteration.

Every initial vector comes from the previous half-iteration of the same
decoder, never from the running one, whatever M is. Metrics therefore travel
around the circle.

Modulo arithmetic
~~~~~~~~~~~~~~~~~

State metrics are 10-bit values modulo 1024. A candidate ``A_t(S) + g`` is
formed modulo 1024 and two candidates x and y compare as x >= y when
``(x - y) mod 1024`` is below 512. The spread of a metric vector never exceeds
``3 * 125 = 375`` because every state is reachable from every other in three
steps and the branch metrics of one step span at most ``|Lsa| + |Lp| <= 125``.
Two candidates therefore differ by at most 500, inside the modulo range. The
result equals the same recursion in unbounded integers reduced modulo 1024, so
a model can use either.

Extrinsic values
~~~~~~~~~~~~~~~~

For each step, with ``A = A_t`` and ``B = B_{t+1}`` and, for every branch
(S, u) with parity p and next state S':

* ``A'(S) = A(S) - A(0)`` and ``B'(S') = B(S') - B(0)``, each taken as a signed
  10-bit difference;
* ``m(S, u) = A'(S) + B'(S') + (p == 0 ? Lp : 0)``, in 12-bit signed
  arithmetic;
* ``M0`` and ``M1`` are the largest ``m`` over the branches with u = 0 and
  u = 1;
* ``Le = M0 - M1`` (12 bits) and ``Lapp = Lsa + Le`` (12 bits).

The hard decision is 1 when ``Lapp < 0`` and 0 otherwise. The new extrinsic
value is ``floor(3 * Le / 4)`` saturated to [-63, 63]. For a filler bit (k
below F) the extrinsic value is +63 and the hard decision 0.

Stopping
~~~~~~~~

Half-iteration h returns hard decisions ``HD_h``. ``CRC_h`` is the CRC of bits
F to Kn - 1 of ``HD_h``.

* With ``stop_on_crc``, decoding stops after the first h at least 2 for which
  ``CRC_{h-1}`` and ``CRC_h`` both pass. The job returns ``HD_h``, with
  ``iters_used = h``, ``crc_checked = 1`` and ``crc_ok = 1``.
* Otherwise decoding runs ``2 * max_iter`` half-iterations and returns the last
  decisions, with ``iters_used = 2 * max_iter`` and, when crc_len is not 0,
  ``crc_checked = 1`` and ``crc_ok`` set when the last CRC passes.

With crc_len 0, ``crc_checked`` and ``crc_ok`` are 0.

CRC
~~~

The CRC of L bits (16 or 24) uses ``g(x) = x**L + sum of crc_poly[i] x**i``
for i below L. A register of L bits starts at all ones. For each bit b, in
order of increasing bit index (the first information bit goes first):
``f = reg[L-1] xor b``, ``reg = (reg << 1) mod 2**L``, and reg is XORed with
the low L bits of crc_poly when f is 1. The CRC passes when the register is 0
after the last bit. An all-zero block fails, because of the all-ones start.

Output
~~~~~~

Bit F + i of the returned decisions is bit ``i mod 8`` of byte ``i div 8`` at
the output address, for i from 0 to K - 1. ``ceil(K / 8)`` bytes are written
and the unused high bits of the last byte are 0.

Convolutional decoding
----------------------

Code
~~~~

The code has constraint length 9 and 256 states. The state before bit t is
``S_t = {u(t-1), ..., u(t-8)}`` with ``u(t-1)`` in bit 7. Output j of bit t is
the parity of ``gj & {u(t), S_t}``, the 9-bit vector having ``u(t)`` in bit 8.
The next state is ``{u(t), S_t[7:1]}``. The encoder starts in
``{u(K-1), ..., u(K-8)}``, so it ends in its start state.

Branch and path metrics
~~~~~~~~~~~~~~~~~~~~~~~

Step t reads the R values ``L_j = x(R * t + j)``. A branch with outputs
``c_j`` has metric ``sum over j of (c_j == 0 ? L_j : 0)``. Path metrics are
11-bit values modulo 2048 and compare as in turbo decoding with the threshold
1024. The spread stays below ``8 * 93 = 744``, because every state is reachable
from every other in eight steps, and two candidates differ by at most 837.

State ``S'`` has the predecessors ``S0 = {S'[6:0], 0}`` and
``S1 = {S'[6:0], 1}``, both with input ``u = S'[7]``. The survivor is S0 when
its candidate is at least that of S1, otherwise S1. Each state also carries the
start state of its survivor.

Passes
~~~~~~

Pass 1 starts with every path metric 0. Every later pass starts from the
previous pass's final metrics. At the start of each pass, the start state of
each state is that state itself. A pass runs steps t = 0 to K - 1.

After a pass, the best state is the one with the largest final metric, the
lowest index on a tie. Its survivor bites when its start state equals it.

* If it bites, decoding stops and traces back from it with ``tb_ok = 1``.
* Otherwise, if this was pass ``max_iter``, the best biting state is the one
  with the largest metric among states whose start state equals themselves
  (lowest index on a tie). Decoding traces back from it with ``tb_ok = 1``, or
  from the best state with ``tb_ok = 0`` when no state bites.
* Otherwise the next pass runs.

``iters_used`` is the number of passes run.

Traceback from state ``S_K`` in the last pass gives ``u(t) = S_{t+1}[7]`` and
``S_t = {S_{t+1}[6:0], survivor bit}``, for t from K - 1 down to 0. The output
is packed as for turbo decoding, ``ceil(K / 8)`` bytes.

Encoding
--------

Information bit i of an encoder job is bit ``i mod 8`` of source byte
``i div 8``.

TC_ENC forms the block ``u(k) = 0`` for k below F and ``u(k) = b(k - F)``
otherwise, with Kn, F and the circular buffer as for decoding. Constituent 1
encodes ``u(0 .. Kn-1)`` and constituent 2 encodes ``u(pi(0 .. Kn-1))``. Each
starts in its circulation state, the state from which it ends in the same state
after Kn bits, which exists because Kn is not a multiple of 7. The systematic
values are the bits themselves.

CC_ENC starts in ``{b(K-1), ..., b(K-8)}`` and emits the R outputs of each bit.

Tail-biting, the seeding of the convolutional encoder from the last eight bits,
the two-run encoding of the recursive constituents with a lookup of the
circulation state, and filler bits for sizes that are multiples of 7 follow
sections 3.1 and 3.2 of *Tail bits elimination in E-UTRA channel coding*.

Both write output bits ``o(e)``, bit e of the circular buffer read from
position ``(rv_start + e) mod Ncb``, for e from 0 to E - 1, packed LSB first
into ``ceil(E / 8)`` bytes at the output address.

A TC_ENC job of K = 6,144 and E = 18,432 that runs alone takes 7,026 cycles
from admission to its completion record with 20 cycles of read latency
(``make test``, test ``enc_k6144_alone``). Most of it is the load, the two
encoder runs and the output write, which are each about Kn / 8 to Kn / 4
cycles.

Errors, abort and watchdog
--------------------------

The first error of a job decides its code. An error counts from the cycle in
which it is seen (a bus error at its response, a parity error when the word is
read), not from the end of the step, so an abort or a watchdog expiry while the
stopped job waits for its outstanding responses changes nothing.

======  ===============  ======================================================
code    cause            err_detail
======  ===============  ======================================================
1       bus error        [3:0] client: 0 descriptor, 1 load, 2 HARQ read, 3
                         completion, 4 output, 5 HARQ write. [5:4] the
                         response
2       parity error     [3:0] RAM group
3       illegal          admission check number
        parameters
4       watchdog         [1:0] step: 1 load, 2 execute, 3 write-back
5       abort            [1:0] step: 0 waiting, 1 load, 2 execute, 3 write-back
======  ===============  ======================================================

A bus error on a descriptor read gives that slot a completion with code 1 and
client 0. Index and opcode of such a record come from the ring index and from
the opcode bits of the data received, which may be unreliable.

A job that is stopped makes no further requests, waits for the responses of the
bursts it has outstanding, and then leaves its step. Its completion record
follows in ring order. The record of a stopped job is formed within 64 cycles
after the later of the stop and its last outstanding response. A TC_DEC job
stopped in Execute first runs the address stream of its half-iteration to its
end, so its record is formed within M + 64 cycles of the stop. A job rejected
at admission makes no bus transfer.

A read address of a stopped job can become valid in the cycle after the stop,
because it was issued before the stop was seen, and never later. A parity error
that the rate de-matcher finds in the load reaches the DMA one cycle later, so
the last read address can then become valid two cycles after the word is read. Write bursts
that the DMA has issued to its address channel up to two cycles after the stop
still go out, their addresses as ``AWREADY`` allows. The rest of a decoder's
output request (TC_DEC or CC_DEC) also goes out if the DMA has taken its last
beat when the stop reaches the decoder, because the request is then no longer
flushed. Each of those bursts is issued once one of the two write slots is free,
and bursts of other requests may hold them, so its address can follow the stop
by as long as their responses take. The output buffer holds 16 beats, so these
are at most two bursts.

DMA buffer parity
~~~~~~~~~~~~~~~~~

Every word held in a DMA buffer carries parity, which is checked when the word
leaves the buffer. A read buffer word has one parity bit over the beat and its
tag. A word of the output, HARQ write or completion buffer has one parity bit
per 32 bits of data.

A load or HARQ read word that fails its check ends the job with code 2 and
group 8. A word that arrived with an error response is reported as that bus
error, because the response came first.

A write word that fails its check never reaches memory. The word is checked as
its beat is sent, so its burst has been issued, and an AXI4 burst cannot be cut
short. That beat and every later beat of the bursts already issued therefore go
out with ``WSTRB`` zero. No further burst of the request is issued, so at most
one burst besides the failing one can follow the failed word, and it was issued
before the word was sent. The request ends once the issued bursts have been
answered. Bytes of the earlier beats are written normally. The job ends with
code 2 and group 9, and its other record fields are those of a bus error on the
same write. A HARQ write therefore
reports ``harq_written`` 1. If the same request also receives an error
response, the parity error is reported. Between requests the first error of the
job decides, as for bus errors.

A completion record that fails its check is not written. The engine halts with
cause 1 as for a completion write response other than OKAY.

Abort
~~~~~

A write to ``ABORT`` names a ring index. If a fetched job with that index has
not yet formed its completion record, it stops with code 5. Otherwise
``IRQ_STATUS[2]`` (abort miss) is set in the cycle after the APB access that
wrote ``ABORT``, so a read that follows the write sees it, and no job changes.
Because the number of jobs in flight never exceeds the ring size, at most one
job matches. A record is formed when the job has ended its last step, or has
stopped and drained, before it waits for older records or completion-ring
space, so an ``ABORT`` of a job that waits for ring space is a miss.

The step in ``err_detail`` of an abort or watchdog record is the last step the
job entered. A job that has finished a step and waits for the next one, for
example a loaded job waiting for the Execute step, reports the finished step.
Step 0 means that the job had not yet entered its Load step.

Watchdog
~~~~~~~~

Each job counts the cycles in which it occupies the Load, Execute or
Write-back step, whatever ``WDOG_LIMIT`` holds. The count pauses while the job
waits for a step to become free, for an older job, or for completion-ring
space. A job stops with code 4 once its count is at or above a nonzero
``WDOG_LIMIT``, also when a write lowers or sets the limit below the count.

Drain limit and halt
~~~~~~~~~~~~~~~~~~~~

Every stop of a job, whatever its cause, starts a drain timer. If the job's
outstanding responses have not all arrived ``WDOG_LIMIT`` cycles later (with
``WDOG_LIMIT`` nonzero), the engine halts with cause 2 (bus hang). A response
that arrives in the last four of those cycles may still count as missing.

A write response other than OKAY on a completion write cannot be reported in
the ring. The engine halts with cause 1 and ``FATAL_ADDR`` set to the record's
address. The halt bits are set at the second clock edge after the edge at which
that write response is accepted.

A halt sets ``STATUS.halted``, ``IRQ_STATUS[1]`` and ``FATAL_INFO`` (cause,
and ``CPL_TAIL`` as the pointer of the first job without a completion) in the
cycle after its cause. The engine then stops fetching, stops every job in
flight, drops fetched descriptors and waits for outstanding responses, with
``STATUS.busy`` set. A completion write that is in flight when the halt starts
still advances ``CPL_TAIL`` if it succeeds, and the pointer in ``FATAL_INFO`` is
updated when the engine has drained. No further completion records are
written. Once drained the engine is not busy, and a ``RING_SIZE`` write restarts
it. A slave that never responds keeps the engine busy until reset.

A job stopped by a halt gets no completion record, and its output and HARQ
buffers may hold any mix of old and new bytes. Firmware must run such jobs
again. Jobs with a record written before the halt are complete.

Recovery
~~~~~~~~

After any error or abort, the next job runs exactly as it would on a freshly
reset engine. A job never consumes RAM contents written by an earlier job.
