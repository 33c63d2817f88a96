=====================================
Alaotra-BF Code Coverage
=====================================

1. Design
=========

Line and branch coverage of the RTL is measured by Verilator, because the
simulator counts none. Every unit testbench and every top-level test that the
test target runs, except those tagged ``long``, is built once with
``--coverage-line`` and ``--coverage-user``, shared with the test target, and run in both builds with
``+seed=1``, from the random start state of that seed (Alaotra-BF
Verification, section 1). The data of all runs are merged by ``verilator_coverage`` and
the figures are taken over the files under ``rtl/`` only. The same runs count
the cover points of the test plan, which are the ``ALB_COVER`` properties of
the RTL and the covergroup bins of the top-level testbench (section 6).
``make coverage`` runs the whole measurement and fails if the total line or
branch figure is below 90 %, if a cover point is not hit in a build that has
it and is not waived, or if any run fails to build, fails its checks or leaves
no data.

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
   COV_WAIVERS      ``dv/coverage/cover_waivers.txt`` waived cover points with their reasons
   ================ ================================= ================================================

The target writes the data of all runs merged to ``merged.dat`` and the data of
each build's runs to ``merged_large.dat`` and ``merged_small.dat``, the
annotated sources to ``annotate/``, and the figures with every point not
reached and every cover point to ``report.txt``, all in ``COV_DIR``.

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
exclusions of section 5. The same figures are also taken for each build from
that build's runs alone. The logic that feeds the cover properties of section 6
is RTL under the same guard as the assertions, and its points count like any
other.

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
   Top-level tests (29)              LARGE  29     29     0
   Top-level tests (29)              SMALL  29     29     0
   ================================= ====== ====== ====== ======

Every run passed.

The two Verilator builds of the top-level testbench take most of the time.
With ``JOBS=3`` they took 10 and 14 minutes at a load average near 8. While
other builds kept the load average between 20 and 40 they took 19 to 35
minutes, and one of them ran past the 3,000 s limit of ``COMPILE_TIMEOUT``, so
the measurement was made with ``COMPILE_TIMEOUT=6000``. The limit of both targets is
now 4,800 s, because on a loaded machine the larger testbench of release 1.2
ran past 3,000 s again.

4. Figures
==========

The figures per unit folder and in total are listed below. Every figure was
measured by ``make coverage`` with ``SEED=1`` in both builds, on release 1.1.
Release 1.2 adds a few lines of logic for inverted pairs, and its figures were
not read into these tables. The 90 % limit is checked on every CI run.

.. table:: Coverage

   ========== ========================= ========================= ================
   Unit       Lines reached             Branches reached          Target
   ========== ========================= ========================= ================
   apod       57 / 57 (100.0 %)         14 / 14 (100.0 %)         ``coverage``
   blend      29 / 29 (100.0 %)         22 / 22 (100.0 %)         ``coverage``
   common     12 / 12 (100.0 %)         20 / 20 (100.0 %)         ``coverage``
   comp       83 / 83 (100.0 %)         28 / 28 (100.0 %)         ``coverage``
   delay      67 / 67 (100.0 %)         35 / 35 (100.0 %)         ``coverage``
   fir        38 / 38 (100.0 %)         12 / 12 (100.0 %)         ``coverage``
   focus      70 / 70 (100.0 %)         43 / 44 (97.7 %)          ``coverage``
   ingest     53 / 53 (100.0 %)         30 / 30 (100.0 %)         ``coverage``
   iq         99 / 105 (94.3 %)         62 / 62 (100.0 %)         ``coverage``
   packer     34 / 34 (100.0 %)         46 / 46 (100.0 %)         ``coverage``
   regfile    169 / 169 (100.0 %)       172 / 172 (100.0 %)       ``coverage``
   scan       62 / 62 (100.0 %)         108 / 108 (100.0 %)       ``coverage``
   top        6 / 6 (100.0 %)           0 / 0                     ``coverage``
   tx         31 / 34 (91.2 %)          39 / 40 (97.5 %)          ``coverage``
   total      810 / 819 (98.9 %)        631 / 633 (99.7 %)        ``coverage``
   ========== ========================= ========================= ================

