# Wapakoneta-FEC

Wapakoneta-FEC is a tail-biting channel codec engine for a regenerative payload
ASIC on IHP SG13G2 at 80 MHz. It decodes and encodes an eight-state turbo code
with run-time ARP interleaving for blocks of 40 to 6,144 bits, and a 256-state
tail-biting convolutional code. Firmware places 32-byte descriptors in a ring in
system memory and rings an APB doorbell. The engine fetches descriptors over its
AXI4 master, runs each job and writes a 16-byte completion to a second ring, in
ring order, with a level interrupt.

A companion block, the return-link burst demodulator (`wfec_dmd_top`), is
built beside the engine and can be used without it. It takes one beam's
complex baseband samples with up to eight MF-TDMA carriers, finds each
scheduled burst by its unique word, recovers its timing and carrier, and writes
signed 6-bit LLRs, one per byte, in the format the engine reads. It has its own
APB slave, AXI4 master, descriptor and report rings and interrupt, described
under Demodulator below.

```
            APB                                       AXI4 master (64-bit)
             |                                                |
     +-------+--------+   descriptors, completions   +--------+-------+
     |   wfec_ctrl    |<---------------------------->|    wfec_dma    |
     +--+----+----+---+                              +--+----+----+---+
        |    |    | start / done / flush               |    |    |
        |    |    +-------------------------+          |    |    |
        |    |  check                       |   load   |    |    | output, HARQ
        |    |  +-----------+        +------+------+   |    |    |
        |    +->| wfec_arp  |        | wfec_ratedm |<--+    |    |
        |       +-----+-----+        +------+------+        |    |
        |             | addresses           | load port     |    |
        |             v                     v               |    |
        |       +-----------+        +--------------+       |    |
        +------>| wfec_iter |<------>| wfec_llr_buf |<--+   |    |
        |       +-----+-----+  exec  +--------------+   |   |    |
        |             |                                 |   |    |
        |       +-----+-----+        +--------------+   |   |    |
        |       | wfec_siso |        |   wfec_enc   |---+   |    |
        |       +-----------+        +--------------+       |    |
        +------------------------------------------------------+
```

## Features

| feature | state in this build |
|---|---|
| TC_DEC: four contention-free Max-Log-MAP processors, 32-step windows, 10-bit modulo metrics, circular next-iteration initialization | built, checked bit for bit against the reference model |
| ARP interleaver with run-time P0 and Q0 to Q3, checker at admission | built |
| rate de-matching with filler, puncture and saturated repetition | built |
| run-time CRC 16 or 24, early stop after two passing half-iterations | built |
| descriptor and completion rings, prefetch four ahead, level interrupt | built |
| AXI4 master, four reads and two writes outstanding, 4 KB safe bursts | built |
| TC_ENC and CC_ENC with output rate matching | built, checked against the reference model |
| HARQ soft combining with first-attempt bit and ordered write-back | built, checked against the reference model |
| CC_DEC: 256-state wrap-around Viterbi decoder, 64 ACS units, up to four passes | built, checked bit for bit against the reference model |
| errors, abort, watchdog, drain limit, fatal halt, parity injection | built, with recovery times measured by the error tests |

The register map, descriptor and completion layouts and every algorithm are
specified in `doc/interface.rst`. `doc/architecture.rst` describes the
microarchitecture and `doc/design_review.rst` the review findings and the tests
that cover them. Firmware includes `sw/wfec_regs.h`.

## Demodulator

```
 samples (12-bit I/Q)        APB                          AXI4 master (64-bit)
        |                     |                                   |
        v             +-------+--------+  descriptors, reports  +-+------------+
 +--------------+     | wfec_dmd_ctrl  |<---------------------->| wfec_dmd_dma |
 | wfec_dmd_ddc |     +-------+--------+                        +-+------------+
 | 8 lanes: NCO,|             | bursts, stop, gain                ^ LLR writes
 | CIC, gain    |             v (to every unit)                   |
 +------+-------+     +---------------+                   +-------+------+
        v             | wfec_dmd_acq  |                   | wfec_dmd_    |
 +--------------+     | UW search and |                   | demap        |
 | wfec_dmd_mf  |  +->| estimates     |                   +-------+------+
 +------+-------+  |  +-------+-------+                           ^ symbols
        v          |          | result                            |
 +--------------+  |  +-------+-------+                   +-------+------+
 | wfec_dmd_sbuf|--+->| wfec_dmd_trk  |------------------>| wfec_dmd_car |
 | 8 x 512      |     | timing loop   |     symbols       | carrier fit  |
 +--------------+     +---------------+                   +--------------+
```

