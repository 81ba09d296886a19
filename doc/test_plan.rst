Test plan
=========

Every expected value comes from the Python reference model in ``dv/model`` or
from a rule of the specification written into the testbench, never from the
RTL. ``make test`` builds the top-level testbench once, generates each case's
scenario with the model, and runs every test with assertions on. Both
top-level suites (``dv/run_tests.py`` and ``dv/run_dmd_tests.py``), every unit
testbench under ``dv/unit/`` and ``make coverage`` start each simulation from
random initial state (``+verilator+rand+reset+2``) on a fixed Verilator seed.
The seed is 1 (2 for the second runs of ``make coverage``) unless the runners'
``--seed``, the ``SEED`` variable of a unit script, or the first argument of
the ``arp``, ``dma_wr`` and ``dmd_acq`` scripts gives another. ``make test``
ends with the line ``N passed, M failed``. Tests listed in
``dv/tests/known_failures.txt`` are run and reported but do not fail the run.

Top-level testbench
-------------------

The testbench drives APB tasks and an AXI4 memory model with configurable read
and write latency, random ready stalls and valid gaps, error responses and
hanging reads by address range, and protocol assertions (stable payload, INCR
bursts of at most 16 beats, no 4 KB crossing, WLAST, outstanding limits,
in-order responses, the specified AxCACHE and AxPROT). A firmware-style
consumer reads each completion, advances ``CPL_HEAD`` and compares the record
(words 0, 1 and 3) and every expected output byte. A cycle watchdog fails a
test still running after 2,000,000 cycles, about 19 times the longest test
(``tc_throughput``), so that a hanging mutant is ended by the testbench well
before the wall-clock limit.

Every test is a method of a class declared inside its module, and the module's
``run`` task only picks the method by name.

=================================  ================================================
file                               contents
=================================  ================================================
``wfec_tb_top.sv``                 clock, reset, DUT, test selection and verdict
``wfec_tb_apb_if.sv``              APB signals and the access task
``wfec_tb_apb_pkg.sv``             class ``wfec_tb_apb``, the one caller of the
                                   access task
``wfec_tb_axi_mem.sv``             AXI4 memory model and its assertions
``wfec_tb_runner.sv``              scenario tests
``wfec_tb_directed.sv``            ``builtin_*`` tests other than the error tests,
                                   and their dispatcher
``wfec_tb_directed_firmware.svh``  ring set-up, reject jobs and record checks of
                                   the directed tests
``wfec_tb_directed_regs.svh``      register map, access errors and reset
``wfec_tb_directed_ring.svh``      ring pointers, full ring, doorbell withdrawal
                                   and ``RING_SIZE``
``wfec_tb_directed_irq.svh``       interrupts and the fatal halt
``wfec_tb_directed_admit.svh``     admission checks
``wfec_tb_err.sv``                 error tests, their job catalogue and dispatcher
``wfec_tb_err_firmware.svh``       firmware and record checks of the error tests
``wfec_tb_err_faults.svh``         bus, admission, parity and fetch faults
``wfec_tb_err_aborts.svh``         aborts and the ring of two
``wfec_tb_err_halts.svh``          watchdog, drain limit and fatal halts
``wfec_tb_err_writes.svh``         write errors and failed write words that end a
                                   write-back
``wfec_tb_pkg.sv``                 status counters, checks, scenario reader,
                                   scoreboard
=================================  ================================================

Verilator copies a module or interface task into every caller and turns each
process into one C++ function, whereas a class method is compiled once. Tests
and helpers are therefore class methods, and APB accesses go through
``wfec_tb_apb``. With tasks in modules the scenario process alone becomes one
function of about 115,000 lines, which builds only at ``-O0``. As class
methods no testbench function exceeds about 1,300 lines. The testbench is
compiled at ``-O1`` with the generated functions split at 2,000 statements.
One build on the shared machine took 162 s of CPU time, against 175 s at
Verilator's default ``-Os`` and 109 s at ``-O0``, and its simulations ran
slightly faster than the ``-Os`` build and about ten times faster than the
``-O0`` one.

Scenario tests
--------------

