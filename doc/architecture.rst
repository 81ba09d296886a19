Wapakoneta-FEC microarchitecture
================================

The engine is one synchronous block on ``i_clk`` with one synchronous
active-low reset. APB, AXI and the datapath share the clock, so there is no
clock-domain crossing. Sizes (maximum K, lanes, window, metric widths) are
parameters in ``wfec_pkg``. The define ``WFEC_KMAX`` shrinks the maximum block
size so that proofs and unit tests run at small K without editing the RTL.

Block diagram
-------------

.. code-block:: text

              APB                                          AXI4 master
               |                                               |
        +------+-------+   descriptors, completions    +-------+------+
        |  wfec_ctrl   |<----------------------------->|   wfec_dma   |
        +--+---+---+---+                               +--+----+----+-+
           |   |   |  start / done / flush                |    |    |
           |   |   +-----------------------+              |    |    |
           |   |                           |      load    |    |    | output
           |   |  +------------+    +------+-------+      |    |    |
           |   +->|  wfec_arp  |    | wfec_ratedm  |<-----+    |    |
           |      +-----+------+    +------+-------+           |    |
           |  check     | addresses        | load port         |    |
           |            v                  v                   |    |
           |      +------------+    +--------------+           |    |
           +----->| wfec_iter  |<-->| wfec_llr_buf |           |    |
                  +--+------+--+    +--------------+           |    |
                     |      |   execute port                   |    |
                     v      +--------------------------------------+
                  +------------+
                  | wfec_siso  |  four Max-Log-MAP lanes
                  +------------+

Units
-----

======================  ============================================================
unit                    contents
======================  ============================================================
``wfec_ctrl``           APB registers, descriptor prefetch, admission checks, step
                        sequencing over two buffer halves, watchdog, abort, error
                        classification, completion writes, interrupt
``wfec_dma``            AXI4 master with six clients, burst splitting, LLR
                        unpacking, response capture, in a read side
                        (``wfec_dma_rd``) and a write side (``wfec_dma_wr``)
``wfec_ratedm``         load engine (de-matching, repetition, filler, puncture, HARQ
                        combining, raw bits for encoders) and output engine
                        (encoder rate matching, HARQ write-back)
``wfec_llr_buf``        two halves of the SYS, P1 and P2 RAMs with their port
                        multiplexers
``wfec_arp``            interleaver address stream and parameter checker
``wfec_siso``           four radix-2 Max-Log-MAP processors and their initial-value
                        stores
``wfec_iter``           half-iteration sequencing, extrinsic RAM and crossbars,
                        hard-decision buffers, CRC, early stop, output packing
``wfec_vit``            256-state Viterbi decoder, survivor RAM, traceback and
                        output packing
``wfec_enc``            turbo and convolutional encoders with the circulation-state
                        table
``wfec_out_merge``      OR of the output streams of the sequencer, the Viterbi unit
                        and the rate de-matcher into the DMA
``wfec_inject_merge``   OR of the units' injection flags into the controller
``wfec_exec_merge``     OR of the execute requests into the LLR buffer
``wfec_gen_sel``        selection of the sequencer's or the encoder's generator
                        start into the interleaver
``wfec_ram_sp``,        RAM wrappers with one parity bit and one error flag per
``wfec_ram_2p``         write unit, built on the shared ``wfec_ram_tile``
``wfec_fifo``           flop FIFO
``wfec_dma_fifo``       flop FIFO with one parity bit per 32 bits, for the DMA
                        write buffers
``wfec_fifo_ram``       FIFO on ``wfec_ram_2p`` with a four-word prefetch queue
======================  ============================================================

Job pipeline
------------

A job passes Fetch, Admission, Load, Execute, Write-back and Completion in ring
order. Each step holds one job, so completions leave in ring order without a
reorder buffer. Two halves of the LLR buffer let job n + 1 load while job n
executes. Job n's write-back overlaps job n + 1's execution because the decoded
bits sit in their own hard-decision buffer. A half is released when its job's
write-back ends.

Every stage unit answers each start with exactly one done that carries the
step's result. A flush makes the unit stop issuing requests, wait for the
responses of its outstanding bursts and then report done. A job rejected at
admission uses no step and makes no RAM access or bus transfer, but still
completes in its place in ring order.