The figures of each build alone are listed below.

.. table:: Coverage per build

   ========== ========================= ========================= ================
   Build      Lines reached             Branches reached          Target
   ========== ========================= ========================= ================
   LARGE      809 / 818 (98.9 %)        627 / 631 (99.4 %)        ``coverage``
   SMALL      810 / 819 (98.9 %)        631 / 633 (99.7 %)        ``coverage``
   ========== ========================= ========================= ================

Each build alone misses a few branch points that the other build reaches. The
large build, for example, never takes the arms that answer for rings beyond
its own count, because it has all eight.

The unit ``top`` is ``rtl/alb_top.sv`` and ``common`` holds the RAM and
synchronizer wrappers. The package files carry no point. The exclusions of
section 5 remove 54 points. Six of the nine line points not reached are the case arms
of the two functions of ``alb_iq_decim`` that give the slot and flush counts
of each decimation factor, which are counted as not reached although
``tb_iq`` runs every factor bit-exact. The cause has not been traced. In
``alb_tx_gen`` the three case arms of the chip-sign function are counted as
not reached although ``tb_tx`` checks positive, negative and zero chips on
every sample, which looks like the same effect, and the clamp of a chip
count above 16 is not reached, because the commit refuses such a count and
the unit testbench drives legal counts only. The other branch point not
reached is an ``else`` arm at line 100 of ``alb_focus_root``. The macro path of the RAM wrappers is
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
   ``rtl/delay/alb_delay_mem.sv``        364      1       ``taps_loaded`` serves only the assertion ``taps_loaded_a``
   ``rtl/ingest/alb_adc_ingest.sv``      187      1       default of a three-state enum, the fourth encoding is never assigned
   ``rtl/regfile/alb_regfile_commit.sv`` 305      1       default of a four-state enum in two bits
   ``rtl/regfile/alb_regfile.sv``        401      1       ring field default, address bits 1:0 are always zero
   ``rtl/regfile/alb_regfile_tables.sv`` 185      1       ring field default, address bits 1:0 are always zero
   ``rtl/apod/alb_apod_sum.sv``          217      1       upper saturation of the ring sum, unreachable
   ``rtl/apod/alb_apod_sum.sv``          219      1       lower saturation of the ring sum, unreachable
   ``rtl/iq/alb_iq_demod.sv``            162-163  2       clipping arms of ``sat18``, not counted by Verilator
   ===================================== ======== ======= ==========================================================

The saturation limits of ``alb_apod_sum`` stay in the RTL as part of the
rounding rule. With FIR data from -32768 to 32767 and weights up to 32768,
eight rings sum to at most 8 (32767 x 32768), which rounds to 131068, and to at
least 8 (-32768 x 32768), which rounds to -131072. Neither passes the 18-bit
limits, and both arms are unreachable in either build from legal inputs. In
the runs of section 3, which start from a random register state, ``tb_apod``
nevertheless reaches both arms and ``tb_ingest`` reaches the excluded default
of ``alb_adc_ingest``, and the report lists these exclusions as reached. The
cause has not been traced.

Verilator 5.052 does not count an ``if`` arm that holds only a ``return``
inside a function. A reduced case with one such function, driven past both
limits, shows the clipped values at the output and a count of 0 on both arms.
The two arms of ``sat18`` in ``alb_iq_demod`` are therefore excluded. Their
behavior is checked by ``tb_iq``, which clips 11 lines in each build and
compares every sample with its model.

6. Cover points
===============

6.1 Points
----------