============================  =================================================
test                          what it exercises
============================  =================================================
``tc_k40``                    smallest turbo block, one filler word
``tc_k1658``                  K = 1658 with repetition (E above Ncb)
``tc_k1652_mult7``            requested K that is a multiple of 7
``tc_k1680_kn1696``           rounded size that is a multiple of 7, next native
``tc_k4096``, ``tc_k6144``    large blocks
``tc_single_job``             one job alone in the queue
``tc_m64_m68_m416``           M = 64, 68 and 416 (segment-crossing metrics)
``tc_k40_after_random``       K = 40 after random RAM contents (unwritten units)
``tc_random_k``               random K, E and rv_start
``tc_e_vs_ncb``               E below and above Ncb
``tc_rv_start``               non-zero rv_start with wrap
``tc_arp_sets``               several interleaver parameter sets
``tc_crc``                    CRC 16 and 24, pass and fail
``tc_early_stop``             stop after two passing half-iterations, and off
``tc_zero_llr``               all-zero LLRs reach the limit and fail the CRC
``tc_b2b_halves``             back-to-back jobs on both buffer halves
``tc_axi_*``                  read latency from minimum to long, ready stalls
``tc_ring2``, ``tc_ring256``  ring wrap and phase bit at both ring sizes
``tc_illegal_a``, ``_b``      admission checks that apply to each opcode
``tc_reject_then_k40``        a rejected job followed by a decode
``tc_bus_error_load``         SLVERR on a load, then a clean job
``tc_throughput``             eight K = 4096 jobs, six iterations, read latency 20
``cc_k40``, ``cc_k512``       Viterbi decoding, both rates, passes 1 to 4
``cc_no_bite``                blocks whose survivor never bites in four passes
``cc_zero_llr``               Viterbi on all-zero LLRs
``cc_illegal``                convolutional admission checks
``enc_tc``, ``enc_cc``        encoders with output rate matching
``enc_illegal``               encoder admission checks
``enc_k6144_alone``           the largest turbo encode alone, for its time
``enc_after_load_stop``       a convolutional encode whose write-back waits
                              for a turbo load that ends with SLVERR on one of
                              its bursts 6 to 11, sixty pairs on a ring of two
``roundtrip``                 encoder output written by the engine, turned into
                              LLRs by the testbench and decoded by the engine
``harq_*``                    two attempts, saturated values of opposite sign, a
                              failed first attempt, queued attempts of one block
``harq_write_error``          SLVERR on every HARQ write burst and DECERR on one
                              later burst, each followed by clean HARQ jobs
``harq_write_error_second``   second attempts whose HARQ write-back fails,
                              SLVERR on the whole buffer and DECERR on one burst,
                              each with the error range armed for that job alone,
                              then a third attempt that combines with the buffer
``err_jobs``                  error completions generated by the model
``err_stops``                 the jobs of the stop and write-error tests, run
                              together without a fault
``reset_mid_traffic``,        reset in mid-traffic together with the AXI model,
``reset_during_load``         then the whole scenario again
============================  =================================================

Directed tests
--------------

================================  ===================================================
test                              what it exercises
================================  ===================================================
``builtin_regs``                  reset values, access types, ``o_pslverr`` rules
``builtin_ring``                  ring set-up rules, full ring, doorbell range
``builtin_irq``                   level interrupt, a completion during a status clear
``builtin_reset``                 reset with bursts outstanding, first access after
                                  reset
``builtin_admit``                 every admission check, written from the table
``builtin_fatal``                 completion-write error, halt, restart
``builtin_err_*``                 bus, parity (each RAM group), illegal, watchdog in
                                  each step, abort in each step, abort miss, abort in
                                  the last half-iteration with the completion ring
                                  full, small ring, hanging read and drain limit,
                                  watchdog pause, with the recovery time measured,
                                  and a soft error planted in the held hard
                                  decisions after the final CRC pass. The abort
                                  test also sweeps the ``ABORT`` write cycle by
                                  cycle over the admission of a job at K = 40 and
                                  6144, and the hang test hangs a descriptor read
                                  and aborts its job until the drain limit halts
                                  the engine
``builtin_err_abort_wb_wait``     a turbo job aborted while it waits for the
                                  write-back of the job ahead, held by AWREADY and
                                  WREADY or by the write responses, while the job
                                  behind it executes
``builtin_err_abort_load_end``    the ``ABORT`` write swept cycle by cycle over the
                                  end of a load at K = 40 and 200
``builtin_err_harq_stop``         a HARQ job stopped by ``ABORT`` and by the
                                  watchdog, each swept cycle by cycle from before
                                  its write-back to its first HARQ burst, with
                                  ``harq_written`` checked against the HARQ bursts
                                  seen on AW
``builtin_err_out_stop``          an error response on the first output burst of
                                  a TC_ENC job of 64 bursts, at a write latency
                                  of 10. At most one burst of the job may appear
                                  on AW after the response, and the record must
                                  follow within 2,000 cycles
``builtin_err_out_stop_short``    the same with a TC_ENC job of 7 bursts
``builtin_err_harq_write_stop``   the same with the first HARQ write burst of a
                                  TC_DEC job with ``harq_first`` at K = 6144
``builtin_err_out_inject_stop``   the same with group 9 armed after the load of
                                  the 64-burst job, counted from the first beat
                                  without strobes
``builtin_err_stop_wb_*``         an abort of a turbo job that waits for the
                                  write-back step while the job ahead writes its
                                  output, with that output held on AW or its
                                  responses 1,500 cycles late, and every output
                                  checked against the model
``builtin_err_load_stop_*``       a load stopped by a source bus error, a parity
                                  error of groups 1, 2, 3 or 8, or an ``ABORT``,
                                  swept over the load while the job ahead (an
                                  encoder or a decoder) writes back, with that job's
                                  output checked byte for byte