| feature | state in this build |
|---|---|
| eight channels: 32-bit NCO, mixer, four-stage CIC decimating by R (4 to 256), gain, load rule at `CH_ENABLE` | built, checked bit for bit against the model (`dv/unit/dmd_front`) |
| shared 32-tap symmetric matched filter, four coefficient sets as registers, per-channel delay lines with parity | built, checked bit for bit |
| per-channel sample buffers of 512 samples with held region, overrun and late detection | built, checked bit for bit |
| UW search over the window in 16-symbol segments, CFAR detection, timing, frequency, phase, amplitude, noise and LLR gain estimates, earliest deadline first | built, checked bit for bit (`dv/unit/dmd_acq`, 324 cycles for a 64-symbol UW and W = 8) |
| cubic interpolator and Gardner timing loop, one symbol every 8 cycles per channel | built, checked bit for bit (`dv/unit/dmd_trk`) |
| feed-forward carrier recovery from UW and pilot blocks with three blocks of look-ahead, symbol store of 512 symbols per channel | built, checked bit for bit (`dv/unit/dmd_car`) |
| QPSK LLRs with the measured or a fixed gain, 6-bit saturation, packing and LLR writes | built, checked bit for bit (`dv/unit/dmd_car`, `dv/unit/dmd_demap`) |
| descriptor and report rings, prefetch, checks on arrival, immediate reports, watchdog, abort, channel disable, parity injection, fatal halt, interrupt, AXI4 master with two reads and two writes outstanding | built, checked by the top-level cases and `dv/unit/dmd_ctrl` |

Its registers, descriptor and report layouts and every algorithm are specified
in `doc/dmd_interface.rst`, its microarchitecture is in
`doc/dmd_architecture.rst`, its proofs are in `doc/dmd_formal.rst`, and
firmware includes `sw/wfec_dmd_regs.h`. The
top-level cases in `dv/tests/cases/dmd/` are built by `dv/model/dmd_case.py`
from the bit-exact model, which checks every LLR byte and every report field,
and run by `dv/run_dmd_tests.py` as part of `make test`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `wfec.f` (engine) and `wfec_dmd.f` (demodulator), lint waivers |
| `dv/model/` | bit-exact Python reference models of both blocks, scenario generator and case builder, burst generator and floating-point receiver, accuracy runs and studies |
| `dv/tb/` | engine top-level testbench (APB tasks, AXI memory model, scoreboard, cover points) |
| `dv/dmd_tb/` | demodulator top-level testbench (command scripts, sample player), sharing the APB tasks and AXI memory model |
| `dv/tests/cases/` | test cases written for this project, the demodulator's in `dmd/` |
| `dv/unit/` | unit testbenches |
| `dv/mutants/` | mutant table and runner (deliberate test bugs) |
| `formal/` | SymbiYosys proofs, including the equivalence proofs of four mutants |
| `syn/` | OpenROAD flow configuration, constraints, power grid and the gate-level check |
| `doc/` | specification and design documents |
| `sw/` | register headers `wfec_regs.h` and `wfec_dmd_regs.h` |

## Running

```
make test       # model self-tests, both top-level suites and unit testbenches (the CI test command)
make lint       # Verilator -Wall and slang on rtl/wfec.f and rtl/wfec_dmd.f
make elab       # Yosys on both blocks: no latch, loop, undriven or multiply driven net
make ram-map    # RAM wrappers and RAM FIFO against their model, flop and macro bodies
make coverage   # line, branch and functional coverage over rtl/
make formal     # SymbiYosys proofs
make formal-long  # the proof tasks too long for CI (outside CI)
make mutants    # every unit's mutants (deliberate test bugs) against their tests or proofs
make accuracy   # turbo and Viterbi accuracy against floating-point decoders
make accuracy-dmd  # demodulator model accuracy beside the floating-point receiver (outside CI)
make synth      # whole engine: synthesis, global placement and slow-corner timing (outside CI)
make synth-dmd  # the same for the demodulator, or one of its units with DMD_UNIT (outside CI)
make pnr        # layout in six parts: wfec_siso, wfec_vit in two, the rest in three at KMAX 2048 (outside CI)
make gls        # gate-level check of the make synth netlist, or of one layout part with GLS_PART (outside CI)
```

`.ci/run` runs lint, test, elab, ram-map, coverage, formal and mutants. The
tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys,
Icarus Verilog 13, Python 3.11 with NumPy and pytest, and
OpenROAD-flow-scripts with the IHP SG13G2 PDK and its SRAM macros.
`syn/README.md` describes the flow, the per-unit layout and its sizes.

`.ci/run` must finish within 100 minutes on two cores, so a proof task tagged
`long` in its `.sby` file runs only in `make formal-long`. Either target fails
on a task that fails or stays undecided, and `make formal` also names every
task that neither target runs. The mutant runner passes `--fail-fast` to both
top-level suites, so a mutant starts no test after its first failing one, and
a surviving mutant still runs every test of its row.

## Measured results

The engine is not yet a release. Every feature of its specification is built
and tested at the top level, and `make coverage`, `make formal` and
`make mutants` pass, but a release also needs a passing `make pnr`, and the
layout holds it: no run has reached a routed result with the clock met at both
corners. The best layout figures are in the table below and in the known
issues.

