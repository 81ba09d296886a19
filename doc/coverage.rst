Code coverage
=============

Code coverage of the RTL is measured with Verilator under the top-level
testbench. ``make coverage`` builds the testbench with ``--coverage-line``,
runs every test that ``python3 dv/run_tests.py --list`` names, merges the data
of the runs with ``verilator_coverage`` and reports the figures for the files
in ``rtl/``. The target is 90 % line coverage over ``rtl/`` after the
exclusions below.

Running
-------

``scripts/coverage.py`` imports ``dv/run_tests.py``, so the file lists,
plusargs, seed, random initial state and scenario generation are those of
``make test``. Only the build folder (``build/cov``), the Verilator options and
the name of each run's data file differ. Testbench files are compiled with
``coverage_off`` and carry no points.

The run fails (exit 1) when any of these holds:

* line coverage over ``rtl/`` is below 90 %
* a test does not pass, including a test listed in
  ``dv/tests/known_failures.txt``, because its data is left out
* a passing test leaves no data file
* an exclusion matches no coverage point

The run writes these files to ``build/cov``:

=====================  ======================================================
file                   contents
=====================  ======================================================
``<test>.dat``         data of one run
``merged.dat``         data of every passing run
``rtl.dat``            points in ``rtl/`` after the exclusions
``rtl.info``           ``rtl.dat`` in lcov format
``annotated/``         RTL sources with counts, ``%000000`` on a line that
                       never ran
=====================  ======================================================

The script also prints, per file, the lines that never ran and the branch arms
that were never taken. These lists are where new tests should aim.

The testbench's main coroutine is a single C++ function of several megabytes,
and gcc takes over half an hour on it at ``-Os``. The coverage build therefore
compiles with ``OPT_FAST=-O1``, which takes about three minutes for that file.
With two jobs the whole run takes about 6 minutes (build 4.6 minutes, 61 tests
1.5 minutes).

Metrics
-------

Verilator 5.052 with ``--coverage-line`` places two kinds of points. Line
points sit on every procedural block and case item. Branch points sit on each
arm of an ``if`` and of a conditional operator, including the ``?:`` arms in
continuous assignments. Other continuous assignments carry no points.

Line coverage is the figure that ``verilator_coverage --write-info`` gives. A
source line counts as covered when a point whose span contains it ran at least
once. Branch coverage counts every arm as one point. The points of all
instances of a module are merged, so a point counts as covered when any
instance ran it. Only line coverage is held to the target. Branch coverage is
reported to show the arms that line coverage hides.

Results
-------

All 61 tests passed and left data. Exclusions are applied.

==========================  =====  ======  ========  ========
file                        lines  line %  branches  branch %
==========================  =====  ======  ========  ========
``wfec_arp.sv``               180   100.0        38      94.7
``wfec_ctrl.sv``              204   100.0        62      95.2
``wfec_ctrl_admit.sv``        198    97.5        36      91.7
``wfec_ctrl_fetch.sv``        101   100.0        26     100.0
``wfec_ctrl_seq.sv``          209   100.0        58      98.3
``wfec_dma.sv``                81   100.0        34     100.0
``wfec_dma_rdc.sv``            57   100.0        24     100.0
``wfec_dma_split.sv``          18   100.0        10     100.0
``wfec_dma_wrc.sv``            63   100.0        20     100.0
``wfec_enc.sv``               307    98.7       104      94.2
``wfec_enc_circ.sv``           51    84.3         0         -
``wfec_fifo.sv``               25   100.0        16     100.0
``wfec_iter.sv``              207   100.0        72      98.6
``wfec_iter_crc.sv``          111   100.0        40      97.5
``wfec_iter_pack.sv``         138    96.4        52      92.3
``wfec_llr_buf.sv``            32   100.0         2     100.0
``wfec_ram_2p.sv``             16   100.0         6      83.3
``wfec_ram_sp.sv``             16   100.0         6     100.0
``wfec_ratedm.sv``            394    98.5       128      97.7
``wfec_ratedm_out.sv``        346    94.8       140      92.1
``wfec_ratedm_raw.sv``         71   100.0        26     100.0
``wfec_ratedm_wcb.sv``         85   100.0        22     100.0
``wfec_siso.sv``              145   100.0        56     100.0
``wfec_siso_acs.sv``           28   100.0         4     100.0
``wfec_siso_extr.sv``          66   100.0         8     100.0
``wfec_vit.sv``               170    95.3        70      95.7
``wfec_vit_acs.sv``            67   100.0        20     100.0
``wfec_vit_best.sv``           43   100.0        12     100.0
``wfec_vit_wb.sv``             69    92.8        34      82.4
total                        3498    98.3      1126      96.0
==========================  =====  ======  ========  ========

``wfec_pkg.sv`` and ``wfec_top.sv`` hold no procedural code and have no points.
The figures change with the RTL and the tests, so the printout of the latest run
is the reference.

The lines that never ran are these:

==========================  ==================================================
file                        code that never ran
==========================  ==================================================
``wfec_ctrl_admit.sv``      abort of a job while it is in admission
``wfec_enc.sv``             stop of an encode job (flush or LLR parity error)
``wfec_enc_circ.sv``        circulation states for Kn mod 7 = 4
``wfec_iter_pack.sv``       parity error on the hard decisions (group 6)
``wfec_ratedm.sv``          bus error on the HARQ read, LLR parity error at a
                            stop
``wfec_ratedm_out.sv``      start bit in lane 2, parity error on an output
                            chunk, bus error on the output write, stop and
                            ``ST_STOP``
``wfec_vit.sv``             stop of a convolutional decode in execute
``wfec_vit_wb.sv``          flush during the write-back stream, bus error on
                            the output write
==========================  ==================================================

Exclusions
----------

Exclusions are listed in ``rtl/lint/coverage_waivers.txt``, one a line, as a
file pattern, a regular expression and the reason. A point is matched at the
first line of its span, because both arms of an ``if`` carry the line of the
``if``. A match on an ```ifdef``, ```ifndef`` or ``function`` line excludes
the whole block. The run prints how many excluded points ran. An exclusion of
unreachable code whose points ran no longer holds and must be removed.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - file
     - excluded
     - reason
   * - every RTL file
     - ```ifndef SYNTHESIS`` blocks
     - Assertion helpers are not part of the netlist.
   * - ``wfec_ram_sp.sv``, ``wfec_ram_2p.sv``
     - ``pick_macro``
     - The constant function runs at elaboration only.
   * - ``wfec_ctrl_seq.sv``
     - case arms that end in ``return``
     - Verilator 5.052 shows zero for such an arm, although ``exec_units``
       and ``wb_units`` run on every job.
   * - ``wfec_ctrl_admit.sv``, ``wfec_iter.sv``, ``wfec_iter_pack.sv``,
       ``wfec_ratedm.sv``, ``wfec_ratedm_out.sv``, ``wfec_vit.sv``
     - ``default`` arm of the state machine
     - Every state has its own arm, so the default runs only on a random
       power-up value before reset.

Not measured
------------

* Toggle, expression and state-transition coverage.
* Code that the simulated build leaves out: the SRAM macro path of the RAM
  wrappers (``WFEC_SRAM_MACROS``, checked by ``make ram-map``), the
  ```ifdef FORMAL`` block of ``wfec_enc.sv``.
* The unit testbenches in ``dv/unit``. Their units are measured through the
  top-level testbench only.
* Coverage per instance, for example of one RAM or one lane.
* Seeds other than the suite's default seed 1.