Controller
----------

``wfec_ctrl`` connects the modules below and combines their abort, hang and
busy terms.

====================  =========================================================
module                contents
====================  =========================================================
``wfec_ctrl_regs``    APB decode and read data, ring pointers and their
                      arithmetic, interrupt status, enable and output,
                      watchdog limit, parity injection
``wfec_ctrl_fetch``   descriptor prefetch of up to four entries, descriptor bus
                      errors, abort and drain limit of fetched entries
``wfec_ctrl_admit``   field decode, admission checks, interleaver check
``wfec_ctrl_err``     first error of the DMA's load, HARQ read, output and
                      HARQ write requests, one strobe per request
``wfec_ctrl_seq``     Load, Execute and Write-back over the two buffer halves,
                      watchdog, abort and drain limit of jobs in a step
``wfec_ctrl_cpl``     four-entry record buffer and completion writer
``wfec_ctrl_halt``    halt state and ``FATAL_INFO``, ``FATAL_ADDR``
====================  =========================================================

A job takes a record buffer entry when admission pops it from the prefetch
queue. The entry is filled when the record forms, which can be out of order
between admission and the two halves. The completion writer always takes the
oldest entry, so records still leave in ring order. ``phase`` is added when the
record is written, from the ``CPL_TAIL`` wrap bit.

An ``ABORT`` write is offered to the prefetch queue, admission and both halves
in the same cycle. An APB master holds address, strobes and data from the setup
phase through the access phase, so ``wfec_ctrl_regs`` decodes the ``ABORT``
write and registers its index in the setup phase; in the access phase the write
is one gate from the APB handshake instead of passing the register decode and
its pointer checks. Reads likewise take their data and error from the address
registered in the setup phase and the register values of the access phase, so
only the handshake lies between the APB inputs and ``o_prdata``. Assertions
check that the inputs hold and that both decodes agree with the full one. Step
moves and the load take do not wait for the unit answers of their cycle: a move
needs every unit of the half done in an earlier cycle, so no answer or watchdog
can stop the job in that cycle, and an ``ABORT`` write holds every move. Because the jobs in flight have distinct ring indices, at
most one of them takes it, and abort miss is set when none does. The write also
holds admission and step moves for that cycle, so a job never passes from one
part to the next while the abort is decided.

A job's error is taken in the cycle it is seen, not with the done of the unit,
which comes only after the outstanding bursts have returned. The DMA shares the
controller's layout part, so the first error response of a load or HARQ read
request reaches ``wfec_ctrl_seq`` from the DMA's read data register, and a
write error response or a failed write word from the write client's capture, in
the cycle after the response. An ``ABORT`` write or a watchdog expiry in that
same cycle therefore loses to the error. The errors are charged to the job in
the Load or Write-back step. Once the job in Load has stopped, the sequencer
holds both read clients of the DMA, which issue no further burst of the
request, and the DMA holds them itself in the cycle of a first error response.
A flush still has to pass through the rate de-matcher to end the request. The parity errors that the rate de-matcher finds
in its load or its write-back are taken from its result while the step runs.
The Execute units show the failed RAM group on a port decided by their own
registers, and the controller takes it in the cycle it appears. The Viterbi unit
and the encoder show it in the cycle they find the error, one and two cycles
ahead of their done. The turbo unit runs its address stream to its end after a
parity error and shows the group while that stream drains, and its
hard-decision write-back shows group 6 in the same way until its done. The
first error sets the code and
starts the drain timer, and a later error, abort or watchdog expiry changes
nothing. The one exception follows the specification: a failed write word
replaces an error response of the same request. The flushes to the step units
are registered, so no unit's done reaches another unit's flush in the same
cycle, and a unit can see its flush in the cycle of its own done.

A halt starts on a completion write error or on a drain limit in the prefetch
queue or a half. It is reported at once. The parts stop, and once every unit
has answered and the completion writer is idle, the prefetch queue and the
record buffer are cleared.

The assertion sections check the ring order at the ports of ``wfec_ctrl``
against their own counts of descriptor reads and completion writes, and the
abort and completion bounds of the formal proof. The bounds count only cycles
in which the oldest job waits for the controller, so they hold with any bus and
unit latency. Cycles are not counted while a bus client owes a handshake or a
response, the interleaver check runs, a stopped job waits for its units (abort
bound) or any unit runs (completion bound), the completion ring is full, an
``ABORT`` write is taking place, or the engine halts.

