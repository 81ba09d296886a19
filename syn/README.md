# Synthesis and layout

The engine is built with OpenROAD-flow-scripts on the IHP SG13G2 platform from one design
configuration (`config.mk`) and one constraint file (`constraint.sdc`). The make variable
`WFEC_PNR` selects the design.

| `WFEC_PNR` | Top module | Flow nickname | Use |
|---|---|---|---|
| empty | `wfec_top` | `wfec` | `make synth`, whole engine, one module per top-level instance |
| `vit_metric` | `wfec_vit_metric` | `wfec_vit_metric` | `make pnr`, the Viterbi unit's metric array and best state search |
| `vit_rest_synth` | `wfec_vit` | `wfec_vit_rest_synth` | synthesis of the Viterbi unit with `wfec_vit_metric` a black box |
| `vit_rest` | `wfec_vit` | `wfec_vit_rest` | `make pnr`, the rest of the Viterbi unit (control, survivor RAM, traceback, write-back) |
| `siso` | `wfec_siso` | `wfec_siso` | `make pnr`, MAP processors alone |
| `rest_cd_synth`, `rest_rl_synth`, `rest_ie_synth` | `wfec_top` | `wfec_` and `WFEC_PNR` | synthesis of one part of the rest, every other unit a black box |
| `rest_cd`, `rest_rl`, `rest_ie` | `wfec_top` | `wfec_` and `WFEC_PNR` | `make pnr`, layout of one part of the rest from its cut netlist |
| `dmd` | `wfec_dmd_top` | `wfec_dmd` | `make synth-dmd`, whole demodulator, one module per top-level instance |
| `dmd_<unit>` | `wfec_dmd_<unit>` | `wfec_dmd_<unit>` | `make synth-dmd DMD_UNIT=<unit>`, one demodulator unit alone |

Detailed routing is the longest stage of a layout run. With five parts side by side on eight
cores, two or three threads each, `rest_cd` (47,289 cells after the floorplan) spent 3.7 hours in
it. `wfec_siso` (42,898 cells, 20 macros) is laid out whole. `wfec_vit`
(75,420 cells and 10 macros, measured whole on an earlier tree and not on this one) is split
between its metric array with the best state search (`wfec_vit_metric`) and the rest of the
unit. The metric array's wide buses (every state's metric and start tag) stay inside
`wfec_vit_metric`, so the cut carries only the step controls, the branch metric inputs, 64
decision bits and the search result.

The rest of the engine is laid out in three parts, split at the top level's instances:

| part | units |
|---|---|
| `rest_cd` | `wfec_ctrl`, `wfec_dma`, `wfec_out_merge`, `wfec_inject_merge` |
| `rest_rl` | `wfec_ratedm`, `wfec_llr_buf`, `wfec_exec_merge` |
| `rest_ie` | `wfec_iter`, `wfec_arp`, `wfec_gen_sel`, `wfec_enc` |

`wfec_top` holds only wiring and constants. Its merges are units of their own, each in the part of
the unit it feeds: the output streams of the sequencer, the Viterbi unit and the rate de-matcher
into the DMA (`wfec_out_merge`), the injection flags into the controller (`wfec_inject_merge`),
the execute requests into the LLR buffer (`wfec_exec_merge`) and the generator start selection
into the interleaver (`wfec_gen_sel`).

Each part is synthesized from `wfec_top` with every unit outside it a black box. `cut.tcl`
removes the black boxes from the synthesized netlist of the part's top and brings each of their
pins out as a port named after the instance and pin (for example `u_vit_o_done`), so that every
part is timed against the same port delays as the units laid out whole. `vit_rest` is cut the
same way from `wfec_vit`.