``builtin_err_write_stop_*``      an error response on an output, HARQ or
                                  completion write and a failed write-buffer word,
                                  with the record within 2,000 cycles of the error
                                  and no burst of the job issued after it
``builtin_err_first_*``           a second stop (``ABORT``, watchdog, parity
                                  failure) after a load, HARQ read or output error,
                                  with the first error's code in the record
``builtin_err_drain_timer``       a hanging burst after a load error or an abort,
                                  with the halt ``WDOG_LIMIT`` cycles after the stop
``builtin_err_tail_race``         a ``DESC_TAIL`` write that withdraws a descriptor,
                                  swept cycle by cycle over its fetch
``builtin_err_drain_stop``        the watchdog limit and an ``ABORT`` swept over the
                                  end of a load
``builtin_err_search_stop``       an ``ABORT`` and the watchdog swept over the end of
                                  the first Viterbi pass of a block whose best state
                                  does not bite
``builtin_err_vit_parity_stop``   a survivor word of the last Viterbi pass injected
                                  with group 7, then an ``ABORT`` and, separately,
                                  the watchdog taken in the cycle the traceback
                                  finds it and in each of the next two cycles, with
                                  code 2, no halt and an exact next job
``builtin_err_enc_parity_stop``   the same for a TC_ENC job with group 3 injected
                                  by its interleaved copy and found by its first run
``builtin_err_hard_parity_stop``  an ``ABORT`` taken from two cycles before to two
                                  cycles after the turbo write-back finds a planted
                                  hard-decision error (code 5 before, code 2 with
                                  group 6 from then on)
``tb_selftest``                   the AXI model and scoreboard catch planted faults
================================  ===================================================

Unit testbenches and proofs
---------------------------

==========================  ===================================================
item                        contents
==========================  ===================================================
``dv/unit/arp``             checker verdicts and address streams for every
                            native size against a direct formula
``dv/unit/siso``            every extrinsic value and hard decision against
                            the model at M = 12, 64, 68 and 416
``dv/unit/vit``             decisions, passes and ``tb_ok`` against the model
``formal/arp``              no two lanes in one bank for any accepted
                            parameters (unbounded)
``formal/siso``             state-metric spread and compare range (inductive
                            step)
``formal/vit``              path-metric spread at 8 and 16 states (bounded)
``formal/enc``              both encoders end in their start state, turbo at
                            Kn = 16 and 32 and convolutional at K = 40
                            (unbounded)
``formal/llr_buf``          mutant m28 of the LLR buffer changes no response
                            that is read (unbounded, with a rule on the
                            execute half checked over the suite)
``formal/ctrl``             ring order of descriptor reads and completion
                            writes, phase bit and ring space (unbounded); jobs
                            in flight, one record per fetched job, record
                            index and the 30-cycle abort bound (depth 40, ring
                            of two). Units, checker and bus clients answer
                            within three cycles, so the 30 cycles bound the
                            controller's own share, not the time from an
                            ``ABORT`` to the record (M + 64 cycles for a
                            TC_DEC job stopped in Execute, as the interface
                            specification states)
``formal/out_client``,      mutants m31 and m34 change no output (unbounded)
``formal/vit_wb``
``formal/dmd_dma_wr``       mutant m77 of the demodulator DMA never changes
                            the write hold (k-induction, with the AXI rule
                            that no response arrives on an empty queue
                            checked over the suite)
``dv/model/tests``          model self-tests (round trips, CRC, interleaver,
                            hand-worked de-matching)
==========================  ===================================================

Encoder proof
-------------

``formal/enc`` runs at ``WFEC_KMAX`` = 160, so that a convolutional block of
40 bits fits in five buffer words. The harness starts one job after reset with
free but constant parameters and feeds the copy step an interleaver stream with
free stalls. The LLR buffer is replaced by a model that keeps bit 0 of every
entry, which is the only bit the encoders read, behind the RAM read latency.
The other bits are free and the parity is always clean, so a stop on a parity
error is not covered here. The directed parity tests cover it.

Every task is proved by k-induction. The invariants tie the job constants in
the encoder to the job, hold both constituent encoders at zero until the first
run and keep the word walk inside the block. For the turbo task they also give
the trellis states as a function of the lanes consumed so far. The first run
holds the code of those lanes from zero. Because the code is linear, the second
run holds the same value plus its start state moved on over as many zero bits,
so the end-state check reduces to the eight end states of the first run. The
second run overwrites P2 lane by lane, so the harness takes a copy of P2 at the
circulation step. Note that at these sizes every lane is one word, so the
turbo proof reads word 0 only. Larger blocks are covered by simulation.

Yosys turns the circulation table into a ROM, and the contents of a ROM are
free in an induction step. The script therefore reads the design with
``--no-proc`` and runs ``proc -norom``.