==================  ========  =================================================
bound               cycles    from
==================  ========  =================================================
abort               30        the aborted job being the oldest to its record
                              being written
completion          64        one completion write to the next while jobs are
                              in flight
==================  ========  =================================================

Memories
--------

================  ============  ======================================  =====
RAM               owner         words                                   ports
================  ============  ======================================  =====
LLR SYS, P1, P2   wfec_llr_buf  192 x (32 entries x (6 + parity)), per  1
                                half
extrinsic         wfec_iter     1,536 x (4 banks x (7 + parity))        1R1W
hard decisions    wfec_iter     three of 192 x (8 x (4 + parity))       1
MAP window store  wfec_siso     64 x (13 units x (31 + parity))         1R1W
boundary metrics  wfec_siso     96 x (4 lanes x (80 + parity))          1
survivors         wfec_vit      2,048 x (64 + parity)                   1
load buffer       wfec_dma      64 x (64 + 3 tag bits + parity)         1R1W
HARQ read buffer  wfec_dma      32 x (64 + 3 tag bits + parity)         1R1W
================  ============  ======================================  =====

A word of the LLR RAMs holds eight consecutive addresses of all four lanes.
Position p of a turbo block lives in lane ``p div M`` at address ``p mod M``.
The load engine writes single entries under a mask, so each entry carries its
own parity bit. P1 and P2 are separate RAMs, so a beat of four p1 and four p2
values costs one masked write in each. Readers act only on the error flags of
the entries they consume, because a job leaves some entries unwritten (lanes 1
to 3 of a convolutional job, addresses at and above M in the last word of a
segment).

The LLR buffer has a load port, used by ``wfec_ratedm``, and an execute port,
used by ``wfec_iter``, ``wfec_vit`` and ``wfec_enc``. Each port names one half,
and the two never name the same half while both are active. A load port
request names one lane of a word (address, lane, eight mask bits and eight
values a RAM), because every writer on the load side fills one lane at a time.
The buffer registers it with its half ahead of the half multiplexers and only
then spreads it over the word, so no logic of a response reaches a macro input
in the cycle of that response. Without the register the read-modify-write of
the rate de-matcher would run from a read register of one half through its
parity check and the saturating add into the data input of a macro. The
register holds 68 bits a RAM, against 234 for a whole word. Load port reads
therefore return data three cycles after the request (``LLR_PORT_RD_LAT``),
execute port reads two. Requests reach the RAMs in the order they are made, so a read sees every
write made before it on the same port. A cancel input withdraws the load
requests of its cycle; it only reaches the enables' register, so the stop of
the rate de-matcher, which comes late from the parity checks of the responses,
need not pass the request logic. The execute port is not registered;
the unit that starts the execute step on a half does so only after the load's
done, which comes at least a cycle after its last request has been applied,
and ``wfec_llr_buf`` asserts that its registered load request and the execute
request never meet in one half.

Every RAM sits behind ``wfec_ram_sp`` or ``wfec_ram_2p``. Read data and error
flags appear two cycles after the request, because the macro output is
registered before any logic. Arrays over 4,096 bits map to IHP SG13G2 SRAM
macros when ``WFEC_SRAM_MACROS`` is defined for synthesis. Smaller arrays stay
in flops. Both wrappers use ``wfec_ram_tile``, which forms the parity bits,
tiles the array with macros, registers the output and checks parity. The flop
array itself stays in the wrapper, where the testbench reaches it by path.

The tile takes the macro type whose tiling of the array has the smallest total
area. A single-port array chooses among the 1P macros, a dual-port array among
the 2P macros. The 64-word 2P macros (``RM_IHPSG13_2P_64x32_c2`` and
``RM_IHPSG13_2P_64x22_c2``) have no bit mask, so they are offered only to a
``wfec_ram_2p`` instance with ``WRITE_WHOLE`` set. Such an instance must write
every unit on every write, which an assertion checks. A 64-word store of 330
to 350 bits written whole gets eleven 64x32 macros (0.05 mm2 each), and the
load buffer gets four 64x22 macros. ``make ram-map`` runs both wrappers, a
64-word store written whole and ``wfec_fifo_ram`` at the sizes of the DMA
buffers against a reference model, once with flop arrays and once with the
PDK's behavioural macro models.