The cover points are those of the test plan (Alaotra-BF Verification,
section 6). Cover properties are written with ``ALB_COVER`` in the assertion
block at the end of the module whose logic they watch, so they vanish in
synthesis and are disabled in reset. The one exception is
``cov_reset_in_stalled_line`` in ``alb_top``, whose event is the reset itself
and which is therefore written without the disable. The configuration space is
covered by the covergroups of ``tb_cover``, a passive monitor in the top-level
testbench that sees the block's ports only. It decodes every record header on
the stream (section 5.1 of the interface specification) and measures
``m_axis_tready_i`` from the first beat of a record until its last beat is
taken. The header carries no decimation factor, so an IQ record is matched by
its payload word count against the line settings of the last two commits seen
on the APB port before its line fired, which the header timestamp gives. The
newer of the two may still be armed. A record that neither matches, or that
both match with a different factor or length class, is not sampled, and the
monitor prints how many there were.

The classes of the covergroup bins are listed below.

.. table:: Covergroup bins

   ======================== =========================== ==========================================================
   Coverpoint               Bins                        Class
   ======================== =========================== ==========================================================
   ``cp_zones``             one, two, three, four       zones in the zone mask of a line record
   ``cp_format``            rf, iq_decim_2, 4 and 8     output mode and, in IQ mode, the decimation factor
   ``cr_zones_format``      16                          cross of the two above
   ``cp_length``            short, mid and full line    N up to 256, from 257 to 4,095, and 4,096
   ``cp_type``              line, drop                  record type
   ``cp_direction``         forward, reverse            direction bit of the header
   ``cp_ready``             always, high, low, stall    ready on every cycle, on half or more, on less than
                                                        half, or low for 200 cycles in a row
   ``cp_chips``             one, 2 to 7, 8 to 12,       chip count of each coded zone of a line record
                            13 to 16
   ``cp_chip_len``          one, sixteen                chip length of a coded zone
   ``cp_pair``              first zone, later zone      place of a paired zone in the line
   ``cp_pair_drop``         shot B drop                 a line with a paired zone dropped whole
   ``cp_comp_sat``          saturated                   a coded line whose compressed samples saturated
   ``cp_coded_last``        coded last zone             a line whose last zone is coded
   ``cp_invert_first``      first zone                  a line whose first zone is inverted
   ``cp_invert_later``      later zone                  a line with an inverted zone that is neither first nor last
   ``cp_invert_last``       last zone                   a line whose last zone is inverted
   ``cp_invert_by_pair``    next to pair                a line with an inverted zone and a paired zone
   ``cp_invert_reserved``   reserved code               an inverted zone whose pattern holds the reserved code
   ``cp_eight_firings``     eight                       a line of eight firings
   ``cp_invert_drop``       inverted drop               a line with an inverted zone dropped whole
   ======================== =========================== ==========================================================

The bins of coded and inverted lines are sampled by the top-level scoreboard
with the line's code set, because a drop record carries no masks and no header
field gives the chip counts or the number of firings.

6.2 Counting
------------

Verilator counts a cover property once for every clock at which it matches,
and a covergroup bin once for every sample that falls into it. The counts are
summed over the runs of each build. The report lists every point with its count
in each build and the runs that hit it. A point that a build does not have
(the lanes 2 and 3 of the small build) is shown as ``-`` and is not judged
there. The target fails if a point is not hit in a build that has it, unless
``dv/coverage/cover_waivers.txt`` lists it with a reason. Only a point that no
legal input can reach may be waived, and the list is empty. The report also
lists the counters that the testbenches print at the end of a run.

Verilator merges the iterations of a generate loop into one cover point, so
every per-lane cover property is written out once for each lane. It also
ignores ``binsof`` and returns 0 from ``get_coverage()``, so every bin is
listed explicitly, the cross is a plain one, and the report reads the bin
counts from the coverage data.

6.3 Results
-----------

Every cover point is hit in each build that has it, and none is waived
(``make coverage`` in ``.ci/run``). The counts below are those of the run of
release 1.1. The points added for inverted pairs in release 1.2 are judged by
the same target on every CI run, but their counts were not read into this
table.

