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
| `dv/tb/` | top-level testbench (APB tasks, AXI memory model, scoreboard, cover points) |
| `dv/tests/cases/` | test cases written for this project |
| `dv/unit/` | unit testbenches |
| `dv/mutants/` | mutant table and runner (deliberate test bugs) |
| `formal/` | SymbiYosys proofs, including the equivalence proofs of three mutants |
| `syn/` | OpenROAD flow configuration, constraints, power grid and the gate-level check |
| `doc/` | specification and design documents |
| `sw/` | register header |

## Running

```
make test       # model self-tests, top-level suite and unit testbenches (the CI test command)
make lint       # Verilator -Wall and slang on rtl/wfec.f
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make ram-map    # RAM wrappers and RAM FIFO against their model, flop and macro bodies
make coverage   # line, branch and functional coverage over rtl/
make formal     # SymbiYosys proofs
make mutants    # every unit's mutants (deliberate test bugs) against their tests or proofs
make accuracy   # turbo and Viterbi accuracy against floating-point decoders
make synth      # whole engine: synthesis, global placement and slow-corner timing (outside CI)
make pnr        # layout per unit: wfec_vit, wfec_siso, the rest at KMAX 2048 (outside CI)
make gls        # gate-level check of the make synth netlist (outside CI)
```

`.ci/run` runs lint, test, elab, ram-map, coverage, formal and mutants. The
tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys,
Icarus Verilog 13, Python 3.11 with NumPy and pytest, and
OpenROAD-flow-scripts with the IHP SG13G2 PDK and its SRAM macros.
`syn/README.md` describes the flow, the per-unit layout and its sizes.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| eight back-to-back K = 4096 turbo jobs, six iterations, read latency 20 | at most 3.3 cycles per bit (108,134 cycles) | 106,084 cycles, 3.24 cycles per bit | `make test` (`tc_throughput`) |
| turbo fixed point against double-precision log-MAP at FER 1e-2, K = 1658, rate 1/3, 8 iterations, 2,000 frames a point | gap at most 0.3 dB | 0.137 dB (float 0.693 dB, fixed 0.830 dB) | `make accuracy` |
| Viterbi fixed point against exhaustive ML at FER 1e-2, K = 40, 4 passes, 8,000 frames a point | gap at most 0.2 dB | rate 1/2 (561, 753): 0.075 dB, rate 1/3 (557, 663, 711): 0.044 dB | `make accuracy` |
| recovery after an error or abort, to the completion write | within 2,000 cycles | 106 cycles at most over the bus, parity, watchdog and abort cases | `make test` (`builtin_err_*`) |
| K = 512 convolutional job, four passes, Execute step | within 8,804 cycles | 8,756 cycles | `make test` (Viterbi unit testbench) |
| TC_ENC K = 6,144, E = 18,432, alone, admission to completion record | stated, no target | 7,025 cycles | `make test` (`enc_k6144_alone`) |
| line and branch coverage of `rtl/`, top-level suite, second seeds and unit testbenches | at least 90 % each | 99.4 % of lines, 98.3 % of branch arms, 139 of 142 functional points hit, the rest listed with reasons in `doc/coverage.rst` | `make coverage` |
| mutants, every unit | each killed, proved equivalent or waived (at most two waived) | 31 killed, 3 proved equivalent (m28, m31, m34), 2 waived (m04, m10), none survived | `make mutants` |
| CI, `.ci/run` on this machine (8 cores) | about 10 minutes for lint, test and elab, about 30 minutes in all | lint, test and elab in 160 s, everything in 1,127 s (18.8 minutes), with a layout run using 4 of the 8 cores | `.ci/run` |
| whole engine, synthesized netlist, IHP SG13G2 slow corner | no negative setup slack at 12.5 ns after placement | 350,664 cells, 9.65 mm2, 82 SRAM macros; before placement -363.5 ns in `wfec_vit` from unbuffered fanout (2,985 loads), +2.6 ns or better in every unit but `wfec_vit`, `wfec_ctrl` (-38.7 ns) and `wfec_llr_buf` (-38.3 ns); after placement not measured (known issues) | `make synth` |
| `wfec_vit` alone, slow corner, 12.5 ns | no negative setup or hold slack | after placement and buffering +0.226 ns, after clock-tree synthesis +0.10 ns with no hold violation, after global-route repair +0.040 ns; the run ended in detailed routing before it finished | `make pnr` (`PNR_UNITS=vit`) |
| gate-level check of the full-size `make synth` netlist | `tc_k40` and `cc_k40` pass; every control output known after reset from X | both tests pass in Verilator with the PDK SRAM models; Icarus from X shows every control output known for 64 cycles after reset | `make gls` |