The arrays below stay in flops although they hold more than 1,024 bits. They
come from a Yosys pass over the design without ``WFEC_SRAM_MACROS``
(``read_slang``, ``proc``, ``memory_collect``), which lists every inferred
memory with its size and sums the flip-flop bits of each register.

==========================  ===============  ===========  =======================
array                       owner            bits         reason
==========================  ===============  ===========  =======================
path metrics, old and new   wfec_vit_acs     2 x 2,816    all 256 states are read
                                                          and written in every
                                                          trellis step
start-state tags, old and   wfec_vit_acs     2 x 2,048    travel with the path
new                                                       metrics
HARQ read buffer            wfec_dma         2,176        below 4,096 bits
output and HARQ write       wfec_dma         2 x 1,056    below 4,096 bits each
buffers
==========================  ===============  ===========  =======================

DMA
---

Each side of ``wfec_dma`` serves three clients through one ``wfec_dma_addr``,
which picks a client round robin, drives the AXI address channel with the fixed
burst attributes and holds it until it is accepted. ``wfec_dma_split`` cuts each client request into bursts that end at
128-byte boundaries. The read side routes returning beats by a queue of
``AXI_MAX_RD`` issued bursts. The write side keeps the order of its data and
of its responses in two queues of ``AXI_MAX_WR`` bursts.

A read client issues a burst only when its buffer has room for every beat of
it, so the R channel is never stalled. A write client issues a burst only once
all its beats are buffered.

==========  =========  ===========================================
client      beats      buffer
==========  =========  ===========================================
load        64         ``wfec_fifo_ram``, four 64x22 macros
HARQ read   32         ``wfec_fifo_ram``, flops
completion  2          ``wfec_dma_fifo``, flops
output      16         ``wfec_dma_fifo``, flops
HARQ write  16         ``wfec_dma_fifo``, flops
==========  =========  ===========================================

``wfec_fifo_ram`` has the handshake of ``wfec_fifo``. Pushed words are written
into a ``wfec_ram_2p`` and read ahead into a queue of four registers, which
covers the two cycles of read latency, so one word a cycle leaves the head
while the RAM holds words. A push into an empty FIFO goes straight to the
queue and shows one cycle later, as in a flop FIFO. ``o_count`` counts every
word held, and ``o_empty`` means that no word waits at the head.

A read buffer word holds the beat, its last flag and its response under one
parity bit. A beat read with a parity error leaves the client with ``err`` and
``parity`` set in ``dma_rd_beat_t``, and the rate de-matcher ends the job with
group 8 on it. A stored error response hides a parity error on the same word,
so ``parity`` is set only on words stored with OKAY or EXOKAY. The error flag
and response that end a request report bus errors only.

``wfec_dma_fifo`` is a ``wfec_fifo`` whose words carry one even parity bit per
32 bits, formed on the push and inverted while an injection is armed, and
checked on the head word. A write client marks the head word and every later
word of its request for dropping once a word fails. The W stage sends a marked
word with ``WSTRB`` zero. After a failed word or an error response the client
takes no further beat and issues no further burst of the request. Once the
bursts it has issued are answered, it clears the beats still buffered and ends
the request with done, which carries a parity flag next to the error flag and
response. The output and HARQ write sources take that done in the middle of
their stream and stop. The completion
client's parity flag joins its error flag, so a corrupt record halts the engine
as a failed record write does. The output and HARQ write clients take the
parity flag on their own port and end the job with code 2 and group 9, ahead
of a bus error on the same request.
The output and HARQ write buffers each hold 16 x (64 + 2) bits in flops.

Turbo core
----------

Four processors work in lockstep, processor s on segment s. At step t of the
second decoder the four segments read one common address in four distinct
banks, bank ``(b0 + s * P0) mod 4``. ``wfec_arp`` therefore produces one
address and four bank numbers a cycle, stepping ``P0 * t mod Kn`` by
compare-and-subtract. The step's address and banks travel with the data
through the processor, and the results go back through the inverse crossbar
to the positions that were read.