==========  ======================================  =====  ===================
task        job                                     depth  result
==========  ======================================  =====  ===================
prove_tc    turbo encoding, Kn = 16 or 32            8     proved
prove_cc    convolutional encoding, K = 40, rate     26    proved
            1/2 or 1/3, any generators
cover       a clean turbo run at Kn = 32 and a       40    both reached
            clean rate-1/3 convolutional run
==========  ======================================  =====  ===================

Equivalent mutant m28
---------------------

Mutant m28 changes the half select of the execute port of ``wfec_llr_buf``
from ``exec_half_r[RAM_RD_LAT-1]`` to ``exec_half_r[RAM_RD_LAT-0]``, an index
one past the top of the two-bit register. slang and Yosys reject the line.
Verilator cuts a constant index to the width of the index, so it reads bit 0,
the half of one cycle back instead of two. ``bash formal/llr_buf/run.sh
BUILD_DIR`` exits with status 0 only when all four of its steps pass.

1. ``formal/make_mutant.py`` applies row m28 of ``dv/mutants/table.tsv`` to a copy of
   ``wfec_llr_buf.sv`` in the build folder. It writes a second copy in which the
   index is spelled ``(RAM_RD_LAT-0)%RAM_RD_LAT``.
2. A Verilator testbench drives both copies and the original buffer with random
   requests and halves for 20,000 cycles. The two copies must agree in every
   cycle, and the original must differ from them in some.
3. A SymbiYosys miter of the original and the second copy at ``WFEC_KMAX`` = 64
   proves by k-induction that the port responses, the injection flag and every
   execute response read ``RAM_RD_LAT`` cycles after its read are equal. It
   assumes that the execute half does not change in the cycle after an execute
   read. Both copies start with the same RAM contents and registers, and the
   RAMs are mapped to flops so that the equality of their contents can be
   asserted.
4. The script checks that ``wfec_llr_buf`` still carries the assertion
   ``wfec_llr_buf_exec_half_held``, which states the same rule. Every
   top-level test checks it against the real users of the buffer. This is a
   check in simulation, not a proof that the users keep the rule.

Without the rule the two selects differ in the cycle after the execute half
changes, and the miter fails, so plain equivalence does not hold.

Cover points
------------

Functional coverage is collected by ``dv/tb/wfec_tb_cover.sv``, which is bound
into the top-level testbench and sees only the ports. It decodes each
descriptor from its 4-beat read of the descriptor ring and each completion
record from its 2-beat write to the completion ring, counted when the write
response is OKAY, and keeps ``CPL_HEAD`` and the ring set-up from the APB
writes. A completion is matched with the descriptor last fetched for its ring
index. Points about the block (size, E, rv_start, CRC, stopping, passes) are
sampled only for jobs that end without an error. Internal points are
``cover property`` statements in the assertion section of the RTL modules.
``make coverage`` lists every point as hit or unhit (``doc/coverage.rst``).

===========================  ===============================================  ==========================
point                        bins                                             hit by
===========================  ===============================================  ==========================
``cp_opcode``                TC_DEC, CC_DEC, TC_ENC, CC_ENC                   ``tc_random_draw``,
                                                                              ``enc_*``, ``cc_*``
``cp_turbo_k``               K = 40, 4096 and 6144                            ``tc_k40``, ``tc_k4096``,
                                                                              ``tc_k6144``
``cp_k_mult7``               requested K a multiple of 7                      ``tc_k1652_mult7``
``cp_odd_filler``            odd number of filler bits                        ``tc_random_k``
``x_code_e``                 E below, at and above Ncb, turbo and             ``tc_e_vs_ncb``, ``enc_*``,
                             convolutional                                    ``cc_*``
``x_code_rv``                rv_start in each quarter of Ncb, turbo and       ``tc_rv_start``,
                             convolutional                                    ``cc_rv_quarters``
``x_crc``                    CRC 16 and 24, each passing and failing          ``tc_crc``, ``tc_zero_llr``
``cp_stop``                  early stop, limit with and without               ``tc_early_stop``,
                             ``stop_on_crc``                                  ``tc_zero_llr``
``x_cc_passes_tb_ok``        Viterbi passes 1 to 4, with and without a        ``cc_k40``, ``cc_no_bite``,
                             biting survivor                                  ``cc_no_bite_early``
``cp_err_code``              codes 1 to 5 in a completion                     ``builtin_err_*``,
                                                                              ``tc_illegal_*``
``cp_bus_client``            bus error on the descriptor, load, HARQ read,    ``builtin_err_bus``,
                             output and HARQ write                            ``harq_bus_error``,
                                                                              ``harq_write_error``
``cp_bus_resp``              SLVERR and DECERR                                ``tc_bus_error_load``
``cp_cc_out_resp``           SLVERR and DECERR on a Viterbi output write      ``cc_out_bus_error``
``x_ring_phase``             phase 1 and 0 at ring sizes 2 and 256            ``tc_ring2``, ``tc_ring256``
``cp_harq``                  first attempt, combining, write-back skipped     ``harq_*``
                             after an error, partly written