| figure | target | measured | make target |
|---|---|---|---|
| eight back-to-back K = 4096 turbo jobs, six iterations, read latency 20 | at most 3.3 cycles per bit (108,134 cycles) | 106,084 cycles, 3.24 cycles per bit | `make test` (`tc_throughput`) |
| turbo fixed point against double-precision log-MAP at FER 1e-2, K = 1658, rate 1/3, 8 iterations, 2,000 frames a point | gap at most 0.3 dB | 0.137 dB (float 0.693 dB, fixed 0.830 dB) | `make accuracy` |
| Viterbi fixed point against exhaustive ML at FER 1e-2, K = 40, 4 passes, 8,000 frames a point | gap at most 0.2 dB | rate 1/2 (561, 753): 0.075 dB, rate 1/3 (557, 663, 711): 0.044 dB | `make accuracy` |
| recovery after an error or abort, to the completion write | within 2,000 cycles | 106 cycles at most at read and write latency 1 (a watchdog expiry in Execute, an abort in Execute behind a job) over descriptor, load and output bus errors, the watchdog in each step and aborts in each step. The stops in Execute these figures time are of TC_DEC jobs at K = 1000 (M = 250), each at one time in its half-iteration; a K = 6144 job aborted in Execute with the completion ring full is timed from the release of the ring. A TC_DEC job stopped in Execute first runs the address stream of its half-iteration to its end and takes up to M + 64 cycles, as the specification states (1,600 at K = 6144); no test here measures that worst case. A write-back ended by its first error takes 22 cycles at write latency 10 (output of 7 and of 64 bursts), 39 (HARQ write-back at K = 6144), 46 (group 9 on the first output word), and 539 at write latency 400 with a second output burst in flight. Each figure runs from the error response, the first beat without strobes, the watchdog expiry or the `ABORT` write (or from the record ahead, if later) to the B handshake of the job's record | `make test` (`builtin_err_*`) |
| K = 512 convolutional job, four passes, Execute step | within 8,804 cycles | 8,756 cycles | `make test` (Viterbi unit testbench) |
| TC_ENC K = 6,144, E = 18,432, alone, admission to completion record | stated, no target | 7,026 cycles | `make test` (`enc_k6144_alone`) |
| line and branch coverage of `rtl/`, both top-level suites, second seeds and unit testbenches | at least 90 % each | 99.5 % of lines, 98.1 % of branch arms (engine 99.8 % and 98.9 %, demodulator 99.3 % and 97.0 %), 191 of 191 functional points hit (142 of the engine, 49 of the demodulator); the code never run is listed with reasons in `doc/coverage.rst` | `make coverage` |
| mutants, every unit of both blocks | each killed, proved equivalent or waived (at most two waived) | engine: 36 rows, 31 killed, 3 proved equivalent (m28, m31, m34), 2 waived (m04, m10), none survived; demodulator: 38 rows (m38 to m77 without m46 and m51), 37 killed, m77 proved equivalent, none waived, none survived. `doc/test_plan.rst` gives the rows by unit and the particular case or check that kills some of them | `make mutants` |
| `formal/vit` 16-state spread check to depth 8 (task `bmc4`), alone | outside CI, which must finish within 100 minutes on two cores | 878 s (759 s of process time). With it `make formal` took 38.5 minutes on two busy cores, and without it 7.3 minutes in `.ci/run` on two cores beside ram-map and coverage. Measured on an earlier tree and not on this one | `make formal-long`, `make formal` |
| CI, `.ci/run` on this machine (8 cores) | about 10 minutes for lint, test and elab, about 40 minutes in all | this RTL in a clean clone with an empty HOME, beside two layout runs on two threads each: lint 9 s, test 211 s, elab 72 s, ram-map 80 s, coverage 535 s, mutants 1,709 s (74 rows: 68 killed, 4 proved equivalent, 2 waived), formal 2,324 s beside them, 2,621 s in all, every target passed | `.ci/run` |
| CI, `.ci/run` pinned to two cores of this machine (`taskset -c 0,1`), other runs beside it, so an upper bound | under 100 minutes | an earlier tree, before the rate de-matcher's skid buffers and their unit testbench, in a clean clone with an empty HOME, beside a layout run on the other six cores: lint 8 s, test 443 s, elab 39 s, ram-map 283 s, coverage 1,036 s, mutants 2,887 s (74 rows: 68 killed, 4 proved equivalent, 2 waived), formal 4,206 s beside them, 4,698 s (78 minutes) in all, every target passed | `.ci/run` |
| whole engine, IHP SG13G2 slow corner, 12.5 ns | no negative setup slack after placement | not measured after placement on this RTL. Synthesized on two threads in 707 s: 335,552 cells (32,169 flops), 9.89 mm2, 82 SRAM macros, worst setup slack +2.148 ns on the synthesized netlist (TNS 0), from `u_iter` into `u_siso` through a buffer with 338 loads that placement repair has not yet split. The global placement of 340,000 cells was not run, because it did not finish in an hour on three threads on an earlier tree. On an earlier tree, placed: -5.183 ns after global placement and repair (TNS -2,245 ns), worst in `wfec_llr_buf`, then `wfec_vit` (-1.502 ns), `wfec_ctrl` (-1.106 ns) and `wfec_ratedm` (-0.356 ns) | `make synth` (synthesis and its timing step) |
| layout per part, slow corner, 12.5 ns | every net routed, no DRC, no negative setup or hold slack at either corner | not met. `vit_rest` passes: routed with no DRC, setup +0.725 ns and hold +0.055 ns at worst. `rest_cd` is routed with no DRC and misses hold at the fast corner by 0.058 ns on one output to another part. `wfec_siso`, `vit_metric` and `rest_ie` did not finish detailed routing and miss setup after global routing, and `rest_rl` stopped in global routing; see known issues | `make pnr`, `make pnr-report` |
| gate-level check of the `make synth` netlist of the RTL before the rate de-matcher's skid buffers | `tc_k40` and `cc_k40` pass; every control output known after reset from X | both tests pass in Verilator with the PDK SRAM models; Icarus from X shows every control output known for 64 cycles after reset. The routed netlists of earlier layouts of `wfec_siso` (`tc_k40`, `tc_m64_m68_m416`) and `rest_cd` (`tc_k40`, `cc_k40`) pass in the engine, each with its reset check | `make gls`, `make gls GLS_PART=<part>` |

