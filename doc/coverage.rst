Coverage
========

Coverage of the RTL, the engine and the demodulator together, is measured with
Verilator in three forms: line and branch coverage of ``rtl/``, and functional
coverage from covergroup bins and labelled ``cover property`` statements in
``rtl/`` and ``dv/``. Line and branch
coverage must each reach 90 % over ``rtl/`` after the exclusions below. Every
functional point must be hit or be listed under `Unhit cover points`_ with its
reason.

Running
-------

``make coverage`` runs ``scripts/coverage.py``, which imports
``dv/run_tests.py`` and ``dv/run_dmd_tests.py``, so the file lists, plusargs,
random initial state, scenario generation and case building are those of
``make test``. It builds the engine's top-level testbench and the demodulator's
top-level testbench with ``--coverage-line --coverage-user``, side by side, into
``build/cov`` and ``build/cov/dmd_tb``, and runs:

* every test that ``python3 dv/run_tests.py --list`` names, with seed 1
* ``tc_random_k`` and ``tc_random_draw`` again, with the case seed plus one and
  Verilator seed 2 (``<case>_seed2``)
* every case that ``python3 dv/run_dmd_tests.py --list`` names, through that
  script's ``run_case`` with the data file as an extra plusarg
* every ``dv/unit/*/run.sh``, with ``WFEC_COVERAGE`` set to the data file that
  the script's instrumented run must write

The data of passing runs are merged with ``verilator_coverage``. With
``--report`` the script skips the build and the runs and reports on the data
and verdicts of the last run in the same build folder.

A unit script supports coverage when, with ``WFEC_COVERAGE`` set, it builds
with ``--coverage-line --coverage-user`` in a folder of its own and passes
``+verilator+coverage+file+$WFEC_COVERAGE`` to the simulation. A script that
leaves no data file is reported as ``NODATA`` and fails the run.

============================  ============================================
unit script                   coverage option
============================  ============================================
``dv/unit/arp/run.sh``        supported
``dv/unit/dma_wr/run.sh``     supported
``dv/unit/dmd_acq/run.sh``    supported
``dv/unit/dmd_car/run.sh``    supported, random and throughput runs merged
``dv/unit/dmd_ctrl/run.sh``   supported
``dv/unit/dmd_front/run.sh``  supported, the cases' data files merged
``dv/unit/dmd_trk/run.sh``    supported
``dv/unit/siso/run.sh``       supported
``dv/unit/vit/run.sh``        supported
============================  ============================================

The run fails (exit 1) when any of these holds:

* line or branch coverage over ``rtl/`` is below 90 %
* a test, second-seed run, demodulator case or unit script does not pass or
  leaves no data, including a test listed in ``dv/tests/known_failures.txt``
* a random case named in the script is missing from the suite
* a line of the merged data or of the lcov file does not parse
* a report section is missing, or the data hold no line, branch or functional
  point
* an unhit functional point is not listed under `Unhit cover points`_
* an exclusion matches no coverage point

The run writes these files to ``build/cov``:

=====================  ======================================================
file                   contents
=====================  ======================================================
``<run>.dat``          data of one run
``<run>.log``          log of one run of the engine's testbench or of a
                       unit script
``dmd_tb/<case>/``     script, expected results and ``sim.log`` of one
                       demodulator case
``results.json``       verdict of every run, read by ``--report``
``merged.dat``         data of every passing run
``rtl.dat``            line and branch points in ``rtl/`` after the
                       exclusions
``rtl.info``           ``rtl.dat`` in lcov format
``annotated/``         RTL sources with counts, ``%000000`` on a line that
                       never ran
=====================  ======================================================

The printout has five sections: the figures per file, the exclusions with the
number of their points that ran, the lines that never ran, the branch arms
never taken and the functional points, each marked ``hit`` or ``UNHIT`` with
its count.

The coverage build compiles with the options of ``make test``.

Metrics
-------

Verilator 5.052 with ``--coverage-line`` places two kinds of points. Line
points sit on every procedural block and case item. Branch points sit on each
arm of an ``if`` and of a conditional operator, including the ``?:`` arms in
continuous assignments. Other continuous assignments carry no points.

Line coverage is the figure that ``verilator_coverage --write-info`` gives. A
source line counts as covered when a point whose span contains it ran at least
once. Branch coverage counts every arm as one point. The points of all
instances of a module, in the top-level testbench and in the unit testbenches,
are merged, so a point counts as covered when any instance ran it. Testbench
files are compiled with ``coverage_off`` and carry no line or branch points.

With ``--coverage-user`` every ``cover property`` is one point, named by its
file and label, and every covergroup bin, cross bins included, is one point,
named ``<covergroup>.<coverpoint or cross>.<bin>``. Points of several instances
are added up. Points inside ```ifndef SYNTHESIS`` blocks count, because the
exclusions apply to line and branch points only. Verilator ignores
``binsof`` and its ``get_coverage`` returns 0, so the covergroups use plain
coverpoints and crosses and are read from the data file only.

The engine's functional points are described in the test plan under Cover
points, and the demodulator's in the next section.

Demodulator cover points
------------------------

``dv/dmd_tb/wfec_dmd_tb_cover.sv`` is bound into the demodulator's top-level
testbench. It decodes word 0 of each descriptor from the 4-beat read of the
descriptor ring and word 0 of each report from its 4-beat write to the report
ring, counted when the write response is OKAY. The ring set-up, ``RPT_HEAD``
and each channel's ``CH_R`` are taken from the APB writes. A report is matched
with the descriptor last fetched for its ring index, if the channel fields
agree, and with the ``CH_R`` of that channel when the descriptor arrived.
Points about the burst (``cg_dmd_burst``) are sampled only for reports with
status 0. The other points watch the handshakes between the units inside
``wfec_dmd_top``, and the aborts also read the state and ring index of each
burst slot of the channel controllers.

================================  ============================================  ==========================
point                             bins or condition                             hit by
================================  ============================================  ==========================
``cp_status``                     report status 0 to 8                          ``dmd_one_burst``,
                                                                                ``dmd_err_*``,
                                                                                ``dmd_abort_*``,
                                                                                ``dmd_missed_uw``,
                                                                                ``dmd_late``
``cp_r``                          R = 4, 8, 16, 32, 64, 128 and 256             ``dmd_one_burst`` (4),
                                                                                ``dmd_eight_channels`` (8 to 64),
                                                                                ``dmd_cov_slow_channels`` (128),
                                                                                ``dmd_random_full_load`` (256)
``cp_r_odd``                      an odd R, whose buffer samples are centred    ``dmd_cov_slow_channels``
                                  between two input samples                     (R = 5)
``x_uw_w``                        UW of 32, 48 and 64 symbols, each with W = 0  ``dmd_cov_slow_channels``
                                  and W = 8
``cp_pilots``                     without and with pilot blocks                 ``dmd_back_to_back``
``cp_gain``                       measured and fixed LLR gain                   ``dmd_long_no_pilots``,
                                                                                ``dmd_cov_slow_channels``
``c_uw_window_first``,            UW found at the first or the last candidate   ``dmd_window_edges``
``c_uw_window_last``              of a window with W of 1 or more
``c_llr_saturated_positive``,     ``rnd(G16 * z, 16)`` above 31 or below -31    every case
``c_llr_saturated_negative``      on a rail of a symbol into the demapper
``c_report_ring_full``            distance from ``RPT_HEAD`` to ``RPT_TAIL``    ``dmd_full_ring``
                                  equal to the ring size
``c_report_queue_full``,          the report queue holds ``RPT_QUEUE``          ``dmd_report_queue_full``
``c_report_queue_slot_held``      reports, and a finished burst waits in its
                                  slot
``c_sbuf_both_ports``,            both read ports of the sample buffer request  ``dmd_history_mix``,
``c_sbuf_both_ports_acq_first``,  in one cycle, and each port is accepted       ``dmd_throughput_r8``
``c_sbuf_both_ports_trk_first``   first
``c_acq_deadline_tie``            the acquisition takes a burst while another   ``dmd_history_mix``
                                  burst that takes part in the choice has the
                                  same deadline
``c_channel_disabled_busy``       a ``CH_ENABLE`` write clears the bit of a     ``dmd_disable``
                                  channel with a burst pending, running or in
                                  write-out
``c_abort_queued``                an ``ABORT`` hit on a descriptor that waits   ``dmd_cov_slow_channels``
                                  for dispatch
``c_abort_pending``               an ``ABORT`` hit on a pending burst           ``dmd_abort_illegal``
``c_abort_acquiring``             an ``ABORT`` hit on a running burst between   ``dmd_cov_abort_states``
                                  its ``acq_taken`` and its ``acq_done``
``c_abort_tracking``              an ``ABORT`` hit on a running burst whose     ``dmd_abort_running``
                                  acquisition found its UW
``c_abort_writing``               an ``ABORT`` hit on a burst in write-out      ``dmd_cov_abort_states``
================================  ============================================  ==========================

``dmd_cov_slow_channels`` runs a burst at R = 128 beside six bursts at R = 5,
which cover the six pairs of UW length and W, and aborts a seventh descriptor
that waits behind the channel's pending burst. Every burst of it is compared
with the model.

``dmd_cov_abort_states`` aborts one burst before its span completes, one during
its acquisition, one just after its acquisition result and one in write-out,
and compares every report and LLR byte with the model. Where the timing allows
two outcomes (an abort within the acquisition's response time), the report must
match one of them exactly.

Results
-------

The figures below are from the ``make coverage`` step of one ``.ci/run`` on
this tree, pinned to two cores, in 1,036 s. Every run passed and left data. The figures change with
the RTL and the tests, so the printout of the latest run is the reference.

============================  =====  ======  ========  ========
file                          lines  line %  branches  branch %
============================  =====  ======  ========  ========
``wfec_arp.sv``                 180   100.0        38     100.0
``wfec_ctrl_admit.sv``          195   100.0        38      97.4
``wfec_ctrl_cpl.sv``             60   100.0        24      91.7
``wfec_ctrl_err.sv``             24   100.0        14     100.0
``wfec_ctrl_fetch.sv``          101   100.0        26     100.0
``wfec_ctrl_halt.sv``            29   100.0        12     100.0
``wfec_ctrl_regs.sv``           127   100.0        32     100.0
``wfec_ctrl_seq.sv``            275    99.3        80      95.0
``wfec_dma.sv``                  11   100.0         6     100.0
``wfec_dma_addr.sv``             24   100.0        10     100.0
``wfec_dma_fifo.sv``              6   100.0         0         -
``wfec_dma_rd.sv``               16   100.0         6     100.0
``wfec_dma_rdc.sv``              57   100.0        24     100.0
``wfec_dma_split.sv``            18   100.0        10     100.0
``wfec_dma_wr.sv``               21   100.0        12     100.0
``wfec_dma_wrc.sv``              71   100.0        22     100.0
``wfec_dmd_acq.sv``              97   100.0        40     100.0
``wfec_dmd_acq_cordic.sv``       46   100.0        22     100.0
``wfec_dmd_acq_corr.sv``        211   100.0        58     100.0
``wfec_dmd_acq_est.sv``         345    99.4        70      95.7
``wfec_dmd_acq_sched.sv``        19   100.0         8     100.0
``wfec_dmd_car_fit.sv``         303    94.4        62      96.8
``wfec_dmd_car_in.sv``          218   100.0        42     100.0
``wfec_dmd_car_out.sv``         177   100.0        30      93.3
``wfec_dmd_car_sin.sv``         263   100.0         4     100.0
``wfec_dmd_ctrl.sv``             14   100.0         2     100.0
``wfec_dmd_ctrl_chan.sv``       145    99.3        74      98.6
``wfec_dmd_ctrl_conv.sv``        80   100.0        14      92.9
``wfec_dmd_ctrl_fetch.sv``      254    99.2        78      98.7
``wfec_dmd_ctrl_halt.sv``        38   100.0         6     100.0
``wfec_dmd_ctrl_regs.sv``       229    99.1        36      91.7
``wfec_dmd_ctrl_rpt.sv``        105   100.0        30     100.0
``wfec_dmd_ddc.sv``              50   100.0        14     100.0
``wfec_dmd_ddc_lane.sv``        132    97.0        32      87.5
``wfec_dmd_ddc_load.sv``        255   100.0         0         -
``wfec_dmd_ddc_sine.sv``        258   100.0         0         -
``wfec_dmd_demap.sv``           180   100.0        48      95.8
``wfec_dmd_dma_rd.sv``           11   100.0         6     100.0
``wfec_dmd_dma_wr.sv``           80   100.0        28     100.0
``wfec_dmd_mf.sv``              160    98.8        44      95.5
``wfec_dmd_sbuf.sv``             67   100.0        32     100.0
``wfec_dmd_trk.sv``             167   100.0        40     100.0
``wfec_dmd_trk_fetch.sv``        80   100.0        18     100.0
``wfec_dmd_trk_interp.sv``       96   100.0        14      85.7
``wfec_dmd_trk_loop.sv``        108   100.0        28      89.3
``wfec_enc.sv``                 247   100.0        98      98.0
``wfec_enc_circ.sv``             51   100.0         0         -
``wfec_enc_trellis.sv``          64   100.0        12     100.0
``wfec_fifo.sv``                 25   100.0        16     100.0
``wfec_fifo_ram.sv``             60   100.0        22     100.0
``wfec_iter.sv``                141   100.0        54     100.0
``wfec_iter_crc.sv``            111   100.0        40      97.5
``wfec_iter_pack.sv``            79   100.0        24     100.0
``wfec_iter_step.sv``            73   100.0        22     100.0
``wfec_llr_buf.sv``              58   100.0         6     100.0
``wfec_out_client.sv``           70   100.0        32     100.0
``wfec_ram_2p.sv``                6   100.0         4     100.0
``wfec_ram_sp.sv``                6   100.0         4     100.0
``wfec_ram_tile.sv``             10   100.0         2     100.0
``wfec_ratedm.sv``              162    98.1        60      96.7
``wfec_ratedm_client.sv``        31   100.0        18     100.0
``wfec_ratedm_grp.sv``           30   100.0         8     100.0
``wfec_ratedm_out.sv``          162   100.0        74     100.0
``wfec_ratedm_raw.sv``           72   100.0        26     100.0
``wfec_ratedm_read.sv``         171   100.0        62     100.0
``wfec_ratedm_trk.sv``          168   100.0        40     100.0
``wfec_ratedm_wcb.sv``           84   100.0        20     100.0
``wfec_siso.sv``                148   100.0        58     100.0
``wfec_siso_acs.sv``             28   100.0         4     100.0
``wfec_siso_extr.sv``            66   100.0         8     100.0
``wfec_vit.sv``                 191   100.0        80     100.0
``wfec_vit_acs.sv``              83    98.8        26      96.2
``wfec_vit_best.sv``             43   100.0        12     100.0
``wfec_vit_wb.sv``               18   100.0         8     100.0
total                          7861    99.5      2074      98.1
============================  =====  ======  ========  ========

The two designs separately:

==============  ======================  ======================
design          lines                   branch arms
==============  ======================  ======================
engine          3,667 of 3,673, 99.8 %  1,181 of 1,194, 98.9 %
demodulator     4,158 of 4,188, 99.3 %  854 of 880, 97.0 %
==============  ======================  ======================

The demodulator's files are those named ``wfec_dmd_*``. The RAM wrappers, FIFOs
and ``wfec_pkg.sv``, which both file lists name, are counted with the engine.
``wfec_dmd_top.sv`` and ``wfec_dmd_dma.sv`` contain only instances and
continuous assignments, so they carry no points and are not in the table.
The demodulator's top-level cases add the whole of ``wfec_dmd_dma_rd.sv`` and
``wfec_dmd_dma_wr.sv``, which no unit testbench contains, and the rest of the
controller's register, fetch, channel, halt and report code. On an earlier
tree of 4,110 lines and 858 branch arms, the unit testbenches' data files alone
gave the demodulator 3,648 lines (88.8 %) and 764 branch arms (89.0 %). That
figure has not been measured on this tree.

All 191 functional points were hit, 142 of the engine and 49 of the
demodulator. The demodulator's points are all in
``dv/dmd_tb/wfec_dmd_tb_cover.sv``, and its RTL contains no ``cover property``
or covergroup.

The lines that never ran are these:

==============================  ==============================================
file                            code that never ran
==============================  ==============================================
``wfec_ctrl_seq.sv``            a failed write word that replaces the bus
                                error of its own request, which needs the
                                word to fail in a burst issued before the
                                error response arrived
``wfec_ratedm.sv``              the de-matcher's own record of a bus error on
                                a load beat. The controller takes that error
                                in the cycle after its response, and by that
                                timing its registered flush reaches the
                                de-matcher no later than the failing beat,
                                which the arm requires to come first. This is
                                reasoned from the timing, not proved
``wfec_vit_acs.sv``             the turnover bypass from the ACS outputs into
                                the first group's metrics, which only a last
                                group that produces first-group states needs;
                                at 256 states it never does, and the 8-state
                                proof in ``formal/vit`` uses it
``wfec_dmd_acq_est.sv``         the peak divider's early finish for a
                                denominator at or below zero, which needs
                                equal metrics at the peak and both of its
                                neighbours
``wfec_dmd_car_fit.sv``         a stop (abort, disable or watchdog) that
                                arrives while a carrier fit is in progress
``wfec_dmd_ctrl_chan.sv``       a parity error on the response of an LLR
                                write that completes after the burst's last
                                request
``wfec_dmd_ctrl_fetch.sv``      an abort or channel disable while the head
                                descriptor is converted
``wfec_dmd_ctrl_regs.sv``       the ``default`` arms of the two cases on the
                                per-channel register field, whose four values
                                all have arms; an exclusion would also take
                                ``default`` arms that run, which have the same
                                text
``wfec_dmd_ddc_lane.sv``        saturation of the gain-scaled sample and of
                                the lane output
``wfec_dmd_mf.sv``              saturation of the filter output
==============================  ==============================================

Apart from the ``default`` arms of ``wfec_dmd_ctrl_regs.sv``, the
demodulator's code that never ran is reachable and is a gap in the tests. No
case drives a gain or input level that clips the front end. The branch arms
never taken in ``wfec_dmd_trk_interp.sv`` are saturations of the interpolator
output, and those in ``wfec_dmd_trk_loop.sv`` its clamps and a loop gain shift
of zero. No case stops a burst during its carrier fit or while its descriptor
is converted, halts with a descriptor read in flight, or injects a parity error
on the response of a burst's last LLR write.

Unhit cover points
------------------

Every functional point was hit in the run above, so none is listed here. The
point of a HARQ write-back stopped before its first burst, in
``wfec_ratedm_out``, is hit by ``builtin_err_harq_stop``, which sweeps an
abort and a watchdog stop cycle by cycle over the start of a HARQ job's
write-back.

Exclusions
----------

Exclusions are listed in ``rtl/lint/coverage_waivers.txt``, one a line, as a
file pattern, a regular expression and the reason. A line or branch point is
matched at the first line of its span, because both arms of an ``if`` carry the
line of the ``if``. A match on an ```ifdef``, ```ifndef`` or ``function`` line
excludes the whole block. The run prints how many excluded points ran. An
exclusion of unreachable code whose points ran after reset is wrong and must
be removed. Before reset a ``default`` arm can run on the power-up value
of its state or input, as the one in ``wfec_dmd_ddc_load.sv`` does once in
every demodulator case, because ``CH_R`` is zero until reset.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - file
     - excluded
     - reason
   * - every RTL file
     - ```ifndef SYNTHESIS`` blocks
     - Assertion helpers are not part of the netlist.
   * - ``wfec_ram_tile.sv``
     - ``pick_macro``
     - The constant function runs at elaboration only.
   * - ``wfec_ctrl_seq.sv``
     - case arms that end in ``return``
     - Verilator 5.052 shows zero for such an arm, although ``exec_units``
       and ``wb_units`` run on every job.
   * - ``wfec_ctrl_admit.sv``, ``wfec_iter.sv``, ``wfec_out_client.sv``,
       ``wfec_ratedm.sv``, ``wfec_ratedm_out.sv``, ``wfec_vit.sv``,
       ``wfec_dmd_acq.sv``, ``wfec_dmd_acq_est.sv``, ``wfec_dmd_car_fit.sv``,
       ``wfec_dmd_ctrl_conv.sv``, ``wfec_dmd_ctrl_fetch.sv``,
       ``wfec_dmd_trk.sv``, ``wfec_dmd_ctrl_chan.sv``
     - ``default`` arm of the state machine
     - Every state has its own arm, so the default runs only on a random
       power-up value before reset.
   * - ``wfec_dmd_car_fit.sv``
     - ``alpha_table`` and ``beta_table``
     - The constant functions run at elaboration only.
   * - ``wfec_dmd_trk_interp.sv``
     - ``lagrange_tap`` and ``build_table``
     - The constant functions run at elaboration only.
   * - ``wfec_dmd_ddc_sine.sv``
     - ``default`` arm of the sine table
     - The table has an arm for each of the 256 values of its index.
   * - ``wfec_dmd_car_sin.sv``
     - ``default`` arm of the quarter-wave table
     - The argument is k or 256 - k for an 8-bit k, so it never exceeds 256,
       the last arm.
   * - ``wfec_dmd_ddc_load.sv``
     - ``default`` arm of the load table
     - ``CH_R`` refuses values outside 4 to 256, and the table has an arm for
       each of them.

Not measured
------------

* Toggle, expression and state-transition coverage.
* The wiring of ``wfec_dmd_top.sv`` and ``wfec_dmd_dma.sv``, which carry no
  points.
* Code that the simulated build leaves out: the SRAM macro path of the RAM
  wrappers (``WFEC_SRAM_MACROS``, checked by ``make ram-map``), the
  ```ifdef FORMAL`` block of ``wfec_enc.sv``.
* Coverage per instance, for example of one RAM or one lane.
* Seeds other than 1, except for the two random cases run with seed 2.