A net of the top can join the pins of two units cut out, or a block port and such a pin (for
example `u_ctrl_o_exec_start` to `u_vit_i_start` in `rest_ie`). In the part it would be a wire from
an input port to an output port. `cut.tcl` drops every output port that such a wire drives, or only
the bits it drives when the part's logic drives the others (the dropped bits are then left undriven
in the part, and the timing reports count them as unconstrained endpoints, 69 in `rest_ie` and 54
in `rest_rl`), and lists each join in `1_2_cut_joins.txt` beside the cut netlist, one a line,
output first. A name without an index stands for the whole port. These joins are wired between the
other parts when the engine is assembled, so they belong to no part. An output driven by a constant
stays, because it starts no path and the part that reads it may need the value. The input ports
stay as well, even those whose loads were all dropped. The cut fails if an output port is still
driven by an input port, or if a cell input has lost its driver.

The parts of the rest are built at `WFEC_KMAX` = 2048 instead of 6144, which gives 512 symbol
positions per lane (MMAX) and 64 LLR words. The LLR buffer (64 words of 224 bits) and the
extrinsic RAM (512 words of 32 bits) still map to SRAM macros. The hard-decision RAMs (64 words of
40 bits) fall under the wrappers' 4,096-bit limit and are built from flops.

`make pnr` prints each part's cell count after the floorplan (synthesis buffers removed, tap cells
and macros not counted) before its long stages. The parts made by a cut have these figures, the
ports counting the clock and the reset and the joins counted in bits.

| part | cells after floorplan | macros | ports | joins dropped |
|---|---|---|---|---|
| `rest_cd` | 47,289 | 4 | 8,583 | 6,146 |
| `rest_rl` | 47,877 | 24 | 7,382 | 3,399 |
| `rest_ie` | 57,058 | 1 | 7,324 | 5,776 |
| `vit_rest` | 8,906 | 10 | 2,378 | 0 |

The ports and joins of `rest_ie` were counted on an earlier tree and have not been counted
again on this one.

## Constraints

| Figure | Value |
|---|---|
| clock `core_clock` on `i_clk` | 12.5 ns |
| clock uncertainty, setup and hold | 0.25 ns, 0.10 ns |
| driving cell of every input | `sg13g2_buf_4` |
| load on every output | 0.010 pF |
| block ports, input delay, max and min | 3.0 ns, 0.5 ns |
| block ports, output delay, max and min | 3.0 ns, 0.5 ns |
| ports between parts, input delay, max and min | 6.25 ns, 1.0 ns |
| ports between parts, output delay, max and min | 6.25 ns, -1.0 ns |
| corners | slow (1.08 V, 125 C), fast (1.32 V, -40 C; SRAM -55 C) |
| hold repair margin | 0.2 ns (0.3 ns for `rest_cd`, 0.35 ns for `wfec_siso`) |
| hold guard of the repair on ports between parts, outputs | 0.5 ns |

The block ports (APB, AXI and `o_irq`) are met by the integration. A port between parts is
every port of `wfec_siso` and `wfec_vit_metric`, every port of the rest of `wfec_vit`, and every
port that `cut.tcl` makes from the pin of a unit cut out, apart from the clock and the reset. Its
input and output delays add up to the period. The driving part must bring the signal out within
half the period (6.25 ns) of the clock edge at its clock pin and hold it for 1.0 ns after the
edge, and the receiving part is timed with the same figures. The hold figure spares the
receiving part most of the delay cells that a smaller figure would need at its inputs. The
driving part meets it with its own clock tree where the tree is long enough and with delay cells
at its outputs where it is not. The routed `wfec_siso` reaches some output registers 0.69 ns
after the edge at the fast corner, and about 2 ns after it at the slow corner. The delays are
taken from the clock edge at the part's clock pin, so a part's own clock tree counts against its
outputs and for its inputs, as it does in the assembled engine.

A path from a register of one part to a register of another therefore meets the period in the
assembled engine when both parts pass. A path that runs through a part without a register, from an
input that comes from another part to an output that goes to another part, is timed in that part
against 12.5 ns of port delay, so it fails there and cannot hide. No unit has such a path: every
unit output that goes to another part is decided by the unit's registers and by inputs from its
own part. The top level's gates are merge modules, each in the part of the unit it feeds, and
`wfec_top` itself holds only instances and wires. A gate added to `wfec_top` would be built into
each of the three parts of the rest, so it must go into a merge module instead.