The cover properties are listed below with their counts.

.. table:: Cover properties

   ================================== ======== ======== ======
   Point                              LARGE    SMALL    Status
   ================================== ======== ======== ======
   ``cov_reset_in_stalled_line``      2        2        hit
   ``cov_ring_join_lane0``            1573     1898     hit
   ``cov_ring_join_lane1``            2300     2221     hit
   ``cov_ring_join_lane2``            1260     -        hit
   ``cov_ring_join_lane3``            1663     -        hit
   ``cov_full_weight_past_line``      754      1476     hit
   ``cov_ramp_weight_past_line``      306      580      hit
   ``cov_range_past_line``            249      246      hit
   ``cov_crossfade_at_line_end``      3        3        hit
   ``cov_zones_1``                    369      361      hit
   ``cov_zones_2``                    120      128      hit
   ``cov_zones_3``                    38       40       hit
   ``cov_zones_4``                    56       43       hit
   ``cov_shot_b``                     159      139      hit
   ``cov_shot_b_first_zone``          80       75       hit
   ``cov_shot_b_past_ramp``           7744     14033    hit
   ``cov_line_saturation``            9146     13916    hit
   ``cov_chips_one``                  9        49       hit
   ``cov_chips_short``                111      96       hit
   ``cov_chips_mid``                  67       51       hit
   ``cov_chips_long``                 149      112      hit
   ``cov_len_one``                    22       43       hit
   ``cov_len_max``                    70       30       hit
   ``cov_shot_b``                     123      118      hit
   ``cov_corr_sat``                   417      426      hit
   ``cov_word_cross_lane0``           86134    185187   hit
   ``cov_word_cross_lane1``           86675    174985   hit
   ``cov_word_cross_lane2``           94988    -        hit
   ``cov_word_cross_lane3``           91757    -        hit
   ``cov_index_step_mid_word``        107197   193467   hit
   ``cov_clamp_high_past_line``       64       256      hit
   ``cov_clamp_low_past_line``        128      256      hit
   ``cov_word_past_line``             576      1152     hit
   ``cov_anchor_past_line``           768      270      hit
   ``cov_delay_past_line``            23       26       hit
   ``cov_overrange_seen``             56       48       hit
   ``cov_overrange_blanked``          23       16       hit
   ``cov_test_pattern_mismatch``      558      631      hit
   ``cov_coded_blank_beyond_pattern`` 115      111      hit
   ``cov_decim_2``                    51       55       hit
   ``cov_decim_4``                    58       58       hit
   ``cov_decim_8``                    57       53       hit
   ``cov_fifo_full``                  222      239      hit
   ``cov_fifo_no_credit``             2205     3250     hit
   ``cov_fifo_within_record``         49       41       hit
   ``cov_admit_while_stalled``        82       67       hit
   ``cov_drop_while_stalled``         24       22       hit
   ``cov_locked_write``               720      739      hit
   ``cov_commit_applied``             250      239      hit
   ``cov_refused_empty_mask``         3        3        hit
   ``cov_refused_zone_order``         5        5        hit
   ``cov_refused_overlap``            2        2        hit
   ``cov_refused_length``             8        8        hit
   ``cov_refused_mode``               3        3        hit
   ``cov_refused_scan``               4        4        hit
   ``cov_refused_geometry``           6        6        hit
   ``cov_refused_code``               58       65       hit
   ``cov_dither_in_distance``         587      575      hit
   ``cov_pair_first_zone``            62       58       hit
   ``cov_pair_later_zone``            59       50       hit
   ``cov_coded_last_zone``            112      110      hit
   ``cov_refused_in_flight``          319      347      hit
   ``cov_refused_period``             40       31       hit
   ``cov_refused_credit``             49       47       hit
   ``cov_frame_end_reversal``         475      469      hit
   ``cov_frame_end_table``            206      203      hit
   ``cov_chip_len_1``                 103      130      hit
   ``cov_chip_len_16``                146      104      hit
   ================================== ======== ======== ======

