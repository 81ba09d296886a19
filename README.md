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
| TC_ENC and CC_ENC with output rate matching | built |
| HARQ soft combining with first-attempt bit and ordered write-back | built |
| CC_DEC: 256-state wrap-around Viterbi decoder | see known issues |
| errors, abort, watchdog, drain limit, fatal halt | built in the controller, partly tested (see known issues) |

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
| eight back-to-back K = 4096 turbo jobs, six iterations, read latency 20 | at most 3.3 cycles per bit (108,134 cycles) | RESULTS_THROUGHPUT | `make test` (`tc_throughput`) |
| turbo fixed point against double-precision log-MAP at FER 1e-2, K = 1658, rate 1/3, 8 iterations, 2,000 frames a point | gap at most 0.3 dB | 0.137 dB (float 0.693 dB, fixed 0.830 dB) | `make accuracy` |
| Viterbi fixed point against exhaustive ML at FER 1e-2, K = 40, 4 passes, 8,000 frames a point | gap at most 0.2 dB | rate 1/2 (561, 753): 0.075 dB, rate 1/3 (557, 663, 711): 0.044 dB | `make accuracy` |

The turbo accuracy run quantizes channel LLRs as round(clip(4 x 2y/sigma^2,
-31, 31)). The same scaling feeds every test case. The Viterbi gap moved
between 0.075 and 0.140 dB at rate 1/2 between two runs on different frames, so
it should be read as about 0.1 dB.

## Known issues

KNOWN_ISSUES
