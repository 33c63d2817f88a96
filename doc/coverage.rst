=====================================
Alaotra-BF Code Coverage
=====================================

1. Design
=========

Line and branch coverage of the RTL is measured by Verilator, because the
simulator counts none. Every unit testbench and every top-level test that the
test target runs, except those tagged ``long``, is built a second time with
``--coverage-line`` and ``--coverage-user`` and run in both builds with
``+seed=1``. The data of all runs are merged by ``verilator_coverage`` and
the figures are taken over the files under ``rtl/`` only. ``make coverage``
runs the whole measurement and fails if the total line or branch figure is
below 90 %, or if any run fails to build, fails its checks or leaves no data.

The make fragment ``dv/coverage/coverage.mk`` defines the target and is
included by the top-level Makefile. Its own settings are listed below. It
also takes ``BUILD_DIR``, ``BUILDS``, ``SEED``, ``JOBS``, ``VERILATOR``,
``VL_BUILD_JOBS``, ``VL_OPT``, ``COMPILE_TIMEOUT``, ``TEST_TIMEOUT``,
``KNOWN_FAILURES``, ``TOP_LIST``, ``RUNNER`` and ``PDK_ROOT`` from the
Makefile, and gives them the Makefile's defaults when it is run alone.

.. table:: Settings

   ================ ================================= ================================================
   Variable         Default                           Meaning
   ================ ================================= ================================================
   COV_DIR          ``build/coverage``                builds, runs, merged data and report
   COV_MIN          90                                minimum total line and branch figure in percent
   COV_EXCLUSIONS   ``dv/coverage/exclusions.txt``    excluded points with their reasons
   ================ ================================= ================================================

The target writes the merged data to ``merged.dat``, the annotated sources to
``annotate/`` and the figures with every point not reached to ``report.txt``,
all in ``COV_DIR``.

2. Counting
===========

Verilator places a line point on every block of procedural statements (an
``always`` body, an ``if`` or ``else`` arm, a ``case`` item, a function body)
and a branch point on each arm of an ``if`` and of a conditional operator,
including the conditional operators of continuous assignments. Other
continuous assignments, declarations and assertions carry no point. A point is
identified by its file, line, column and kind. Its count is the sum over every
instance, both builds and every run. A point therefore counts as reached if
any instance reached it in any run. The line figure is the share of line points
reached and the branch figure the share of branch points reached, after the
exclusions of section 5.

A run that fails writes no data, because the testbench stops at its first
error. Its points therefore count only through other runs, and the failure
fails the target. A run listed in ``dv/known_failures.txt`` for the simulator
column ``verilator`` still contributes no data but does not fail the target.

3. Runs
=======

The runs of the measurement are listed below.

.. table:: Runs

   ================================= ====== ====== ====== ======
   Testbench                         Build  Runs   Passed Failed
   ================================= ====== ====== ====== ======
   Unit testbenches (12)             LARGE  12     12     0
   Unit testbenches (12)             SMALL  12     12     0
   Top-level tests (28)              LARGE  28     27     1
   Top-level tests (28)              SMALL  28     27     1
   ================================= ====== ====== ====== ======

The top-level test ``fifo_refusal`` fails in both builds at its own set-up
check (the stall pattern gives 4 drops where the test intends 5), so it
contributes no data and the target fails. Every other run passed. The whole
target took 23 minutes of wall time with ``JOBS=8`` while other builds kept
the load average between 20 and 37, and 10 minutes at a load average near 10.
Most of it is the two Verilator builds of the top-level testbench.

4. Figures
==========

The figures per unit folder and in total are listed below. Every figure was
measured by ``make coverage`` with ``SEED=1`` in both builds.

.. table:: Coverage

   ========== ========================= ========================= ================
   Unit       Lines reached             Branches reached          Target
   ========== ========================= ========================= ================
   apod       46 / 46 (100.0 %)          6 / 6 (100.0 %)           ``coverage``
   blend      22 / 22 (100.0 %)          16 / 16 (100.0 %)         ``coverage``
   common     12 / 12 (100.0 %)          20 / 20 (100.0 %)         ``coverage``
   delay      53 / 53 (100.0 %)          23 / 23 (100.0 %)         ``coverage``
   fir        36 / 36 (100.0 %)          10 / 10 (100.0 %)         ``coverage``
   focus      61 / 61 (100.0 %)          42 / 42 (100.0 %)         ``coverage``
   ingest     42 / 42 (100.0 %)          28 / 28 (100.0 %)         ``coverage``
   iq         97 / 97 (100.0 %)          62 / 62 (100.0 %)         ``coverage``
   packer     34 / 34 (100.0 %)          46 / 46 (100.0 %)         ``coverage``
   regfile    152 / 152 (100.0 %)        152 / 152 (100.0 %)       ``coverage``
   scan       57 / 57 (100.0 %)          96 / 96 (100.0 %)         ``coverage``
   top        2 / 2 (100.0 %)            0 / 0                     ``coverage``
   tx         17 / 17 (100.0 %)          12 / 12 (100.0 %)         ``coverage``
   total      631 / 631 (100.0 %)        513 / 513 (100.0 %)       ``coverage``
   ========== ========================= ========================= ================

