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

This is release 1.0. Every feature of the specification is built and tested at
the top level, and `make synth`, `make pnr`, `make coverage`, `make formal` and
`make mutants` have run with the results below. The layout did not reach
timing closure or a routed result, and the known issues below say what is left.

| figure | target | measured | make target |
|---|---|---|---|
| eight back-to-back K = 4096 turbo jobs, six iterations, read latency 20 | at most 3.3 cycles per bit (108,134 cycles) | 106,084 cycles, 3.24 cycles per bit | `make test` (`tc_throughput`) |
| turbo fixed point against double-precision log-MAP at FER 1e-2, K = 1658, rate 1/3, 8 iterations, 2,000 frames a point | gap at most 0.3 dB | 0.137 dB (float 0.693 dB, fixed 0.830 dB) | `make accuracy` |
| Viterbi fixed point against exhaustive ML at FER 1e-2, K = 40, 4 passes, 8,000 frames a point | gap at most 0.2 dB | rate 1/2 (561, 753): 0.075 dB, rate 1/3 (557, 663, 711): 0.044 dB | `make accuracy` |
| recovery after an error or abort, to the completion write | within 2,000 cycles | 106 cycles at most over the bus, parity, watchdog and abort cases | `make test` (`builtin_err_*`) |
| K = 512 convolutional job, four passes, Execute step | within 8,804 cycles | 8,756 cycles | `make test` (Viterbi unit testbench) |
| TC_ENC K = 6,144, E = 18,432, alone, admission to completion record | stated, no target | 7,026 cycles (7,025 before the LLR buffer's load port register) | `make test` (`enc_k6144_alone`) |
| line and branch coverage of `rtl/`, both top-level suites, second seeds and unit testbenches | at least 90 % each | 99.5 % of lines, 97.6 % of branch arms (engine 99.7 % and 98.8 %, demodulator 99.2 % and 96.2 %), 142 of 142 functional points hit, all of them in the engine; the code never run is listed with reasons in `doc/coverage.rst` | `make coverage` |
| mutants, every unit | each killed, proved equivalent or waived (at most two waived) | 31 killed, 3 proved equivalent (m28, m31, m34), 2 waived (m04, m10), none survived (m31 and m34 from a rerun of the `wfec_vit` rows, see the CI row) | `make mutants` |
| CI, `.ci/run` on this machine (8 cores) | about 10 minutes for lint, test and elab, about 30 minutes in all | with four layout runs on the machine: lint, test and elab in 174 s, ram-map 73 s, coverage 277 s, mutants 1,269 s, formal 2,324 s beside them, 2,501 s in all. That run failed on the proofs of m31 and m34, whose miters lacked the output client's new parity input; with the miters fixed, `make mutants MUTANT_UNITS=wfec_vit` proved both and killed m33 and m35 | `.ci/run` |
| whole engine, IHP SG13G2 slow corner, 12.5 ns | no negative setup slack after placement | release RTL synthesized: 343,197 cells, 9.95 mm2, 82 SRAM macros. Placed run, on the RTL before the Viterbi group select and the DMA write-buffer parity: +2.618 ns on the synthesized netlist, -5.183 ns after global placement and repair (TNS -2,245 ns), worst in `wfec_llr_buf` (-5.183 ns), then `wfec_vit` (-1.502 ns, before its change), `wfec_ctrl` (-1.106 ns) and `wfec_ratedm` (-0.356 ns); every other unit +0.36 ns or better | `make synth` |
| layout per unit, slow corner, 12.5 ns | every net routed, no DRC, no negative setup or hold slack at either corner | not completed, see known issues. Worst setup slack after placement, clock-tree synthesis and global routing: `wfec_vit` +1.52, +1.48 ns; `wfec_siso` +2.40, +0.42, +0.36 ns; the rest at `WFEC_KMAX` 2048 -3.34, -1.19 ns | `make pnr` |
| gate-level check of the release RTL's `make synth` netlist | `tc_k40` and `cc_k40` pass; every control output known after reset from X | both tests pass in Verilator with the PDK SRAM models; Icarus from X shows every control output known for 64 cycles after reset | `make gls` |

The turbo accuracy run quantizes channel LLRs as round(clip(4 x 2y/sigma^2,
-31, 31)). The same scaling feeds every test case. The accuracy figures were
measured before this release and the decoders of the model have not changed
since. The Viterbi gap moved between 0.075 and 0.140 dB at rate 1/2 between
two runs on different frames, so it should be read as about 0.1 dB. The
completion record's cycle count of every job is printed in the test logs.

## Known issues

Each line is a miss, a weakness or a part not yet done, with its reason. None
is a known data corruption or hang.

- The layout has not been completed and the engine does not yet meet 80 MHz
  after placement. `make pnr` lays out `wfec_vit` alone, `wfec_siso` alone and
  the rest at `WFEC_KMAX` = 2048. Two attempts were made, and no run reached
  the end of detailed routing within the time given to it, so routed figures,
  DRC counts and the fast-corner hold slack are not known. The best figures,
  worst setup slack at the slow corner:

  | run | after placement | after clock-tree synthesis | after global routing | last stage reached |
  |---|---|---|---|---|
  | `wfec_vit`, release RTL | +1.52 ns | +1.48 ns | not reached | global routing |
  | `wfec_vit`, RTL before the group select a cycle ahead | -0.41 ns | +0.03 ns | +0.01 ns | detailed routing, 10 % of the first pass |
  | `wfec_siso` | +2.40 ns | +0.42 ns | +0.36 ns, without the repair after global routing | detailed routing, 50 % of the first pass |
  | rest, `WFEC_KMAX` 2048 | -3.34 ns | -1.19 ns (TNS -74.5 ns) | not reached | global routing |

  The miss of the rest was in `wfec_llr_buf`. Its worst path after placement
  ran from a read register of one buffer half through the read parity check
  and the write-data logic to the data input of a macro in the other half
  (38 cells, buffers included). The whole-engine placement of `make synth`
  showed the same unit worst, from `port_half_r` to a macro input (-5.183 ns,
  26 logic levels), ahead of `wfec_ctrl` (-1.106 ns) and `wfec_ratedm`
  (-0.356 ns). That placement ran on the RTL before this release's Viterbi and
  DMA changes, where `wfec_vit` still had -1.502 ns. The LLR buffer now
  registers its load port request ahead of the half multiplexers, the rate
  de-matcher's stop withdraws requests at that register, and the controller
  decodes the `ABORT` write and APB reads in the setup phase
  (`doc/architecture.rst`). `tc_throughput` is unchanged at 106,084 cycles.
  Neither `make synth` nor `make pnr` has been run on this RTL; the changes
  were judged on the units alone, synthesized with Yosys and placed roughly
  with OpenROAD (global placement and buffering, no timing-driven steps), whose
  slack is far below the flow's and serves only to compare versions. The rate
  de-matcher's remaining worst path runs from its group register through the
  combining buffers' merge logic and the group handshake to its counters.
- The `wfec_siso` layout skips the flow's repair after global routing, because
  that repair stopped with OpenROAD's GRT-0183 fault in the incremental
  router.
- `formal/vit` proves the path-metric spread at 8 and 16 states to depths 10
  and 8, not at 256 states, where only the simulation assertions hold it.
  Induction at 256 states did not finish elaboration, and the per-level
  bounds at 8 and 16 states gave no answer within 10 minutes. Since the group
  metrics are selected a cycle ahead, its depth-8 task takes about 2.4 times
  as long as before.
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
- There is no toggle or state-transition coverage.
- The small flop queues carry no parity: the DMA's read route queue (4 x 7
  bits), write route and response queues (2 x 14, 2 x 2), the turbo output
  packer's queue (8 x 12), the rate de-matcher's chunk and combine queues
  (5 x 52, 2 x 67), the LLR buffer's load port register (3 x 68 bits, the
  parity bits are formed behind it) and the data in the prefetch queue of the
  RAM FIFO (4 x 67). The DMA's load, HARQ read, output, HARQ write and
  completion buffers do.
- A parity error in the HARQ write buffer and in the completion buffer has no
  top-level test. `ERR_INJECT` cannot arm the completion buffer, and the
  scenario generator refuses an injection on a HARQ job, because which of its
  write requests takes it depends on timing. A write-buffer injection is
  always taken by the first beat of a request, so the case where earlier beats
  are written is checked only in the model.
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