``x_latency_stall``          read latency at the minimum and 20 cycles or     ``tc_axi_min_latency``,
                             more, with and without a stalled AR              ``tc_axi_lat20_stalls``
``c_cpl_ring_full``          completion ring full, also at ring size 2        ``builtin_err_abort_full``,
                                                                              ``builtin_err_small_ring``
``c_abort_write_out*``       ``ABORT`` written with a write burst             ``builtin_err_abort_full``
                             outstanding, also with the ring full
===========================  ===============================================  ==========================

The cases ``cc_out_bus_error`` and ``cc_out_beats`` aim at the Viterbi output
writer. The first puts SLVERR or DECERR on the whole output buffer or on its
first burst only (``output_at`` places the buffer across a 128-byte line), and
the second writes outputs of up to eight beats at several line offsets with
write stalls. ``enc_out_bus_error`` does the same for the encoder output, and
``enc_circ_residues`` runs the turbo encoder at a native size of every residue
modulo 7. ``tc_random_draw`` takes K, E, rv_start and the decoder settings
of its jobs from the case seed, so ``make coverage`` runs it and
``tc_random_k`` a second time with the next seed.

The demodulator has its own points in ``dv/dmd_tb/wfec_dmd_tb_cover.sv``,
which is bound into its top-level testbench. Unlike the engine's collector it
also watches the handshakes between the units inside ``wfec_dmd_top`` and the
state of each burst slot. Its points cover the report statuses, the burst
parameters of bursts that end with status 0 (R, UW length and W, pilots, gain
source), the sample buffer's two read ports, the acquisition's deadline order
and window edges, LLR saturation, a full report ring, a channel disabled while
busy and an ``ABORT`` hit in each state of a burst (before dispatch, pending,
acquiring, tracking and in write-out). ``doc/coverage.rst`` lists every point
with the cases that hit it, and ``make coverage`` reports them together with
the engine's.

Corner cases of the requirements
--------------------------------

============================================  =================================
corner case                                   test
============================================  =================================
all-zero LLRs reach the iteration limit and   ``tc_zero_llr`` (6 and 4
fail the CRC, without hanging                 half-iterations, ``crc_ok`` 0)
requested K that is a multiple of 7           ``tc_k1652_mult7``
convolutional block whose survivor never      ``cc_no_bite`` (4 passes,
bites in four passes                          ``tb_ok`` 0)
soft combining of saturated LLRs of           ``harq_saturated``
opposite sign
abort in the last half-iteration while an     ``builtin_err_abort_full``
output write is in flight and the
completion ring is full
============================================  =================================

Accuracy
--------

``make accuracy`` runs the turbo and Viterbi accuracy targets against a
double-precision log-MAP turbo decoder and an exhaustive tail-biting ML
decoder. It is not part of CI because it takes about twelve minutes.

Mutants
-------

``dv/mutants/table.tsv`` holds one-line faults drawn by ``dv/mutants/mutants.py``
across the units. They are deliberate test bugs, applied only to a copy of
``rtl`` and ``dv`` under ``build/mutants/<id>``. Each row names the tests that
kill it. A mutant of a unit with its own testbench runs against that testbench,
and every other mutant runs against the named top-level tests. ``make mutants``
runs the rows of every unit in ``dv/mutants/units.tsv``.

Each unit's share in ``units.tsv`` has a control, a data and an edge count.
Edge rows change a comparison's boundary, a rounding offset, a saturation
limit, a sign, the order of a tie-break or an index by one, which a stuck-at
row does not reach. Every demodulator unit has at least two. Edge rows are
drawn with their own seed from lines not already in the table.

A row is found by its old text, so rows survive edits and file splits. The
hinted line is taken when it holds the text, and otherwise the one line with
the text within 25 lines of the hint, or the one line with the text in the
file. A row whose text is missing or ambiguous stops the run before anything
is built.

Before any mutant, the named tests run on the unchanged sources in the same
kind of build and must pass. A mutant then ends in one of these states.

====================  =========================================================
state                 meaning
====================  =========================================================
killed                a named test failed, or the testbench's cycle watchdog
                      ended it
proved equivalent     the command in ``dv/mutants/proved.tsv`` ran and passed,
                      so no test is run
waived                survived, and ``dv/mutants/waived.tsv`` gives the reason
                      it cannot change any result (at most two rows)
survived              every named test passed, or its proof is missing or
                      failed
no build              the mutant did not compile
timeout               the wall-clock limit ended the build or a test
====================  =========================================================

Only killed, proved and waived mutants pass, so a build error or a wall-clock
time-out is never a kill. A unit script that fails without leaving its
simulator binary counts as a build error.