The turbo accuracy run quantizes channel LLRs as round(clip(4 x 2y/sigma^2,
-31, 31)). The same scaling feeds every test case. The accuracy figures were
measured before this release and the decoders of the model have not changed
since. The Viterbi gap moved between 0.075 and 0.140 dB at rate 1/2 between
two runs on different frames, so it should be read as about 0.1 dB. The
completion record's cycle count of every job is printed in the test logs.

## Known issues

Each line is a miss, a weakness or a part not yet done, with its reason. None
is a known data corruption or hang.

- The layout flow has not completed. `make pnr` is set up for `wfec_vit` alone,
  `wfec_siso` alone and the rest at `WFEC_KMAX` = 2048. The one `wfec_vit` run
  had +0.040 ns of setup slack at the slow corner after global-route repair
  and ended in detailed routing before it finished, at the same moment as the
  whole-engine placement below. The cause was not established. Its routed
  figures, DRC count and fast-corner hold are not known. `wfec_siso` and the
  rest have not been laid out. Release 1.0 waits for these runs.
- Timing of the whole engine at 80 MHz is not known after placement. The one
  `make synth` run of this RTL ended in global placement before it finished
  (the flow reports the process as killed), so only the pre-placement figure
  of -363.5 ns exists. That figure comes from unbuffered
  fanout in `wfec_vit` (`group_r` with 1,471 loads driving a 2,985-load decode
  net), which placement buffers: `wfec_vit` alone reaches +0.226 ns after
  placement. `wfec_vit` has little margin. Its limiting path runs from
  `group_r` through the metric-select multiplexers to the ACS registers (21
  logic levels), and one run with placement parasitics on the post-CTS netlist
  gave -0.016 ns to `o_buf_req`. Registering the selected metric group one
  cycle ahead of the ACS, and `o_buf_req`, would add margin. Worst hold slack
  with ideal clocks is -0.77 ns in `wfec_siso` before clock-tree synthesis.
- `formal/vit` proves the path-metric spread at 8 and 16 states to depths 10
  and 8, not at 256 states, where only the simulation assertions hold it.
  Induction at 256 states did not finish elaboration, and the per-level
  bounds at 8 and 16 states gave no answer within 10 minutes.
- `formal/ctrl` proves the ring order of descriptor reads and completion
  writes, the phase bit and ring space without a bound (abc pdr). Jobs in
  flight, one record per fetched job, the record index and the 30-cycle abort
  bound are checked to depth 40 with a ring of two entries. The 64-cycle
  completion bound cannot fail within that depth. Halts, the watchdog,
  completion-write errors and larger rings are left out. Both bounds are also
  concurrent assertions checked in every top-level test.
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
- Three cover points are not hit: an abort during admission, a drain limit
  that expires while a descriptor read hangs, and a HARQ write-back stopped
  before its first request (`doc/coverage.rst`). There is no toggle or
  state-transition coverage.
- A parity error in the DMA read buffers is carried to the rate de-matcher as
  an error beat with an OKAY or EXOKAY response, a code that no AXI error
  response can take. The output and HARQ write FIFOs (16 words of 64 bits each)
  are flop FIFOs without parity.
- A HARQ write error on the second attempt of one block in the same buffer is
  not tested, because the testbench's error ranges hold for a whole case.
- The model's turbo decoder leaves one bit wrong at 8 dB for K = 256, E = 600,
  rv_start 0 and ARP (253, [15, 139, 27, 151]) at 4, 8 and 15 iterations. It
  was seen while choosing test parameters and has not been investigated.
- `dv/tb/wfec_tb_directed.sv` has 828 lines and has not been split.
- A parity error injected into a survivor word is seen only if the last pass's
  traceback reads it, because each pass rewrites the survivor RAM.
- The Viterbi Execute step at K = 512 with four passes has a margin of 48
  cycles on its limit, partly from a four-cycle LLR prologue in every pass.
- The cycle count in the completion record is informative and is not compared
  with any reference.
