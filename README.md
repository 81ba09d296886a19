# Wapakoneta-FEC

Wapakoneta-FEC is a tail-biting channel codec engine for a regenerative payload
ASIC on IHP SG13G2 at 80 MHz. It decodes and encodes an eight-state turbo code
with run-time ARP interleaving for blocks of 40 to 6,144 bits, and a 256-state
tail-biting convolutional code. Firmware places 32-byte descriptors in a ring in
system memory and rings an APB doorbell. The engine fetches descriptors over its
AXI4 master, runs each job and writes a 16-byte completion to a second ring, in
ring order, with a level interrupt.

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

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `wfec.f` file list, lint waivers |
| `dv/model/` | bit-exact Python reference model, scenario generator, accuracy runs |
| `dv/tb/` | top-level testbench (APB tasks, AXI memory model, scoreboard) |
| `dv/tests/cases/` | test cases written for this project |
| `dv/unit/` | unit testbenches |
| `dv/mutants/` | mutant table and runner (deliberate test bugs) |
| `formal/` | SymbiYosys proofs |
| `syn/` | OpenROAD flow configuration and constraints |
| `doc/` | specification and design documents |
| `sw/` | register header |

## Running

```
make test       # top-level and unit testbenches (the CI test command)
make lint       # Verilator -Wall and slang on rtl/wfec.f
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make formal     # SymbiYosys proofs
make coverage   # line and branch coverage of the RTL under the top-level tests
make model-test # reference model self-tests (also run by make test)
make mutants    # mutant runs for the units listed in the Makefile
make accuracy   # turbo and Viterbi accuracy against floating-point decoders
make synth      # synthesis and slow-corner timing (outside CI)
```

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys,
Python 3.11 with NumPy and pytest, and OpenROAD-flow-scripts with the IHP
SG13G2 PDK.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| eight back-to-back K = 4096 turbo jobs, six iterations, read latency 20 | at most 3.3 cycles per bit (108,134 cycles) | 106,084 cycles, 3.24 cycles per bit | `make test` (`tc_throughput`) |
| turbo fixed point against double-precision log-MAP at FER 1e-2, K = 1658, rate 1/3, 8 iterations, 2,000 frames a point | gap at most 0.3 dB | 0.137 dB (float 0.693 dB, fixed 0.830 dB) | `make accuracy` |
| Viterbi fixed point against exhaustive ML at FER 1e-2, K = 40, 4 passes, 8,000 frames a point | gap at most 0.2 dB | rate 1/2 (561, 753): 0.075 dB, rate 1/3 (557, 663, 711): 0.044 dB | `make accuracy` |
| recovery after an error or abort, to the completion write | within 2,000 cycles | 106 cycles at most over the bus, parity, watchdog and abort cases | `make test` (`builtin_err_*`) |
| K = 512 convolutional job, four passes, Execute step | within 8,804 cycles | 8,756 cycles | `make test` (Viterbi unit testbench) |
| TC_ENC K = 6,144, E = 18,432, alone, admission to completion record | stated, no target | 7,025 cycles | `make test` (`enc_k6144_alone`) |
| line coverage of `rtl/` under the top-level tests | at least 90% | 98.3% of lines, 96.0% of branch arms | `make coverage` |
| synthesis, IHP SG13G2 slow corner, before placement | no negative setup slack at 12.5 ns | worst slack -97.7 ns in `wfec_siso`, +3.4 ns or better in every other unit, 560,597 cells, 12.11 mm2 with 65 SRAM macros | `make synth` |

The turbo accuracy run quantizes channel LLRs as round(clip(4 x 2y/sigma^2,
-31, 31)). The same scaling feeds every test case. The Viterbi gap moved
between 0.075 and 0.140 dB at rate 1/2 between two runs on different frames, so
it should be read as about 0.1 dB. The completion record's cycle count of every
job is printed in the test logs.

## Known issues

Each line is a miss, a weakness or a part not yet done, with its reason.

- Timing is not closed at 80 MHz. The enable of the MAP processors' tag store
  drives 3,232 flops through one unbuffered net, which gives -97.7 ns before
  placement (`make synth`). Worst hold slack is -0.70 ns with ideal clocks.
  Placement, clock-tree synthesis and `make pnr` have not been run.
- `wfec_siso` takes 281,000 cells and 31,000 flops because its window stores are
  arrays under 4,096 bits, which the flow builds from flops. `wfec_dma` holds
  about 9,300 flops of FIFOs. Both should move to SRAM macros.
- The proofs are partly bounded. `formal/enc` runs to depth 36, which covers
  convolutional jobs and turbo jobs at Kn = 16 but not complete runs at larger
  Kn. `formal/vit` proves the spread at 8 and 16 states to depths 10 and 8,
  not at 256 states, where only the simulation assertions hold it.
  `formal/siso` proves the inductive step per state row, and its base case
  (zero metrics) is argued rather than run.
  `formal/ctrl` checks one in-order completion per fetched descriptor and an
  abort bound of 30 cycles by bounded model checking to depth 36 with a ring
  of two entries. Its unbounded task did not finish, and the abort bound has
  no concurrent SVA counterpart in Verilator yet.
- Coverage is measured with one seed and without the unit testbenches. There
  is no toggle or state-transition coverage. The uncovered lines are mostly
  stop paths of the encoder and Viterbi units and bus errors on the HARQ read
  (`doc/coverage.rst`).
- Several RTL files pass 600 lines including declarations and assertions
  (`wfec_ratedm` 863, `wfec_ratedm_out` 700, `wfec_ctrl` 689, `wfec_dma` 684,
  `wfec_iter` 635, `wfec_enc` 618, `wfec_siso` 606), and `dv/tb/wfec_tb_err.sv`
  has about 1,260 lines. They have not been split yet.
- The state enums of the controller, DMA and stage units are declared inside
  their modules rather than in `wfec_pkg`.
- The Viterbi Execute step at K = 512 with four passes has a margin of 48
  cycles on its limit, partly from a four-cycle LLR prologue in every pass.
- A parity error injected into a survivor word is seen only if the last pass's
  traceback reads it, because each pass rewrites the survivor RAM.
- The cycle count in the completion record is informative and is not compared
  with any reference.
- The mutant run leaves survivors in two units, so their rows are not yet in
  CI's mutant run. In `wfec_llr_buf`, m28 (the read-half delay taken one cycle
  short) cannot change any result, because the execute half never changes
  while a read is in flight. Only two mutants may be waived, and m04 and m10
  already are, so it needs an equivalence proof. In `wfec_vit`,
  m31 (response code held at zero) and m34 (beat index one bit wider) survive
  the Viterbi unit testbench and need a test or a proof. The other seven
  units' mutants run in CI, each against the tests that killed it in a full
  run of the suite.
- CI runs lint, test, elab, the RAM mapping check, coverage, formal and the
  mutants, which takes well over the half hour aimed at, mostly in Verilator
  builds of the top-level testbench for each mutant and in `formal/enc`.
