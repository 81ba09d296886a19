Test plan
=========

Every expected value comes from the Python reference model in ``dv/model`` or
from a rule of the specification written into the testbench, never from the
RTL. ``make test`` builds the top-level testbench once, generates each case's
scenario with the model, and runs every test with random initial state
(``+verilator+rand+reset+2``) and assertions on. It ends with the line
``N passed, M failed``. Tests listed in ``dv/tests/known_failures.txt`` are run
and reported but do not fail the run.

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

=============================  ================================================
file                           contents
=============================  ================================================
``wfec_tb_top.sv``             clock, reset, DUT, test selection and verdict
``wfec_tb_apb_if.sv``          APB signals and the access task
``wfec_tb_apb_pkg.sv``         class ``wfec_tb_apb``, the one caller of the
                               access task
``wfec_tb_axi_mem.sv``         AXI4 memory model and its assertions
``wfec_tb_runner.sv``          scenario tests
``wfec_tb_directed.sv``        ``builtin_*`` tests other than the error tests
``wfec_tb_err.sv``             error tests, their job catalogue and dispatcher
``wfec_tb_err_firmware.svh``   firmware and record checks of the error tests
``wfec_tb_err_faults.svh``     bus, admission, parity and fetch faults
``wfec_tb_err_aborts.svh``     aborts and the ring of two
``wfec_tb_err_halts.svh``      watchdog, drain limit and fatal halts
``wfec_tb_pkg.sv``             status counters, checks, scenario reader,
                               scoreboard
=============================  ================================================

Verilator copies a module or interface task into every caller and turns each
process into one C++ function, whereas a class method is compiled once. Tests
and helpers are therefore class methods, and APB accesses go through
``wfec_tb_apb``. With tasks in modules the scenario process alone was one
function of 115,000 lines and the testbench had to be compiled at ``-O0``.
Now no testbench function exceeds about 1,300 lines. The testbench is compiled
at ``-O1`` with the generated functions split at 2,000 statements. On the
shared machine that took 162 s of CPU time, against 175 s at Verilator's
default ``-Os`` and 109 s at ``-O0``, and its simulations ran slightly faster
than the ``-Os`` build and about ten times faster than the ``-O0`` one.

Scenario tests
--------------

=========================  ====================================================
test                       what it exercises
=========================  ====================================================
``tc_k40``                 smallest turbo block, one filler word
``tc_k1658``               K = 1658 with repetition (E above Ncb)
``tc_k1652_mult7``         requested K that is a multiple of 7
``tc_k1680_kn1696``        rounded size that is a multiple of 7, next native
``tc_k4096``, ``tc_k6144`` large blocks
``tc_single_job``          one job alone in the queue
``tc_m64_m68_m416``        M = 64, 68 and 416 (segment-crossing metrics)
``tc_k40_after_random``    K = 40 after random RAM contents (unwritten units)
``tc_random_k``            random K, E and rv_start
``tc_e_vs_ncb``            E below and above Ncb
``tc_rv_start``            non-zero rv_start with wrap
``tc_arp_sets``            several interleaver parameter sets
``tc_crc``                 CRC 16 and 24, pass and fail
``tc_early_stop``          stop after two passing half-iterations, and off
``tc_zero_llr``            all-zero LLRs reach the limit and fail the CRC
``tc_b2b_halves``          back-to-back jobs on both buffer halves
``tc_axi_*``               read latency from minimum to long, ready stalls
``tc_ring2``, ``tc_ring256``  ring wrap and phase bit at both ring sizes
``tc_illegal_a``, ``_b``   admission checks that apply to each opcode
``tc_reject_then_k40``     a rejected job followed by a decode
``tc_bus_error_load``      SLVERR on a load, then a clean job
``tc_throughput``          eight K = 4096 jobs, six iterations, read latency 20
``cc_k40``, ``cc_k512``    Viterbi decoding, both rates, passes 1 to 4
``cc_no_bite``             blocks whose survivor never bites in four passes
``cc_zero_llr``            Viterbi on all-zero LLRs
``cc_illegal``             convolutional admission checks
``enc_tc``, ``enc_cc``     encoders with output rate matching
``enc_illegal``            encoder admission checks
``enc_k6144_alone``        the largest turbo encode alone, for its time
``roundtrip``              encoder output written by the engine, turned into
                           LLRs by the testbench and decoded by the engine
``harq_*``                 two attempts, saturated values of opposite sign, a
                           failed first attempt, queued attempts of one block
``err_jobs``               error completions generated by the model
``reset_mid_traffic``,     reset in mid-traffic together with the AXI model,
``reset_during_load``      then the whole scenario again
=========================  ====================================================

Directed tests
--------------

==========================  ===================================================
test                        what it exercises
==========================  ===================================================
``builtin_regs``            reset values, access types, ``o_pslverr`` rules
``builtin_ring``            ring set-up rules, full ring, doorbell range
``builtin_irq``             level interrupt, a completion during a status clear
``builtin_reset``           reset with bursts outstanding, first access after
                            reset
``builtin_admit``           every admission check, written from the table
``builtin_fatal``           completion-write error, halt, restart
``builtin_err_*``           bus, parity (each RAM group), illegal, watchdog in
                            each step, abort in each step, abort miss, abort in
                            the last half-iteration with the completion ring
                            full, small ring, hanging read and drain limit,
                            watchdog pause, with the recovery time measured,
                            and a soft error planted in the held hard
                            decisions after the final CRC pass
``tb_selftest``             the AXI model and scoreboard catch planted faults
==========================  ===================================================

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
``formal/enc``              both encoders end in their start state (bounded)
``formal/ctrl``             one in-order completion per fetched descriptor and
                            the abort bound (bounded, ring of two)
``dv/model/tests``          model self-tests (round trips, CRC, interleaver,
                            hand-worked de-matching)
==========================  ===================================================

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
as a separate block was tried. It spent nearly twice the CPU time of the whole
flat build before reaching the top level, so it was not kept. A build at
``-O0`` takes a third less compile time, but a mutant that hangs the engine
then needs minutes to reach a test's wait limit (147 s of CPU time for the
400,000 cycles of m11), so the mutants use the same ``-O1`` build.

Every row was last run with this runner, with the results below. m31 and m34
wait for top-level tests that exercise the Viterbi write-back, and m28 waits
for its equivalence proof (``formal/llr_buf/run.sh``), so ``make mutants``
fails until those are in the tree.

============  ======  ======  ========  ============================================
unit          rows    killed  waived    not killed
============  ======  ======  ========  ============================================
wfec_ctrl     5       5
wfec_dma      4       4
wfec_ratedm   4       4
wfec_llr_buf  2       1                 m28 (survived, proof command missing)
wfec_arp      4       4
wfec_siso     5       4       m04
wfec_iter     5       4       m10
wfec_vit      4       2                 m31, m34 (survived the unit testbench)
wfec_enc      3       3
============  ======  ======  ========  ============================================