To fit CI's time, a top-level mutant runs only the tests named in its row,
not the whole suite. A row whose named tests stop killing it therefore shows
as a survivor even when another test would kill it, and the row's tests must
then be named again. A top-level mutant is built like the suite, in its own
folder, with two compile jobs. It takes the scenarios that the
baseline generated. Reusing object files, for example through ccache, does not
help, because a mutant changes the model's root header (compared for m08), and
every generated file includes that header. A hierarchical build with each unit
as a separate block spends nearly twice the CPU time of the whole flat build
before it reaches the top level, so the build is flat. A build at ``-O0``
takes a third less compile time, but a mutant that hangs the engine then needs
minutes to reach a test's wait limit (147 s of CPU time for the 400,000 cycles
of m11), so the mutants use the same ``-O1`` build.

``make mutants`` settles the rows as below. The totals and the make target are
in the results table of ``README.md``. The 22 demodulator rows from m56 on
took 695 s of mutant time (2 to 71 s each) on an earlier tree, and have not
been timed on this one.

==============  ======  ======  ======  ======  =======================================
unit            rows    killed  proved  waived  notes
==============  ======  ======  ======  ======  =======================================
wfec_ctrl       5       5
wfec_dma        4       4
wfec_ratedm     4       4
wfec_llr_buf    2       1       1               m28, under the execute-half rule
wfec_arp        4       4
wfec_siso       5       4               1       m04
wfec_iter       5       4               1       m10
wfec_vit        4       2       2               m31 and m34
wfec_enc        3       3
wfec_dmd_ddc    4       4
wfec_dmd_mf     4       4
wfec_dmd_sbuf   4       4
wfec_dmd_acq    5       5
wfec_dmd_trk    4       4
wfec_dmd_car    5       5
wfec_dmd_demap  4       4
wfec_dmd_ctrl   4       4
wfec_dmd_dma    4       3       1               m77, under the write response rule
==============  ======  ======  ======  ======  =======================================

The demodulator's rows are m38 to m77 without m46 and m51, whose lines are
gone. Rows m56 to m73, m76 and m77 are edge rows. The rows below are killed by
one particular case or check among the tests of their row.

========  =============================================================
row       killed by
========  =============================================================
m05, m16  the controller's assertions that a decoder's write-back
          result at its done agrees with the bus error the DMA captured
          and the parity group reported early
m38       ``dmd_eight_channels``
m57       ``dmd_late``, which reads the late counter
m58       the carrier unit test's low Es/N0 run with look-ahead pilot
          blocks
m66, m67  two directed acquisition bursts, one with a timing quotient
          that divides exactly and one with a phase product on half an
          LSB
m72       the front-end case ``mf_saturate``
m75       ``dmd_history_mix``
m76       ``dmd_desc_reads_ahead``, with two descriptor reads outstanding
========  =============================================================

m31 and m34 cannot be killed by any test, because they are equivalent at the
ports of their module. m31 holds a captured write response that is read only
in the cycle after it is captured. m34 widens a beat index whose top bit is set
only after the last beat is loaded. ``formal/out_client/run.sh`` and
``formal/vit_wb/run.sh`` prove each by k-induction on a miter of the original
and a mutated copy made at run time, after checking that the miter fails on a
deliberately visible fault. The proof of m34 as Yosys reads the out-of-range
select assumes that every job taken has K from 1 to ``CC_KMAX``, which
admission guarantees.


Random cases
------------

``dv/model/gen_random_cases.py`` draws case files from a seed. A case mixes
turbo and Viterbi decodes, both encoders, attempts of one HARQ block with other
jobs between them, encoder outputs that are decoded again, and descriptors that
admission must reject (one field made illegal, or one to four bits flipped in
words 0 to 4). K, E (1 to 65,535), rv_start, iterations, CRC length and
polynomial, generators and the LLR pattern are drawn for each job. Ring size,
doorbell batches, ring bases, polling, a watchdog limit that no job reaches, a
bus error and the AXI latencies and stall rates are drawn for each case. A
profile (``mix``, ``harq``, ``illegal``, ``edges``, ``bus``, ``slow``) leans
the draw towards one area. With ``--run`` the script simulates its cases with
the top-level testbench, each with its own random initial state. ``--reset``
adds a reset in mid-traffic, ``slow`` polls the completion ring at up to
4,000-cycle intervals, and ``--aborts`` draws cases that abort jobs waiting
behind a long decode and ring indices that no job uses. Because
``gen_scenario.py`` refuses aborts, the script writes those scenarios itself.

The cases ``rand_*.json`` are unedited outputs of the script. Each names its
profile, seed and case number, so that, for example, ``rand_harq`` is drawn
again by::

    python3 dv/model/gen_random_cases.py --profile harq --seed 2027 --first 1 --count 1 --budget 250000 --out build/rand

They were picked from 60 cases of seed 2027 (12 per profile) for combinations
that the directed cases do not reach.

================  ============================================================
case              what it adds
================  ============================================================
``rand_mix``      20 jobs of all four opcodes in a ring of eight, polled, with
                  E up to 16 times Ncb, random CRC polynomials and generators,
                  interleaved HARQ attempts, a decode of 15 iterations and
                  flipped descriptor bits