The unit ``top`` is ``rtl/alb_top.sv`` and ``common`` holds the RAM and
synchronizer wrappers. The package files carry no point. Without the
exclusions of section 5 the totals are 631 of 672 line points (93.9 %) and
513 of 526 branch points (97.5 %). The macro path of the RAM wrappers is
reached only by the RAM unit testbench, which maps the arrays to the PDK's
macro models.

5. Exclusions
=============

A point is excluded only if no input can reach it or if Verilator cannot
count it. Each exclusion is a line of ``dv/coverage/exclusions.txt`` with the
file, the line or range, the kind of point and the reason. The report lists
any exclusion that matches no point and any excluded point that was reached,
to show at the next run an exclusion that an RTL change has made stale.
The exclusions are listed below.

.. table:: Exclusions

   ===================================== ======== ======= ==========================================================
   File                                  Lines    Points  Reason
   ===================================== ======== ======= ==========================================================
   ``rtl/common/alb_ram_1p.sv``          37-74    22      macro table and tiling search, evaluated only for localparams
   ``rtl/common/alb_ram_2p.sv``          38-66    13      macro table and tiling search, evaluated only for localparams
   ``rtl/iq/alb_iq_fir.sv``              47-62    8       tap map and factor decode, evaluated only for localparams
   ``rtl/iq/alb_iq_mixer.sv``            132-138  2       quarter-wave table, evaluated only for a localparam
   ``rtl/delay/alb_delay_mem.sv``        360      1       ``taps_loaded`` serves only the assertion ``taps_loaded_a``
   ``rtl/ingest/alb_adc_ingest.sv``      166      1       default of a three-state enum, the fourth encoding is never assigned
   ``rtl/regfile/alb_regfile_commit.sv`` 281      1       default of a four-state enum in two bits
   ``rtl/regfile/alb_regfile.sv``        385      1       ring field default, address bits 1:0 are always zero
   ``rtl/regfile/alb_regfile_tables.sv`` 172      1       ring field default, address bits 1:0 are always zero
   ``rtl/apod/alb_apod_sum.sv``          217      1       upper saturation of the ring sum, unreachable
   ``rtl/apod/alb_apod_sum.sv``          219      1       lower saturation of the ring sum, unreachable
   ``rtl/iq/alb_iq_demod.sv``            162-163  2       clipping arms of ``sat18``, not counted by Verilator
   ===================================== ======== ======= ==========================================================

The saturation limits of ``alb_apod_sum`` stay in the RTL as part of the
rounding rule. With FIR data from -32768 to 32767 and weights up to 32768,
eight rings sum to at most 8 (32767 x 32768), which rounds to 131068, and to at
least 8 (-32768 x 32768), which rounds to -131072. Neither passes the 18-bit
limits, and both arms are unreachable in either build.

Verilator 5.052 does not count an ``if`` arm that holds only a ``return``
inside a function. A reduced case with one such function, driven past both
limits, shows the clipped values at the output and a count of 0 on both arms.
The two arms of ``sat18`` in ``alb_iq_demod`` are therefore excluded. Their
behavior is checked by ``tb_iq``, which clips 11 lines in each build and
compares every sample with its model.

6. Cover points
===============

The RTL declares no ``ALB_COVER`` property and the testbenches declare no
covergroup, and ``--coverage-user`` finds no point. The verification plan
(Alaotra-BF Verification) names no cover points of its own. The stimulus
counters that the testbenches print at the end of a run stand in for them,
and the report of the target lists them. Every counter was non-zero except
the refusals and drops of ``line_rate``, which measure that test's rate
target rather than its stimulus. Their values are listed below.

.. table:: Testbench counters

   ============= ====== ==============================================================================
   Testbench     Build  Counters
   ============= ====== ==============================================================================
   tb_delay      LARGE  10 firings, 6405 high and 46690 low clamps
   tb_delay      SMALL  10 firings, 1904 high and 8864 low clamps
   tb_ingest     LARGE  14 firings, 9298 blanked samples, 13 with overrange, 234 ramp errors
   tb_ingest     SMALL  14 firings, 2677 blanked samples, 9 with overrange, 91 ramp errors
   tb_iq         LARGE  93 lines, 24 RF, 11 IQ lines clipped
   tb_iq         SMALL  93 lines, 24 RF, 11 IQ lines clipped
   tb_packer     LARGE  68 lines admitted, 17 dropped
   tb_packer     SMALL  74 lines admitted, 11 dropped
   tb_scan       LARGE  226 lines, 524 refusals, 5 illegal transitions, 49 commits, 12 swaps
   tb_scan       SMALL  205 lines, 550 refusals, 5 illegal transitions, 49 commits, 12 swaps
   tb_top        LARGE  line_rate: 17 fired, 0 refused, 0 dropped
   tb_top        SMALL  line_rate: 9 fired, 8 refused, 0 dropped
   ============= ====== ==============================================================================