Two conditions are not checked by any run. The clock trees of the parts are built apart, so the
skew between the clock pins of two parts must stay within the clock uncertainty (0.25 ns for
setup, 0.10 ns for hold). The wire between two parts belongs to neither run and is not timed.

The repair of a layout run times its outputs to other parts against a hold figure 0.5 ns larger
than the check (`WFEC_HOLD_GUARD` in `config.mk`, read by `constraint.sdc`). The clock tree that
the repair times on estimated parasitics reaches the output registers about 0.5 ns later at the
fast corner than the extracted tree of the routed design does. Paths between registers of one
part do not see that difference, because both ends sit on the same tree, but an output's hold
depends on the whole latency. `pnr_sta.tcl` reads `constraint.sdc` without the guard, so a part
is judged by the figures of the table above.

The layout runs carry no timing exception. The `wfec_siso` run skips the flow's
repair after global routing (`SKIP_INCREMENTAL_REPAIR`), because that repair
stopped with GRT-0183 (heap underflow during 3D maze routing), a fault of the
installed OpenROAD's incremental router. Its timing after routing is reported
without that repair. The report of the synthesized netlist in `sta.tcl`
also times the data paths with a false path from `i_rst_n`, because the reset net is still
unbuffered at that point. That exception is never read by a layout run.

## Floorplan and power

The core is sized for 40 % utilization, macros included, and keeps 20 um from the die edge
for the platform's power ring. `vit_rest`, which is mostly macros and has 2,378 ports, is sized
for 25 %.

The SRAM macros bring every signal pin out along one short edge. The macro placer stacked the ten
survivor RAM macros of `vit_rest` in columns, two of them pin edge to pin edge across a 40 um
channel that could not carry both sets of nets out, and global routing overflowed there.
`macro_rows.tcl` therefore places them after the macro placer in two rows at the lower and upper
core edges, the lower row mirrored, so that every pin edge faces the logic in the middle. The
ports of `vit_rest` keep the pin placer's default spacing and stay off the edges that the rows
cover.

Macros are placed by the flow's macro placer with a halo of 20 um. The SRAM macros bring their
pins out along one long edge, and stacked macros route those pins' nets through the halo between
them, so `wfec_siso` and `rest_rl` keep 50 um above and below each macro.

`pdn.tcl` is the platform grid plus a macro grid. The rails of the cell rows reach the grid only
where a TopMetal1 stripe crosses them (75.6 um pitch), so `tapcell.tcl` removes every row
segment shorter than 78 um. Such a segment, left between two macros, was filled with cells whose
rails had no connection to VSS (PSM-0069 in the final report of `wfec_siso`). The SRAM macros
bring `VDD!`, `VDDARRAY!` and `VSS!` out as full-height Metal4 straps, which horizontal Metal5
stripes (2 um wide, 20 um pitch) join and connect to the TopMetal1 stripes of the core grid.
Both macro supplies are tied to `VDD`.

## Reading the results

`make pnr` lays out the parts of `PNR_UNITS` (all six by default), `PNR_JOBS` at a time (3) with
`PNR_CORES` threads each (3), and then runs `scripts/pnr_report.py`, which fails when a part
misses or its run stopped. `make pnr-part PNR_PART=<part>` runs one part without the report.
Each part's flow output goes to `build/syn/pnr_<part>.log`. A run that is started by hand or
still going is read with `make pnr-report PNR_UNITS=vit_rest`. The report needs the timing log that `pnr_sta.tcl` writes after
the final stage and the router's DRC report, and fails when either, or a section of either, is
missing. `pnr_sta.tcl` reads `constraint.sdc` again over the flow's final constraints, so a
routed part is judged by the constraints as they stand.