The demodulator's figures, against the targets of its plan:

| figure | target | measured | make target |
|---|---|---|---|
| every burst of the top-level cases against the bit-exact model, every LLR byte and report field | bit exact | 65 of 65 cases pass from random initial state (seed 1) | `make test` (`dv/run_dmd_tests.py`) |
| eight channels at R = 8 and four at R = 4, every input cycle valid, back-to-back bursts (4-symbol guards, 64-symbol UWs, 64 to 2,048 data symbols), AXI latency 20, 200,000 cycles | no overrun, no late burst, no lost sample, bit exact | met: 41 and 47 bursts bit exact, no late burst or overrun, `TIME_LO` 200,000 | `make test` (`dmd_throughput_r8`, `dmd_throughput_r4`) |
| the acquisition budget's mix: four channels at R = 4, every input cycle valid, back-to-back bursts of 64 data symbols without pilots (4-symbol guards, 64-symbol UWs, W = 8), AXI latency 20, 200,000 cycles, the descriptor ring refilled while the samples play | no overrun, no late burst, no lost sample, bit exact | met: 368 bursts bit exact (one every 543 cycles on average, against 528 in the budget), no late burst or overrun, `TIME_LO` 200,000 | `make test` (`dmd_throughput_r4_short`) |
| report latency from the input sample that ends the last data symbol, every burst of the three throughput cases | 16 symbol periods plus 8,000 cycles | 1,051 cycles at R = 8, 1,184 cycles at R = 4, 1,397 cycles at R = 4 with 64 data symbols (worst) | `make test` (same cases) |
| history at the mix of the design review (one channel at R = 4, seven at R = 28, windows closing together) | no overrun | met, 24 bursts bit exact; the bound for every mix is in Sample buffer of `doc/dmd_interface.rst` | `make test` (`dmd_history_mix`) |
| acquisition of a 64-symbol UW with W = 8 | at most 384 cycles | 324 cycles (328 with read backpressure) | `make test` (`dv/unit/dmd_acq`) |
| recovery after a bus error, parity error, illegal parameters or abort, to the report | within 2,000 cycles | 35 cycles at most (an abort of a running or acquiring burst); at most 60 for the watchdog and 321 for a parity error in the acquisition's samples (upper bounds); not measurable at the ports for an overrun and for the report buffer's parity (a halt) | `make test` (`dmd_err_*`, `dmd_abort_illegal`, `dmd_abort_running_recovery`) |
| UW detection, 64-symbol UW, W = 8, Es/N0 -1 dB, impairments of the plan, 10,000 bursts and 10,000 noise windows | at most 1e-3 missed and 1e-3 false, starts within half a symbol | 6 missed (6.0e-4), 3 false (3.0e-4), worst start 0.239 symbol; floating point 4 and 6 | `make accuracy-dmd` |
| carrier slips, 2,487 data symbols, pilot blocks of 8 every 120, Es/N0 -0.43 dB, 10,000 bursts | at most 1e-3 of bursts | 3 (3.0e-4), rms phase error 6.3 degrees; floating point 3 | `make accuracy-dmd` |
| carrier slips as above at wider pilot spacings, 2,000 bursts each | none in the plan (its limit of 1e-3 applied to every spacing the descriptor allows) | met at 128 (1 burst); missed at 170, 240, 512 and 1,024, see known issues | `make accuracy-dmd DMD_FIGURE=spacing` |
| coded loss into the turbo model, K = 1658, rate 1/3, 8 iterations, 1,000 frames a point, against ideal LLRs at FER 1e-2 | at most 0.5 dB, and at most 0.2 dB more with both neighbours 10 dB stronger at 1.4 Rs | 0.246 dB; with neighbours -0.038 dB more (within the spread of the two crossings); floating point 0.230 dB and +0.049 dB | `make accuracy-dmd` |
| demodulator alone, IHP SG13G2 slow corner, 12.5 ns | no negative setup slack after placement | not met, and not measured for the whole block, which has not been synthesized. Units alone (cells after synthesis with its buffers, flops, area, worst setup slack on the synthesized netlist, then after global placement and repair): `wfec_dmd_acq` 179,629 cells, 9,102 flops, 2.00 mm2, -3.576 ns, +0.160 ns; `wfec_dmd_mf` 238,059 cells, 12,755 flops, 2.67 mm2, -46.134 ns, +0.019 ns; `wfec_dmd_ddc` 375,390 cells, 15,962 flops, 3.93 mm2, -7.857 ns, -0.235 ns; `wfec_dmd_trk` 143,052 cells, 10,954 flops, 1.75 mm2, -4.857 ns, -8.801 ns; `wfec_dmd_car` 169,399 cells, 8,377 flops, 12 SRAM macros, 3.69 mm2, -90.995 ns, -1.590 ns (TNS -1,377.624 ns). The figures of `ddc` and `trk` were measured on an earlier tree and not on this one, whose RTL registers their failing paths, and those of `car` are open (known issues) | `make synth-dmd DMD_UNIT=<unit> NUM_CORES=2` |