``rand_harq``     four HARQ blocks interleaved in a ring of 256 posted in
                  batches of 108, a SLVERR load on a first attempt whose later
                  attempts follow, and E of 3 and 7
``rand_illegal``  rejected turbo decodes, both encoders and a reserved opcode
                  (checks 1, 2, 3, 9, 11 and 14) in a ring of two with
                  write-address stalls of 91 %, beside decodes of K above
                  5,700 and a watchdog limit
``rand_edges``    K = 6144, E of 1 to 10, E above 3 Ncb up to 62,884, F of 16
                  or more and rv_start = Ncb - 1, in a ring of two with stalls
``rand_bus``      read latency of 194 and write latency of 125 cycles with
                  stalls of 72 to 87 % on every channel, polled, and a DECERR
                  load of a Viterbi job in a ring of four
================  ============================================================


Race cases
----------

A race case is a case file with the key ``race``. Besides its jobs and bus
error ranges it lists register writes at given cycles, counted from the first
of them: doorbells, ``ABORT``, ``ERR_INJECT`` and ``WDOG_LIMIT``. Its outcome
depends on timing, so the testbench does not compare its records. It prints
every record, every register write with the cycle of its access, every AXI
address with the first cycle of its valid and the cycle of its handshake,
every error response and the final bytes of each job's buffers.
``dv/race_campaign.py`` then checks the log against the rules below, with the
expected data and fields from the model. ``dv/run_tests.py`` runs the race
cases in ``dv/tests/cases/`` like any other case.

==========================  ===================================================
record or event             accepted when
==========================  ===================================================
``err_code`` 0              fields, output bytes and HARQ bytes equal the
                            model, the job had no error response, and an
                            ``ABORT`` of it came after its last response or
                            before its descriptor read and set the abort miss
bus error                   its detail is that of the job's first error
                            response, and no ``ABORT`` of the job came at an
                            earlier edge
abort                       an ``ABORT`` of the job came after its doorbell and
                            before its record, no error response of the job
                            came at an earlier edge, and the step agrees with
                            the bursts issued before the abort. An ``ABORT``
                            before its descriptor read may have missed, with
                            the abort miss set, and a later one stopped it
parity error, watchdog      an injection of that group, or a nonzero limit
                            that the job could reach, came before every other
                            stop of the job
stopped job                 no read address valid later than the edge after
                            the stop, and at most two write bursts after it,
                            each within three cycles of the stop or two of a
                            later address handshake or write response. A
                            burst of a TC_DEC or CC_DEC output request may
                            also come up to five cycles after the stop
``harq_written``            0 with no HARQ burst and the buffer unchanged, 1
                            after a HARQ burst with every byte old or new, 2
                            with the whole buffer new
records                     one per posted job in ring order, each within
                            2,000 cycles of its stop or of the record ahead,
                            and after a halt none from its pointer on, with a
                            cause and address that a completion error, a group
                            10 injection or a watchdog limit can explain
abort miss                  set after an ``ABORT`` of an index not posted or
                            already completed, and only when an ``ABORT`` may
                            have missed
==========================  ===================================================

Causes stamped at the same clock edge are accepted in either order, because
the specification does not order them. The campaign draws a job mix, bus
errors and doorbells from each seed and runs it once. It then places one to
four aborts, injections and watchdog limits within a few cycles of moments of
that run (an error response, a write burst, a descriptor read, a record
write) and runs it again. It runs outside CI, for example for an hour on two
simulations with ``python3 dv/race_campaign.py run --minutes 60 -j 2``, and
leaves each failing seed's case in ``build/race/``.
``python3 dv/race_campaign.py selftest CASE LOG`` breaks one rule at a time in
a passing log and shows that the checker rejects it.

=====================================  ========================================
case                                   race
=====================================  ========================================
``race_abort_before_load_error``       ``ABORT`` one cycle before the job's
                                       load DECERR, which must give the abort
``race_abort_at_record_end``           ``ABORT`` one cycle after the job's
                                       last write response, before its record
                                       is formed, beside a group 6 parity
                                       error and a watchdog expiry in a
                                       write-back
``race_wdog_writeback_cpl_halt``       watchdog expiry in a write-back ahead
                                       of a DECERR and an ``ABORT`` of the
                                       job, a group 4 parity error, and a
                                       completion write error that halts the
                                       engine
``race_inject_output_abort``           group 9 injection into an output
                                       write, then SLVERR on the same write
                                       and an ``ABORT`` one cycle later
``race_doorbell_at_fetch``             doorbells in the cycles of descriptor
                                       reads, an ``ABORT`` of a HARQ
                                       write-back, and an ``ABORT`` four
                                       cycles after a job's SLVERR
``race_abort_with_error_drain_halt``   ``ABORT`` at the edge of the job's
                                       DECERR, then a watchdog limit of 36
                                       cycles that halts on the drain limit
``race_abort_after_load_error``,       ``ABORT`` one cycle after the job's
``race_abort_after_output_error``      bus error, which must give the bus
                                       error
