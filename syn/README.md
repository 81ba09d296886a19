# Synthesis and layout

The engine is built with OpenROAD-flow-scripts on the IHP SG13G2 platform from one design
configuration (`config.mk`) and one constraint file (`constraint.sdc`). The make variable
`WFEC_PNR` selects the design.

| `WFEC_PNR` | Top module | Flow nickname | Use |
|---|---|---|---|
| empty | `wfec_top` | `wfec` | `make synth`, whole engine, one module per top-level instance |
| `vit` | `wfec_vit` | `wfec_vit` | `make pnr`, Viterbi unit alone |
| `siso` | `wfec_siso` | `wfec_siso` | `make pnr`, MAP processors alone |
| `rest_synth` | `wfec_top` | `wfec_rest_synth` | synthesis of the rest, `wfec_vit` and `wfec_siso` black boxes |
| `rest` | `wfec_top` | `wfec_rest` | `make pnr`, layout of the rest from the cut netlist |
| `dmd` | `wfec_dmd_top` | `wfec_dmd` | `make synth-dmd`, whole demodulator, one module per top-level instance |
| `dmd_<unit>` | `wfec_dmd_<unit>` | `wfec_dmd_<unit>` | `make synth-dmd DMD_UNIT=<unit>`, one demodulator unit alone |

The rest is built at `WFEC_KMAX` = 2048 instead of 6144, which gives 512 symbol positions
per lane (MMAX) and 64 LLR words. The LLR buffer (64 words of 224 bits) and the extrinsic RAM
(512 words of 32 bits) still map to SRAM macros. The hard-decision RAMs (64 words of 40 bits)
fall under the wrappers' 4,096-bit limit and are built from flops. `cut.tcl` removes the two black boxes from the
synthesized netlist and brings each of their pins out as a port named after the instance and
pin (for example `u_vit_o_done`), so that the layout of the rest is timed against the same
port delays as the units.

## Constraints

| Figure | Value |
|---|---|
| clock `core_clock` on `i_clk` | 12.5 ns |
| input delay, max and min | 3.0 ns, 0.5 ns |
| output delay, max and min | 3.0 ns, 0.5 ns |
| corners | slow (1.08 V, 125 C), fast (1.32 V, -40 C; SRAM -55 C) |
| hold repair margin | 0.2 ns |

The layout runs carry no timing exception. The `wfec_siso` run skips the flow's
repair after global routing (`SKIP_INCREMENTAL_REPAIR`), because that repair
stopped with GRT-0183 (heap underflow during 3D maze routing), a fault of the
installed OpenROAD's incremental router. Its timing after routing is reported
without that repair. The report of the synthesized netlist in `sta.tcl`
also times the data paths with a false path from `i_rst_n`, because the reset net is still
unbuffered at that point. That exception is never read by a layout run.

## Floorplan and power

The core is sized for 40 % utilization, macros included, and keeps 20 um from the die edge
for the platform's power ring. Macros are placed by the flow's macro placer with a halo of
20 um. `pdn.tcl` is the platform grid plus a macro grid. The SRAM macros bring `VDD!`,
`VDDARRAY!` and `VSS!` out as full-height Metal4 straps, which horizontal Metal5 stripes
(2 um wide, 20 um pitch) join and connect to the TopMetal1 stripes of the core grid. Both
macro supplies are tied to `VDD`.

## Reading the results

`make pnr` runs the units of `PNR_UNITS` one after the other with `PNR_CORES` threads and then
`scripts/pnr_report.py`. A run that is started by hand or still going is read with
`make pnr-report PNR_UNITS=vit`. The report needs the timing log that `pnr_sta.tcl` writes after
the final stage and the router's DRC report, and fails when either, or a section of either, is
missing.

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
top-level tests `tc_k40` and `cc_k40` on it in Verilator with the PDK's SRAM models. The error
tests of the testbench reach into `wfec_iter` by name, so `gls/wfec_top.sv` wraps the netlist
and adds stand-ins for those names. The same make target then simulates the reset from x in
Icarus on the PDK's cell models and requires `o_irq`, the AXI valids and readies, `o_pready`
and `o_pslverr` to be known for 64 cycles after reset.