The covergroup bins are listed below with their counts.

.. table:: Covergroup bins hit

   =============================================== ======== ======== ======
   Point                                           LARGE    SMALL    Status
   =============================================== ======== ======== ======
   ``cg_line.cp_zones.four``                       36       32       hit
   ``cg_line.cp_zones.one``                        327      332      hit
   ``cg_line.cp_zones.three``                      25       25       hit
   ``cg_line.cp_zones.two``                        96       100      hit
   ``cg_line.cp_format.rf``                        403      392      hit
   ``cg_line.cp_format.iq_decim_2``                28       32       hit
   ``cg_line.cp_format.iq_decim_4``                24       37       hit
   ``cg_line.cp_format.iq_decim_8``                29       28       hit
   ``cg_line.cr_zones_format.four_x_iq_decim_2``   3        3        hit
   ``cg_line.cr_zones_format.four_x_iq_decim_4``   3        3        hit
   ``cg_line.cr_zones_format.four_x_iq_decim_8``   7        3        hit
   ``cg_line.cr_zones_format.four_x_rf``           23       23       hit
   ``cg_line.cr_zones_format.one_x_iq_decim_2``    19       19       hit
   ``cg_line.cr_zones_format.one_x_iq_decim_4``    11       24       hit
   ``cg_line.cr_zones_format.one_x_iq_decim_8``    16       19       hit
   ``cg_line.cr_zones_format.one_x_rf``            281      270      hit
   ``cg_line.cr_zones_format.three_x_iq_decim_2``  3        3        hit
   ``cg_line.cr_zones_format.three_x_iq_decim_4``  7        3        hit
   ``cg_line.cr_zones_format.three_x_iq_decim_8``  3        3        hit
   ``cg_line.cr_zones_format.three_x_rf``          12       16       hit
   ``cg_line.cr_zones_format.two_x_iq_decim_2``    3        7        hit
   ``cg_line.cr_zones_format.two_x_iq_decim_4``    3        7        hit
   ``cg_line.cr_zones_format.two_x_iq_decim_8``    3        3        hit
   ``cg_line.cr_zones_format.two_x_rf``            87       83       hit
   ``cg_line.cp_length.short_line``                367      382      hit
   ``cg_line.cp_length.mid_line``                  93       91       hit
   ``cg_line.cp_length.full_line``                 24       16       hit
   ``cg_record.cp_type.drop``                      11       11       hit
   ``cg_record.cp_type.line``                      500      489      hit
   ``cg_record.cp_direction.forward``              468      457      hit
   ``cg_record.cp_direction.reverse``              43       43       hit
   ``cg_record.cp_ready.always_ready``             349      346      hit
   ``cg_record.cp_ready.random_high``              117      97       hit
   ``cg_record.cp_ready.random_low``               29       46       hit
   ``cg_record.cp_ready.long_stall``               16       11       hit
   ``cg_code.cp_chips.one``                        5        18       hit
   ``cg_code.cp_chips.two_to_seven``               62       57       hit
   ``cg_code.cp_chips.eight_to_twelve``            33       23       hit
   ``cg_code.cp_chips.thirteen_to_sixteen``        74       52       hit
   ``cg_code.cp_chip_len.one``                     8        18       hit
   ``cg_code.cp_chip_len.sixteen``                 31       16       hit
   ``cg_code.cp_pair.first_zone``                  49       45       hit
   ``cg_code.cp_pair.later_zone``                  45       37       hit
   ``cg_coded_line.cp_pair_drop.shot_b_drop``      4        4        hit
   ``cg_coded_line.cp_comp_sat.saturated``         7        3        hit
   ``cg_coded_line.cp_coded_last.coded_last_zone`` 94       94       hit
   =============================================== ======== ======== ======