The turbo accuracy run quantizes channel LLRs as round(clip(4 x 2y/sigma^2,
-31, 31)). The same scaling feeds every test case. The accuracy figures were
measured on an earlier tree whose model decoders and accuracy scripts are
those of this tree, and the tests hold the RTL to those decoders bit for bit.
Two runs on different frames gave a Viterbi gap of 0.075 and 0.140 dB at rate
1/2, so it should be read as about 0.1 dB. The completion record's cycle count
of every job is printed in the test logs.

## Known issues

Each line is a miss, a weakness or a part not yet done, with its reason. None
is a known data corruption or hang.

- The layout is not signed off, and `make pnr` fails. It lays the engine out
  in six parts (`syn/README.md`): `wfec_siso` whole, `wfec_vit` as its metric
  array with the best state search (`vit_metric`) and the rest of the unit
  (`vit_rest`), and the rest of the engine at `WFEC_KMAX` = 2048 as `rest_cd`
  (controller and DMA), `rest_rl` (rate de-matcher and LLR buffer) and
  `rest_ie` (turbo sequencer, interleaver and encoders), each with the top
  level's merges into its units. The latest runs used this flow (the hold
  guard, the row cut and the two macro rows of `vit_rest`), five side by side
  on two or three threads each. `rest_rl` ran on the RTL before the rate
  de-matcher's skid buffers, with a trial core utilization of 25 %, and no
  layout has been run on the RTL since those buffers. The figures of
  `make pnr-report` where a run finished, and of the flow's global-route
  report (`5_global_route.rpt`) where it did not, are these.

  | part | cells after floorplan | macros | how far the run got | worst setup slack, slow corner | hold slack, slow and fast |
  |---|---|---|---|---|---|
  | `wfec_siso` | 42,898 | 20 | detailed routing stopped after four hours, 36,968 violations left at its third optimization pass | -0.56 ns after global routing, from `fwd_pos_r` to an input of the window store's SRAM | not timed after routing |
  | `vit_metric` | 66,921 | 0 | detailed routing stopped after four hours, 31,151 violations left at its third optimization pass | -1.42 ns after global routing (TNS -78.6 ns), on the decision outputs `o_dec` | not timed after routing |
  | `vit_rest` | 8,906 (13,008 routed) | 10 | every net routed, no DRC or antenna violation; passes `make pnr-report` | +0.725 ns (fast +3.745 ns) | +0.236 ns, +0.055 ns |
  | `rest_cd` | 47,289 (70,653 routed) | 4 | every net routed, no DRC or antenna violation | +0.017 ns (fast +3.636 ns) | +0.230 ns, -0.058 ns on the output `u_vit_i_wb_job[231]` |
  | `rest_rl` | 47,877 | 24 | global routing still overflowing after four hours of extra iterations, stopped | -3.15 ns after clock-tree synthesis, on the HARQ read beat ready (RTL before the skid buffers) | not timed |
  | `rest_ie` | 57,058 | 1 | detailed routing stopped after four hours, 19,930 violations left at its third optimization pass | -0.51 ns after global routing, from the input `u_siso_o_out_tag[13]` to the register `o_hard_addr` of `u_iter` | not timed after routing |

  `wfec_siso`, `vit_rest`, `rest_cd` and `rest_rl` have had two or more
  attempts, and `vit_metric` and `rest_ie` one each on this RTL. The hold
  guard of 0.5 ns took the fast-corner hold miss of `rest_cd` on its outputs
  from -0.299 ns to -0.058 ns, so the estimated and the extracted clock trees
  of that part differ by about 0.56 ns. A larger guard is the next step.

  The setup misses of `vit_metric` and `rest_ie` lie on paths between
  parts. The decisions `o_dec` of `wfec_vit_metric` are formed from the
  branch metric registers of the group through the add-compare-select without
  a register, and reach the port 7.42 ns after the clock edge against the
  6.0 ns that a port between parts allows. Registering them, with the
  survivor RAM's write address delayed to match, is the proposed fix. In
  `rest_ie` the output tag of `wfec_siso`, which arrives half a period after
  the edge, goes through the sequencer's address logic to a register. The
  miss of `wfec_siso` lies inside the unit, on a path into an SRAM input. None
  of these was changed in this RTL.

  `rest_rl` keeps overflowing in global routing at 25 % utilization, on a die
  of 9 mm2 where the macro placer scattered the 24 macros of the LLR buffer
  over the whole core. Its beat readies now leave `wfec_ratedm` from the skid
  buffers' flops, which removes the paths of its setup miss, but that has not
  been laid out. A floorplan like that of `vit_rest`, with the macros in rows
  whose pin edges face the logic, is the next step.

  Detailed routing sets the length of a run. With five parts side by side on
  eight cores, `rest_cd` spent 3.7 hours in it, and `wfec_siso`,
  `vit_metric` and `rest_ie` had not finished it when they were stopped to
  free the machine. `vit_metric` is larger than the other parts, and a run
  of `make pnr` with its defaults (three parts at a time on three threads
  each) has not been timed.