``race_abort_first_load_read``,        read bursts after an abort or a load
``race_load_error_late_read``,         or HARQ read error, none valid later
``race_harq_read_error_late_read``     than the edge after the stop
``race_abort_missed_before_fetch``     ``ABORT`` between the doorbell and the
                                       job's descriptor read, which misses,
                                       and a later ``ABORT`` that stops the
                                       job in its write-back
``race_harq_error_output_slot``        HARQ write SLVERR whose response frees
                                       the write slot that the job's last
                                       output burst waits for
=====================================  ========================================

Demodulator race cases
----------------------

A demodulator race case is a case file of ``dv/tests/cases/dmd/`` with the key
``race``. It holds the case builder's bursts and bus error ranges, and its
race events are script commands at given cycles: ``ABORT`` writes, each
followed by a read and a clear of ``IRQ_STATUS``, ``CH_ENABLE`` falls,
``DESC_TAIL`` moves and withdrawals, held write responses and ``ARREADY``,
and descriptor slots rewritten a few cycles after their read. The testbench
logs every address handshake with the first cycle of its valid, every read
and write response, and every register write with the edge that ends it.
``dv/dmd_race_campaign.py`` then checks the log, the reports and the LLR
buffers against the rules below, with the clean reports and LLR bytes from
the model. ``dv/run_dmd_tests.py`` runs these cases like any other case.

==========================  ===================================================
report or event             accepted when
==========================  ===================================================
status 0                    every field and LLR byte equals the model, and
                            every cause of the burst may have missed it
first cause                 the status is that of a cause that may have come
                            first (an LLR write error, an ``ABORT``, a fall of
                            the channel's enable), with the detail that the
                            burst's state at that cycle allows, and a fall
                            before the descriptor's read counts at its check
stopped burst               the LLR requests written are a prefix, none of them
                            beyond those whose words can be formed by the
                            cycle after the cause, and ``llr_bytes`` counts
                            those answered OKAY
burst that never ran        no LLR write, and fields zero
reports                     one per posted descriptor, matched by number,
                            running bursts of a channel in ring order, each
                            stopped burst within 2,000 cycles of its cause
abort miss                  set after an ``ABORT`` of a number not in flight,
                            clear after one that the burst reported
``DESC_TAIL``               a forward move accepted, a withdrawal accepted
                            only while no read of the withdrawn slots is
                            decided, and then no read of them until the
                            descriptors are posted again
halt                        after the error response to a report write, no
                            report write issued and no descriptor read but
                            those that the bus held back, every report before
                            it checked as above, the LLR requests of a burst
                            left without a report a prefix bounded as for a
                            stop at the halt, and ``FATAL_INFO``,
                            ``FATAL_ADDR``, ``IRQ_STATUS``, ``STATUS``,
                            ``DESC_HEAD`` and ``RPT_TAIL`` after the drain as
                            the specification's Halt section gives them
==========================  ===================================================

Two causes within two cycles of each other, and a cause within two cycles of
the moment that decides its effect, are accepted either way, because the block
takes a cause one or two cycles after the ports show it. The campaign draws
bursts, bus errors and doorbells from each seed, and in about one seed in
seven an error response on one report slot, which halts the block. It runs
them once, then places one to four race events within a few cycles of moments
of that run (a descriptor read, an LLR write address or response, a report
write) and runs it again. It runs outside CI, for example for 50 minutes on
two simulations with ``python3 dv/dmd_race_campaign.py run --minutes 50 -j
2``, and leaves each seed's runs in ``build/dmd_race/``. ``python3
dv/dmd_race_campaign.py shrink SEED`` drops race events and bus errors of a
failing seed while it still breaks its first rule and no other, and ``python3
dv/dmd_race_campaign.py selftest DIR`` breaks one rule at a time in a passing
run's log and shows that the checker rejects it.

=====================================  ========================================
case                                   race
=====================================  ========================================
``dmd_race_abort_at_desc_read``        ``ABORT`` at the last beat of the
                                       descriptor's read
``dmd_race_disable_at_desc_read``      ``CH_ENABLE`` fall at the last beat of
                                       a descriptor's read
``dmd_race_disable_in_write_out``      ``CH_ENABLE`` fall one cycle before the
                                       last LLR response, which must leave the
                                       burst's status 0
``dmd_race_abort_after_llr_error``     ``ABORT`` one cycle after the burst's
                                       LLR write error
``dmd_race_rewrite_after_read``        a descriptor slot rewritten one cycle
                                       after its read
``dmd_race_withdraw_at_fetch``         ``DESC_TAIL`` withdrawn in the cycle of
                                       the fetch's read address
``dmd_race_abort_read_disabled``       ``ABORT`` during the read of a
                                       descriptor whose channel was disabled
                                       just before, which must give status 5
``dmd_race_halt_read_held``            error response to the first report
                                       write while two descriptor reads are
                                       outstanding and a third waits for the
                                       bus, which is issued after the halt
=====================================  ========================================