`make synth` prints cells, flops, macros and area per top-level instance, the worst setup slack
at the slow corner of the synthesized netlist and after global placement with the flow's design
repair (`3_4_place_resized`), and every net with over 500 loads.

`make synth-dmd` runs the same steps and prints the same report for the demodulator, which is
built from `rtl/wfec_dmd.f` with the engine's platform, SRAM macros, constraints, corners and hold
margin. With `DMD_UNIT` set (for example `make synth-dmd DMD_UNIT=acq`) it builds that unit
alone, flattened. Its report then has one row for the unit, followed by the endpoint counts and
worst slacks of each submodule instance and of the unit's own registers (`top`). With
`DMD_STOP=synth` the run ends after the timing of the synthesized netlist, and the report says that
placement was not run. Both targets take `NUM_CORES`.

`make gls` flattens the netlist of `make synth` with the cells' Liberty functions and runs the
top-level tests `tc_k40` and `cc_k40` on it in Verilator with the PDK's SRAM models, through the
wrapper `gls/wfec_top.sv`. The same make target then simulates the reset from x in Icarus on the
PDK's cell models and requires `o_irq`, the AXI valids and readies, `o_pready` and `o_pslverr` to
be known for 64 cycles after reset.

The testbench is built for the gate level with `WFEC_GLS` defined, which leaves out its error
tests (`builtin_err_*`) because they read registers and nets inside the units by hierarchical
name. An error test asked for in such a build stops with `$fatal`.

With `GLS_PART` set to a part of `config.mk` (for example `make gls GLS_PART=siso`), `gls/part.py`
checks that part's netlist in the engine instead. The netlist is the part's `6_final.v` from `make
pnr` unless `GLS_NETLIST` names another, such as a synthesized or cut netlist. Its fill, decap and
antenna cells are removed before it is flattened with the Liberty functions. A wrapper under the
part's module name, written at build time, takes the place of the part's RTL. It connects the
netlist and, for a cut part, the RTL of every unit that was cut out, whose pins the netlist brings
out as ports named after the instance and pin. Every join that the cut dropped is wired in the
wrapper, from the unit's pin or the block port straight to the other side. The joins are read from
`1_2_cut_joins.txt` of the part's synthesis, in the results folder beside that of the netlist.
Every other unit stays RTL. The wrapper stops the simulation when a netlist port and the RTL port
it connects differ in width. The parts of the rest are simulated at `WFEC_KMAX` = 2048.

| `GLS_PART` | RTL replaced | top-level tests |
|---|---|---|
| `siso` | `wfec_siso` | `tc_k40`, `tc_m64_m68_m416` |
| `vit_metric` | `wfec_vit_metric` | `cc_k40`, `cc_k512` |
| `vit_rest` | `wfec_vit`, with `wfec_vit_metric` in RTL | `cc_k40`, `cc_k512` |
| `vit` | `wfec_vit` whole, from a layout of the unit in one part | `cc_k40`, `cc_k512` |
| `rest_cd`, `rest_rl`, `rest_ie` | `wfec_top`, with the units of the other parts in RTL | `tc_k40`, `cc_k40` |

`GLS_TESTS` replaces the list. The part's netlist is then simulated alone from x in Icarus with
every input at zero, and every one-bit output must be known for 64 cycles after reset. Outputs
of several bits are not checked, and neither are the one-bit payload outputs that a valid or
done qualifies (`o_wlast`, `o_best_bites`, `o_bite_any`), because they are registers without
reset.

Every part of `config.mk` can be checked this way. The check is functional only. It runs at zero
delay without SDF, so it can find faults of synthesis, of the cut and of the netlist edits of the
layout (buffers, resizing, clock tree, tie cells), but not timing faults, which are left to the
static timing of `make pnr`. The units cut out of a part are built with their RTL's default
parameters, so only parameters that change a port width are compared with the netlist.