- The `wfec_siso` layout skips the flow's repair after global routing, because
  that repair stopped with OpenROAD's GRT-0183 fault in the incremental
  router, and keeps a hold margin of 0.35 ns at clock-tree synthesis to make
  up for it.
- `formal/vit` proves the path-metric spread at 8 and 16 states to depths 10
  and 8, not at 256 states, where only the simulation assertions hold it. CI
  runs the 16-state check to depth 7 (task `bmc4_short`) beside the 8-state
  check to depth 10, and depth 8 (task `bmc4` of `wfec_vit_spread`) runs in
  `make formal-long`. The per-level bounds (task `prove3`) run in neither
  target. Induction at 256 states did not finish elaboration, and the
  per-level bounds at 8 and 16 states gave no answer within 10 minutes.
- `formal/ctrl` proves the ring order of descriptor reads and completion
  writes, the phase bit and ring space without a bound (abc pdr). Jobs in
  flight, one record per fetched job, the record index and the 30-cycle abort
  bound are checked to depth 40 with a ring of two entries. The 64-cycle
  completion bound cannot fail within that depth. Halts, the watchdog,
  completion-write errors and larger rings are left out. Both bounds are also
  concurrent assertions checked in every top-level test. In the proof every
  unit, checker and bus client answers within three cycles of its start, and
  the concurrent assertion counts only cycles in which the controller waits
  for nothing (no bus client, unit, checker or firmware). The 30 cycles bound
  the controller's own share, not the time from an `ABORT` to the record; for
  the whole engine that is the specification's M + 64 cycles for a TC_DEC job
  stopped in Execute.
- `formal/siso` proves the inductive step per state row, and its base case
  (zero metrics) is argued rather than run.
- `formal/enc` replaces the LLR buffer by a model that keeps bit 0 of each
  entry with clean parity, so stops on a parity error are not covered, and its
  invariants name registers inside `wfec_enc`.
- The equivalence proof of mutant m28 (`formal/llr_buf`) holds under the rule
  that the execute half does not change in the cycle after an execute read.
  `wfec_llr_buf` asserts that rule in every top-level test, which is a check
  in simulation, not a proof over all users. The proof runs at `WFEC_KMAX` =
  64. It is a SymbiYosys miter, because eqy cannot carry the environment rule.
- There is no toggle or state-transition coverage.
- The small flop queues carry no parity: the DMA's read route queue (4 x 7
  bits), write route and response queues (2 x 14, 2 x 2), the turbo output
  packer's queue (8 x 12), the rate de-matcher's chunk and combine queues
  (5 x 52, 2 x 67), the LLR buffer's load port register (3 x 68 bits, the
  parity bits are formed behind it) and the data in the prefetch queue of the
  RAM FIFO (4 x 67). The DMA's load, HARQ read, output, HARQ write and
  completion buffers do.
- The scenario generator refuses a parity injection on a HARQ job, because
  which of its write requests takes it depends on timing. The HARQ write
  buffer's parity is tested by `builtin_err_inject_hwr`, which arms group 9
  once the output request has ended and so reaches a word in the middle of
  the write-back, and the completion buffer's by `builtin_err_inject_cpl`
  (group 10, halt and restart). Both are followed by jobs that decode
  bit-exactly.
- Turbo jobs with E below Ncb have an error floor from rate matching. The
  circular buffer holds every systematic value ahead of the parity pairs, so
  with rv_start 0 the last steps of each constituent send no parity. At
  K = 256, E = 600 and ARP (253, [15, 139, 27, 151]), 28 bits have no parity
  in either constituent and seven input pairs give codewords two bits apart.
  The decoder then fails on about 1.8 % of frames at 8 dB and on none of 1,000
  at 10 dB, and exact decoding of the same channel values fails in most of
  those frames too (`dv/model/floor_turbo.py`). This follows from the
  specified rate matching, not from the model or the RTL.