Each processor takes one trellis step a cycle with 32-step windows. The forward
recursion runs through the segment while the window store keeps what the
backward pass needs. The backward pass of window w runs while the forward pass
of window w + 1 fills the other half of the store. Backward metrics start each
window from the value that the same decoder left at that boundary in its
previous half-iteration. The segment-crossing vectors are read late in a
half-iteration but written early in it, so they are held in registers and
copied at the end of the half-iteration.

The four processors share one window store of 64 words, written at the forward
step and read at the backward step. A word holds, for every lane, the eight
forward metrics, the sum of systematic and a-priori LLR and the parity LLR
(94 bits), followed by the 19-bit step tag. The 395 bits are padded to 13 write
units of 31 bits, so a unit and its parity bit fill one 32-bit macro column and
the 416-bit word fills 13 columns. Every write stores the whole word, so the
store needs no bit mask.

The window store and the boundary RAM form parity group 5. An injection armed
before a half-iteration lands in the window store, because the first forward
step writes it before any boundary vector is written, and the corrupted word is
read by the backward pass of the same half-iteration. The boundary RAM takes the
injection only when its write comes first, that is when the injection is armed
during a pause of the forward steps or after the last forward step of a
half-iteration, before the last window start value is written. In a cycle that
writes both RAMs, both take it.

The CRC of half-iteration h is formed during half-iteration h + 1 from the
hard-decision buffer that h wrote. Four partial remainders, one per segment,
take eight bits a cycle each and are combined by multiplication by
``x**M mod g``. A third buffer holds the returned decisions for write-back
while the next job executes. A job takes the two buffers that are not held. A
job stopped while it waits for its write-back leaves its buffer marked as held,
so a load that starts while a write-back runs marks the write-back's buffer as
held instead. The stopped job must have left its LLR half before that load
could start, so the write-back's job is the only older one left.

Viterbi decoder
---------------

Sixty-four add-compare-select units cover the 256 states in four cycles per
trellis step. Path metrics are 11 bits modulo 2048, and each state carries the
start state of its survivor, so the end of a pass shows without traceback
whether the best survivor bites. Two pipelined compare trees find the best
state and the best biting state after each pass. Traceback runs one step a
cycle through the survivor RAM into one of two output buffers, so a job's
write-back overlaps the next job's decoding.

The add-compare-select units take the 64 old metrics of their group, and the
eight branch metrics permuted by the group's code bits, from registers loaded
in the cycle before. These registers are selected by a flop that runs one
group ahead of the sequencer, so no group decode lies on the compare path and
no cycle is added. When the banks turn over, group 0 follows, and its old
metrics are taken from the new bank, which the last group does not write. The
best-state search reads the same 64 registers. The LLR request is decided a
cycle ahead and reaches the buffer port from flops through the abort gate. The
abort does not gate the metric updates, because nothing the units hold after
an abort is read before the next job clears or rewrites it.

Both hard-decision write-backs, of the Viterbi decoder (``wfec_vit_wb``) and of
the turbo decoder (``wfec_iter_pack``), hand their beats to one output client,
``wfec_out_client``. It holds the request until the DMA takes it, passes beats
only while streaming and flushes the request on a flush or on a parity error
of the source. The end of the stream takes priority over a flush in the same
cycle. The Viterbi write-back signals the end in the cycle of its last beat and
masks it with the flush, so a flush in that cycle still reaches the DMA. The
client reports a parity error ahead of a bus error.

Encoders and HARQ
-----------------

Encoder input bypasses the LLR unpacking and is written as one bit per entry
into the systematic RAM of a half. The turbo encoder first copies the
interleaved bits into P2 through the interleaver stream, then runs both
constituents from state zero, looks up the circulation states from
(Kn mod 7, final state) and runs them again, writing parity over the copy. The
convolutional encoder seeds its register from the last eight bits. The output
engine of ``wfec_ratedm`` reads the circular buffer from ``rv_start`` and packs
E bits.

A HARQ job first writes the stored attempt into every position of its half and
then adds its LLRs by read-modify-write. Its write-back stores the combined
values only if the job met no error. A job's HARQ read waits while an older
HARQ job still holds a half.