- The directed admission tests use turbo descriptors only. The doorbell
  withdrawal in `builtin_ring` was refused at every delay tried, so the
  accepted path is checked only with fetching off.
- A parity error injected into a survivor word is seen only if the last pass's
  traceback reads it, because each pass rewrites the survivor RAM.
- The Viterbi Execute step at K = 512 with four passes has a margin of 48
  cycles on its limit, partly from a four-cycle LLR prologue in every pass.
- The cycle count in the completion record is informative and is not compared
  with any reference.
- The AXI memory model accepts write data before the write address, so a test
  that holds only `AWREADY` does not stall the engine's write data.
- No error test runs at the gate level, because the error tests read names
  inside the units' RTL. `make gls` runs only scenario tests (`tc_k40` and
  `cc_k40` on the whole engine, and those of `syn/README.md` on a layout part).
- A halt's flush reaches the units one cycle after the halt's cause, so a job
  that gets no record can issue one more burst.
- A stop that comes after a TC_DEC or CC_DEC job's output stream has ended
  still lets the rest of its output request be written, up to two bursts from
  the DMA's buffer, because the decoder does not flush a finished stream. The
  specification states it.
- The race campaign (`dv/race_campaign.py`, outside CI) checks watchdog and
  parity-injection records only for a cause that could explain them, because
  their exact cycle cannot be seen at the ports, and accepts either order for
  two causes within two cycles of each other. So a watchdog expiry one cycle
  after a bus error is accepted either way, and no test pins that order. The
  specification does not fix the cycle at which a stop reaches the decoder,
  so the campaign accepts a burst of a stopped TC_DEC or CC_DEC job's output
  request up to five cycles after the stop, or within two cycles of a later
  write response or address handshake. On this tree it ran 15,419 seeds in
  100 minutes and 2,957 more in 20 minutes and found no fault of the design.

Demodulator:

- Timing of the demodulator is not closed, and there is no layout. `make
  synth-dmd` has not run on the whole block, and `wfec_dmd_sbuf`,
  `wfec_dmd_demap`, `wfec_dmd_ctrl` and `wfec_dmd_dma` have not run alone. A
  unit alone is timed against the engine's port delays (3.0 ns in and out),
  which makes its paths from and to ports pessimistic. Those paths are judged
  only in a whole-block run. The flop-to-flop figures below come from
  `report_checks -from [all_registers] -to [all_registers]`, run by hand on
  the `3_4_place_resized` netlist of the same `make synth-dmd` run.
  `wfec_dmd_acq` and `wfec_dmd_mf` meet timing after placement, by +0.160 ns
  (deadline inputs to the scheduler's order bits) and +0.019 ns (coefficient
  register to a filter product). `wfec_dmd_car` fails by -1.590 ns (TNS
  -1,377.624 ns, 1,203 endpoints), worst from the stop input into the output
  stage's state queues. From flop to flop it fails by -0.494 ns in the fit,
  where the products of a cycle are formed behind the channel multiplexers of
  the fit state (lead, pair, frequency and slope products, -0.494 to
  -0.019 ns), and by -0.056 ns in the input stage's UW correlation term. These
  paths are open.
  The figures of `wfec_dmd_ddc` and `wfec_dmd_trk` were measured on an earlier
  tree and have not been measured on this one. There `wfec_dmd_ddc` failed by
  -0.235 ns (TNS -1.948 ns, 18 endpoints) on paths from the gain input through
  the gain shift and the mantissa product, and its worst path from flop to
  flop was +0.462 ns (a mixer product). This RTL registers the gain ahead of
  the lanes. `wfec_dmd_trk` failed by -8.801 ns (TNS -2,306.631 ns) on paths
  through the fetch from the write-index inputs to the read-request outputs,
  and its worst path from flop to flop was -4.613 ns, from the fetch's ask
  counter through the 32-bit written test, the pick and the accept back to the
  counter. This RTL takes that test from a register. The tracker's read
  request goes from its pick to the sample buffer's history test without a
  register, which only a whole-block run can time.
- The UW detection count meets its limit (6 missed in 10,000 bursts) but
  10,000 bursts cannot show a rate below 1e-3 at 95 % confidence (upper bound
  1.18e-3). The threshold for 32- and 48-symbol UWs comes from short runs
  only, and with `THRESHOLD` at its reset value 0 no burst is detected.
- The carrier unit checks the frequency before its first pilot block instead
  of the floating-point study's test of the first block shifted by a whole
  turn, which is heavier in hardware. It slipped 4 of the study's 10,000
  bursts against 2, both within the limit.