Rate de-matcher
---------------

``wfec_ratedm`` sequences the load step. Its parts sit in their own files:

=========================  ====================================================
module                     contents
=========================  ====================================================
``wfec_ratedm_trk``        eight position trackers and their two-stage start
                           from ``rv_start`` (or position 0 for the HARQ pass)
``wfec_ratedm_grp``        group register and one combining buffer per RAM
``wfec_ratedm_wcb``        combining buffer with its read-modify-write port
``wfec_ratedm_raw``        raw bits for the encoders
``wfec_ratedm_client``     request, flush and drain of one DMA client
``wfec_ratedm_out``        write-back sequence, packer and its DMA client
``wfec_ratedm_read``       write-back reader over the circular buffer
``wfec_skid``              two-entry skid buffer, one on each beat input
=========================  ====================================================

The load and HARQ read beats enter through a ``wfec_skid`` each, and the engine
takes them from the skid buffer. Its ready is a flop that is set while the
second entry is free, so ``o_load_beat_ready`` and ``o_hrd_beat_ready`` leave
the unit straight from flops and not from the key compare of the combining
buffers. A skid buffer passes one beat a cycle and adds one cycle of latency.
Its entries hold the beat with its ``err`` and ``parity`` flags unchanged and
no parity bit of their own, as in the other small flop queues. A client's done
that arrives while its skid buffer still holds beats is registered with its
error and response and acts only once that skid buffer is empty. The flags of
the beats ahead of it are then seen before its error.

Each combining buffer closes slices of eight entries of one word and lane and
queues them for the load port. A slice whose positions have already been
written in this job (repetition, and the second HARQ pass) is a
read-modify-write: the read is issued from the queue, and the write of the
saturated sums follows when the data returns, three cycles later. The port
takes a queued slice in every cycle except those of such writes, so up to three
reads are in flight and a read-modify-write costs two port cycles. A slice
never reads a word whose earlier read-modify-write has not yet written it
back: a word and lane recur only after the trackers have passed every other
word of that RAM in the job, at least four other slices, and
``wfec_ratedm_wcb`` asserts the rule. Plain writes and reads reach the RAM in
the order of the port, so the second HARQ pass reads what the first wrote.

The write-back reader keeps its reads in flight and a chunk queue of
``LLR_PORT_RD_LAT`` + 2 entries, so it issues one read a cycle while the packer
takes one chunk a cycle.

A stop of the load step (flush, bus or parity error) comes late in the cycle,
because the parity checks of the responses feed it. It therefore acts through
few registers: the combining buffers and the raw bits make their requests
without it and the LLR buffer withdraws them, and a group is taken without it,
since the group register drops a group taken in the cycle of a stop and the
trackers and counters start again with the next job. Only the filler writes,
which run while every other writer is idle, are not withdrawn. The write-back
reader likewise asks for reads without its stop, which empties the reads in
flight.

The load, HARQ read and write-back each drive one ``wfec_ratedm_client``. The
request is raised at the job start, and once more for the load at the end of
the HARQ pass. A stop drops a request that has not been taken. A request that
has been taken is flushed once and then drained until its done arrives,
because the DMA can still deliver beats or responses for it. The stopped step
also takes every beat held in either skid buffer, including one taken before
its client's done. The step reports done only after every client is idle and
both skid buffers are empty, so no beat is left for the next job. The combining
buffers drop their open and queued slices while the step is stopped, because
once it is idle the load port serves the half of a write-back. A stop in the
last cycle of the drain takes the place of the drain's done, so the step still
gives one done.

Throughput
----------

The target counts eight back-to-back K = 4096 jobs (E = 12,288, six
iterations, no early stop) from the first doorbell to the interrupt of the
eighth completion, against a memory with 20 cycles of read latency and one
beat a cycle. The limit is 3.3 x 8 x 4,096 = 108,134 cycles.

==========================================  =================
item                                        budget in cycles
==========================================  =================
first descriptor fetch and admission        100
first load (1,536 beats)                    2,000
half-iteration at M = 1,024                 1,072
execute per job (12 half-iterations)        12,930
last write-back, final CRC, completion      800
total for eight jobs                        106,340
==========================================  =================

Loads after the first hide behind execution.