- Carrier slips miss the 1e-3 limit for pilot spacings that the descriptor
  allows above 128 data symbols, because the look-ahead falls from 3 blocks
  to 2, 1 and 0 and the UW frequency estimate must carry the phase across a
  whole spacing. At Es/N0 = -0.43 dB with 2,487 data symbols, pilot blocks of
  8 and 2,000 bursts a spacing, the fixed-point model slipped 1 burst at 128
  (look-ahead 3), 10 at 170 (look-ahead 2, 5.0e-3), 91 at 240 (look-ahead 1,
  4.6e-2), 1,604 at 512 and 1,813 at 1,024 (look-ahead 0, 0.80 and 0.91). The
  floating-point receiver with its look-ahead of 3 slipped 1, 3, 36, 508 and
  1,151, and with the look-ahead of the specification 1, 8, 57, 1,598 and
  1,809, so the misses come from the look-ahead that the 512-symbol store
  allows, not from the fixed-point arithmetic (`make accuracy-dmd
  DMD_FIGURE=spacing`).
  The floating-point study's whole-turn test on the first block was not built
  for these spacings, because it settles only the first block's ambiguity and
  the floating-point receiver already misses at 170 and above with three
  blocks of look-ahead.
- The LLR gain is biased low at high Es/N0, because the noise estimate at
  acquisition includes the interference from the off-grid candidate (about
  8.4 dB estimated at 12 dB in one run).
- Recovery within 2,000 cycles is not measured at the ports for an overrun or
  for a parity error in the report queue (which halts the block), and the
  figures for the watchdog and for a parity error in the acquisition's
  samples are upper bounds.
- The report queue holds 20 reports (the dispatch queue and every burst slot)
  in seven 64-word two-port macros, of which 44 words each are unused, because
  4,300 bits exceed the wrappers' flop limit.
- The proof of mutant m77 (`formal/dmd_dma_wr`) holds under the AXI rule that
  no write response comes while the DMA's response queue is empty.
  `wfec_dmd_dma_wr` asserts that rule in every top-level test, which is a
  check in simulation, not a proof over all bus slaves.
- `dmd_desc_reads_ahead` depends on the cycle timing of descriptor fetching.
  Its doorbell sits at 10,800 cycles. On an earlier tree, not measured on this
  one, the case passed with its doorbell up to 11,400 cycles (not at 12,000),
  and mutant m76 failed it from 10,200 cycles on (not at 9,800), so a change
  of fetch timing by more than about 600 cycles needs the doorbell moved.
- The demodulator's proofs (`doc/dmd_formal.rst`) are unbounded for the
  acquisition order, the LLR request ranges and the demapper's requests after
  a stop, and bounded for the sample buffer's hold (depth 30, 8 samples a
  channel), the dispatch queue (depth 24) and the channel slots (depth 30).
  The controller is proved in those two parts, and the report queue and ring
  only by the concurrent assertions of `wfec_dmd_ctrl` in the top-level cases.
- The acquisition scheduler orders deadlines by a signed 32-bit difference.
  The specification allows deadlines within 2^31 of one another, but three or
  more channels spread over that range can then form a cycle with no earliest
  request. The scheduler's proof assumes deadlines within 2^30. By the sample
  buffer's history a waiting deadline lies within 512 samples at R = 256
  (131,072 cycles) of the present, so the cycle cannot arise, but that is an
  argument, not a proof, and the specification keeps the wider bound.
- The `DESC_TAIL` check takes the fetch decision of its own cycle into
  `o_pslverr` without a register, a path from the fetch state to an APB port
  that has not been timed.
- The coverage monitor of the top-level testbench matches a report to the
  descriptor last read from its ring slot, and the block model's report check
  matches reports by ring index. Both hold only while no two bursts in flight
  share a slot. Otherwise a coverage sample can go to the wrong burst. The
  case builder, which decides pass and fail, matches by descriptor number.
- `make coverage` runs the demodulator's cases with seed 1 whatever its
  `--seed`.
- The demodulator's race campaign (`dv/dmd_race_campaign.py`, outside CI) ran
  10,122 seeds for 90 minutes before it drew report write errors, and 3,578
  seeds for 40 minutes with them, the last 1,834 under its present rules. It
  found no fault of the design. About one seed in seven has a report slot that
  answers with an error and so halts the block. The campaign draws no watchdog
  or parity injection, and no slot rewrite in a seed that halts. It accepts
  either outcome for two causes within two cycles, and checks the writes of a
  stopped burst against the sample times rather than by counting write
  addresses. It does not judge an `ABORT` written after a halt, for which the
  specification gives no outcome. The specification does not bound the time
  from a free read slot to the next read address, so a descriptor read issued
  after a halt is accepted up to 8 cycles after the bus frees it, a figure
  taken from the campaign's own runs.
- `dv/run_dmd_tests.py` builds with up to eight jobs and has no option for
  fewer. The job count is part of its build stamp, so it and the demodulator's
  race campaign, which builds with two, rebuild the shared simulator over each
  other when run side by side.
- The model does not predict cycle timing. Outcomes that depend on it (late,
  overrun, abort, watchdog, how many LLR requests a stopped burst wrote) are
  inputs of the burst-level run or accepted as any outcome the specification
  allows.
