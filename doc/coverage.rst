=====================================
Alaotra-BF Code Coverage
=====================================

1. Design
=========

The last CI run of release 1.6 (``make coverage`` on the runs of ``make test``,
362 Verilator runs) measured 1,257 of 1,259 line points (99.8 %) and 963 of 964
branch points (99.9 %) after the same 15 exclusions, with every one of the 366
cover points and bins hit in each build that has it. The points not reached
are two lines of a constant function in the B-mode detector's package and one
branch of the scan sequencer. The tables below are those of release 1.5.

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
``VL_DIR``, ``COMPILE_TIMEOUT``, ``TEST_TIMEOUT``, ``KNOWN_FAILURES``,
``TOP_LIST``, ``RUNNER`` and ``PDK_ROOT`` from the Makefile, and gives them
the Makefile's defaults when it is run alone.

.. table:: Settings

   ================ ================================= ================================================
   Variable         Default                           Meaning
   ================ ================================= ================================================
   COV_DIR          ``build/coverage``                runs, merged data and report
   COV_RUNS         ``COV_DIR``                       runs to measure, laid out as <build>/<kind>/<name>
   COV_MIN          90                                minimum total line and branch figure in percent
   COV_EXCLUSIONS   ``dv/coverage/exclusions.txt``    excluded points with their reasons
   COV_WAIVERS      ``dv/coverage/cover_waivers.txt`` waived cover points with their reasons
   VL_OPT           ``OPT_FAST=-O1 OPT_SLOW=-O0``     C++ optimization of the Verilator builds
                    ``OPT_GLOBAL=-O1``
   VL_XFLAGS        ``--x-assign unique``             X handling of the Verilator builds
                    ``--x-initial unique``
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

The runs of the CI run of release 1.5 on a clean clone, which measured the
figures of section 4, are listed below.

.. table:: Runs

   ================================= ====== ====== ====== ======
   Testbench                         Build  Runs   Passed Failed
   ================================= ====== ====== ====== ======
   Unit testbenches (15)             LARGE  15     15     0
   Unit testbenches (15)             SMALL  15     15     0
   Top-level tests (118)             LARGE  118    118    0
   Top-level tests (118)             SMALL  118    118    0
   ================================= ====== ====== ====== ======

Every run passed. The
unit testbenches include ``tb_model_selftest``, which runs no RTL and adds no
point.

The two Verilator builds of the top-level testbench take most of the time.
With ``JOBS=3`` they took 10 and 14 minutes at a load average near 8. While
other builds kept the load average between 20 and 40 they took 19 to 35
minutes, and one of them ran past the 3,000 s limit of ``COMPILE_TIMEOUT``.
The limit of both targets is therefore 4,800 s. For release 1.4 both builds
took about 75 minutes with ``JOBS=3``, at a load average between 24 and 41,
and the 192 runs then took 20 minutes. In the CI run of release 1.5 that
measured the figures below, on a clean clone with nothing else running on an
8-core machine, both builds took 18 minutes side by side, and the 266 runs
took 3 minutes after them.

4. Figures
==========

The figures per unit folder and in total are listed below. They were
measured on release 1.5 by ``make coverage`` over the Verilator runs of the
CI run of section 3 (``COV_RUNS`` set to the test target's ``verilator``
folder, as in CI), with the exclusions of section 5. The exclusions were
brought up to date after that run, because the release moved four excluded
lines and added three points that Verilator does not count or no input
reaches, and the report was made again from the same runs. All 284 cover
points were hit. The 90 % limit is checked on every CI run.

.. table:: Coverage

   ========== ========================= ========================= ================
   Unit       Lines reached             Branches reached          Target
   ========== ========================= ========================= ================
   apod       66 / 66 (100.0 %)         18 / 18 (100.0 %)         ``coverage``
   blend      31 / 31 (100.0 %)         26 / 26 (100.0 %)         ``coverage``
   common     12 / 12 (100.0 %)         20 / 20 (100.0 %)         ``coverage``
   comp       83 / 83 (100.0 %)         28 / 28 (100.0 %)         ``coverage``
   delay      79 / 79 (100.0 %)         41 / 41 (100.0 %)         ``coverage``
   doppler    245 / 245 (100.0 %)       170 / 170 (100.0 %)       ``coverage``
   fir        38 / 38 (100.0 %)         12 / 12 (100.0 %)         ``coverage``
   focus      99 / 99 (100.0 %)         67 / 67 (100.0 %)         ``coverage``
   ingest     55 / 55 (100.0 %)         34 / 34 (100.0 %)         ``coverage``
   iq         114 / 114 (100.0 %)       66 / 66 (100.0 %)         ``coverage``
   packer     39 / 39 (100.0 %)         56 / 56 (100.0 %)         ``coverage``
   regfile    203 / 203 (100.0 %)       186 / 186 (100.0 %)       ``coverage``
   scan       66 / 66 (100.0 %)         139 / 140 (99.3 %)        ``coverage``
   top        6 / 6 (100.0 %)           0 / 0                     ``coverage``
   tx         37 / 37 (100.0 %)         48 / 48 (100.0 %)         ``coverage``
   total      1173 / 1173 (100.0 %)     911 / 912 (99.9 %)        ``coverage``
   ========== ========================= ========================= ================

The figures of each build alone are listed below.

.. table:: Coverage per build

   ========== ========================= ========================= ================
   Build      Lines reached             Branches reached          Target
   ========== ========================= ========================= ================
   LARGE      1167 / 1167 (100.0 %)     901 / 904 (99.7 %)        ``coverage``
   SMALL      1171 / 1171 (100.0 %)     909 / 910 (99.9 %)        ``coverage``
   ========== ========================= ========================= ================

The large build alone misses two branch points that the small build
reaches, the arms of ``alb_regfile_decode`` that answer for rings beyond its
own count, because it has all eight. Each build also has points that the
other has not, such as the output paths of ``alb_doppler_out`` for its own
number of samples per clock.

The unit ``top`` is ``rtl/alb_top.sv`` and ``common`` holds the RAM and
synchronizer wrappers. The package files carry no point. The exclusions of
section 5 remove 58 points. In release 1.4 nine line points were not
reached, the case arms of the two functions of ``alb_iq_decim`` that give the
slot and flush counts of each decimation factor and the case arms of the
chip-sign function of ``alb_tx_gen``. Each of these arms held only a
``return``, which Verilator does not count (section 5). The arms now assign a
result that the function returns at its end, as does the angle table of the
compound CORDIC, and every one of them is reached in both builds. The
one branch point not reached is the hold at 2\ :sup:`24` - 1 of the cycle
count that times the members of an ensemble or the looks of a compound line
(line 334 of ``alb_scan_seq``),
which a line reaches only after 0.26 s in flight, far longer than any test
runs. The macro path of the RAM
wrappers is reached only by the RAM unit testbench, which maps the arrays to
the PDK's macro models.

5. Exclusions
=============

A point is excluded only if no input can reach it or if Verilator cannot
count it. Each exclusion is a line of ``dv/coverage/exclusions.txt`` with the
file, the line or range, the kind of point and the reason. The report lists
any exclusion that matches no point and any excluded point that was reached,
to show at the next run an exclusion that an RTL change has made stale.
The exclusions are listed below.

.. table:: Exclusions

   ======================================= ======== ======= ==========================================================
   File                                    Lines    Points  Reason
   ======================================= ======== ======= ==========================================================
   ``rtl/common/alb_ram_1p.sv``            37-74    22      macro table and tiling search, evaluated only for localparams
   ``rtl/common/alb_ram_2p.sv``            38-66    13      macro table and tiling search, evaluated only for localparams
   ``rtl/iq/alb_iq_fir.sv``                47-62    8       tap map and factor decode, evaluated only for localparams
   ``rtl/iq/alb_iq_mixer.sv``              138-144  2       quarter-wave table, evaluated only for a localparam
   ``rtl/delay/alb_delay_mem.sv``          436      1       ``taps_loaded`` serves only the assertion ``taps_loaded_a``
   ``rtl/ingest/alb_adc_ingest.sv``        189      1       default of a three-state enum, the fourth encoding is never assigned
   ``rtl/regfile/alb_regfile_commit.sv``   401      1       default of a four-state enum in two bits
   ``rtl/regfile/alb_regfile_decode.sv``   358      1       ring field default, address bits 1:0 are always zero
   ``rtl/regfile/alb_regfile_tables.sv``   218      1       ring field default, address bits 1:0 are always zero
   ``rtl/doppler/alb_compound_cordic.sv``  122      1       default of a thirteen-step enum in four bits
   ``rtl/focus/alb_focus_root.sv``         100      1       implicit ``else`` of the stage guard, one digit per stage
   ``rtl/apod/alb_apod_sum.sv``            253      1       upper saturation of the ring sum, unreachable
   ``rtl/apod/alb_apod_sum.sv``            255      1       lower saturation of the ring sum, unreachable
   ``rtl/iq/alb_iq_demod.sv``              166-167  2       clipping arms of ``sat18``, not counted by Verilator
   ``rtl/doppler/alb_compound_flush.sv``   114-115  2       clipping arms of ``sat18``, not counted by Verilator
   ======================================= ======== ======= ==========================================================

The saturation limits of ``alb_apod_sum`` stay in the RTL as part of the
rounding rule. With FIR data from -32768 to 32767 and weights up to 32768,
eight rings sum to at most 8 (32767 x 32768), which rounds to 131068, and to at
least 8 (-32768 x 32768), which rounds to -131072. Neither passes the 18-bit
limits, and both arms are unreachable in either build from legal inputs. In
the runs of section 3, which start from a random register state, ``tb_apod``
nevertheless reaches the upper arm in both builds and the lower arm in the
small build, every top-level run reaches the lower arm four times in the
large build and twice in the small build, and ``tb_ingest`` reaches the excluded default of
``alb_adc_ingest``. The report lists these exclusions as reached. Each of them
is reached from the random start of registers that are not reset (the sum
registers of ``alb_apod_sum`` and the state of ``alb_adc_ingest`` before the
first reset), not from legal inputs.

Verilator 5.052 does not count an ``if`` arm or a ``case`` arm that holds only
a ``return`` inside a function. A reduced case with one such function, driven
past both limits, shows the clipped values at the output and a count of 0 on
both arms. A second reduced case drives one ``case`` statement through every
arm in two functions. The arms that return count 0, and the same arms written
as assignments to a result count every call. The two arms of ``sat18`` in
``alb_iq_demod`` and in ``alb_compound_flush`` are excluded. Their
behavior is checked by ``tb_iq``, which clips 19 IQ lines in each build and
compares every sample with its model, and by ``tb_doppler``, which saturates
compound outputs at both limits against its model.

The root of ``alb_focus_root`` takes one digit per stage (``DIGITS_PER_STAGE``
is 1), so the guard at line 100 holds on every stage and its implicit ``else``
cannot run in either build.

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
   ``cp_members``           2, 3 to 8, 9 to 15, 16      members M of a Doppler line
   ``cp_wall``              none, one, two, three       wall filter order K of a Doppler line
   ``cp_gate``              one, two, four, eight       cells G summed by the range gate
   ``cp_decim``             four, eight                 decimation factor D of a Doppler line
   ``cp_late``              late member                 a Doppler line with a late member
   ``cp_drop``              Doppler drop                a Doppler line dropped whole
   ``cp_mask_size``         1 to NUM_RINGS              rings in the transmit mask of an STA record
   ``cp_first_ring``        each ring of the build      lowest ring of the transmit mask
   ``cp_last_ring``         each ring of the build      highest ring of the transmit mask
   ``cp_shift``             h = 0 to 3                  output shift of the STA line
   ``cp_mode``              rf, iq                      output mode of the STA line
   ``cp_saturation``        saturated                   an STA record with the saturation flag
   ``cp_delay_range``       out of window               an STA record with the delay-range flag
   ``cp_drop``              STA drop                    an STA line dropped whole
   ======================== =========================== ==========================================================

The bins of coded, inverted and Doppler lines are sampled by the top-level
scoreboard with the line's settings, because a drop record carries no masks
and no header field gives the chip counts, the number of firings or the
ensemble. A Doppler record (header bit 5) is counted by the monitor but not
sampled in ``cg_line``, because its word count is 4 C / G and gives no
factor.

6.2 Counting
------------

Verilator counts a cover property once for every clock at which it matches,
and a covergroup bin once for every sample that falls into it. The counts are
summed over the runs of each build. The report lists every point with its count
in each build and the runs that hit it. A point that a build does not have
(the lanes 2 and 3 and the STA bins of rings 5 to 7 in the small build) is
shown as ``-`` and is not judged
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

Every one of the 366 cover points of release 1.6 is hit in each build that
has it, and none is waived. The counts below were read from the report of release 1.4 and
list its 236 points. The 48 points that release 1.5 added, most of them for
compound lines, are counted in the report of ``make coverage`` and were
all hit in the CI run of section 3. The counts of the table
are summed over the runs of each build, and ``-`` marks a point that the
build does not have.

The cover properties are listed below with their counts.

.. table:: Cover properties

   ================================== ====================== ====== ====== ======
   Point                              Module                 LARGE  SMALL  Status
   ================================== ====================== ====== ====== ======
   ``cov_reset_in_stalled_line``      ``alb_top``            5      5      hit
   ``cov_ring_join_lane0``            ``alb_apod_sum``       6458   6831   hit
   ``cov_ring_join_lane1``            ``alb_apod_sum``       8633   7997   hit
   ``cov_ring_join_lane2``            ``alb_apod_sum``       4393   -      hit
   ``cov_ring_join_lane3``            ``alb_apod_sum``       6837   -      hit
   ``cov_full_weight_past_line``      ``alb_apod_sum``       707    1495   hit
   ``cov_ramp_weight_past_line``      ``alb_apod_sum``       259    599    hit
   ``cov_range_past_line``            ``alb_apod_sum``       210    227    hit
   ``cov_sta_range``                  ``alb_apod_sum``       15647  11138  hit
   ``cov_sta_clamp_unweighted``       ``alb_apod_sum``       6209   3000   hit
   ``cov_crossfade_at_line_end``      ``alb_zone_blend``     3      3      hit
   ``cov_zones_1``                    ``alb_zone_blend``     1981   2018   hit
   ``cov_zones_2``                    ``alb_zone_blend``     370    425    hit
   ``cov_zones_3``                    ``alb_zone_blend``     204    118    hit
   ``cov_zones_4``                    ``alb_zone_blend``     126    120    hit
   ``cov_shot_b``                     ``alb_zone_blend``     658    590    hit
   ``cov_shot_b_first_zone``          ``alb_zone_blend``     299    287    hit
   ``cov_invert_shot_b``              ``alb_zone_blend``     336    273    hit
   ``cov_invert_first_zone``          ``alb_zone_blend``     163    132    hit
   ``cov_invert_later_zone``          ``alb_zone_blend``     173    141    hit
   ``cov_shot_b_past_ramp``           ``alb_zone_blend``     19982  45785  hit
   ``cov_line_saturation``            ``alb_zone_blend``     31230  53915  hit
   ``cov_sta_single_firing``          ``alb_zone_blend``     23     33     hit
   ``cov_sta_later_firing``           ``alb_zone_blend``     551    287    hit
   ``cov_sta_shift_3``                ``alb_zone_blend``     276    74     hit
   ``cov_sta_saturation``             ``alb_zone_blend``     1861   3431   hit
   ``cov_flags_kept_by_member``       ``alb_zone_blend``     372    333    hit
   ``cov_chips_one``                  ``alb_pulse_comp``     10     61     hit
   ``cov_chips_short``                ``alb_pulse_comp``     192    277    hit
   ``cov_chips_mid``                  ``alb_pulse_comp``     246    208    hit
   ``cov_chips_long``                 ``alb_pulse_comp``     249    152    hit
   ``cov_len_one``                    ``alb_pulse_comp``     22     98     hit
   ``cov_len_max``                    ``alb_pulse_comp``     86     41     hit
   ``cov_shot_b``                     ``alb_pulse_comp``     237    239    hit
   ``cov_shot_b_unpaired``            ``alb_pulse_comp``     13     19     hit
   ``cov_invert_bypass``              ``alb_pulse_comp``     266    199    hit
   ``cov_corr_sat``                   ``alb_pulse_comp``     415    477    hit
   ``cov_word_cross_lane0``           ``alb_delay_mem``      343087 706392 hit
   ``cov_word_cross_lane1``           ``alb_delay_mem``      353524 700786 hit
   ``cov_word_cross_lane2``           ``alb_delay_mem``      372851 -      hit
   ``cov_word_cross_lane3``           ``alb_delay_mem``      376544 -      hit
   ``cov_index_step_mid_word``        ``alb_delay_mem``      447023 762706 hit
   ``cov_index_held``                 ``alb_delay_mem``      26774  21904  hit
   ``cov_held_at_high``               ``alb_delay_mem``      297    34     hit
   ``cov_held_below``                 ``alb_delay_mem``      6225   5984   hit
   ``cov_clamp_high_past_line``       ``alb_delay_mem``      128    256    hit
   ``cov_clamp_low_past_line``        ``alb_delay_mem``      384    512    hit
   ``cov_wall_0``                     ``alb_doppler``        54     61     hit
   ``cov_wall_1``                     ``alb_doppler``        134    127    hit
   ``cov_wall_2``                     ``alb_doppler``        71     87     hit
   ``cov_wall_3``                     ``alb_doppler``        49     33     hit
   ``cov_gate_1``                     ``alb_doppler``        91     96     hit
   ``cov_gate_2``                     ``alb_doppler``        147    102    hit
   ``cov_gate_4``                     ``alb_doppler``        34     78     hit
   ``cov_gate_8``                     ``alb_doppler``        36     32     hit
   ``cov_ensemble_2``                 ``alb_doppler``        18     25     hit
   ``cov_ensemble_16``                ``alb_doppler``        68     63     hit
   ``cov_exp_zero``                   ``alb_doppler_norm``   8012   7354   hit
   ``cov_exp_max``                    ``alb_doppler_norm``   1      1      hit
   ``cov_round_carry``                ``alb_doppler_norm``   163    129    hit
   ``cov_word_past_line``             ``alb_fir_bank``       576    1152   hit
   ``cov_anchor_past_line``           ``alb_focus_law``      1952   640    hit
   ``cov_delay_past_line``            ``alb_focus_law``      60     63     hit
   ``cov_sta_round_up``               ``alb_focus_twoway``   174292 141853 hit
   ``cov_sta_round_down``             ``alb_focus_twoway``   174429 141142 hit
   ``cov_overrange_seen``             ``alb_adc_ingest``     161    137    hit
   ``cov_overrange_blanked``          ``alb_adc_ingest``     26     16     hit
   ``cov_test_pattern_mismatch``      ``alb_adc_ingest``     744    595    hit
   ``cov_coded_blank_beyond_pattern`` ``alb_adc_ingest``     323    241    hit
   ``cov_sta_blank_late_ring``        ``alb_adc_ingest``     1804   1575   hit
   ``cov_sta_overrange_blanked``      ``alb_adc_ingest``     3      5      hit
   ``cov_overrange_kept_by_member``   ``alb_adc_ingest``     47     47     hit
   ``cov_decim_2``                    ``alb_iq_demod``       96     93     hit
   ``cov_decim_4``                    ``alb_iq_demod``       1212   1185   hit
   ``cov_decim_8``                    ``alb_iq_demod``       741    768    hit
   ``cov_sat_kept_by_member``         ``alb_iq_demod``       63     60     hit
   ``cov_fifo_full``                  ``alb_line_packer``    222    237    hit
   ``cov_fifo_no_credit``             ``alb_line_packer``    2205   3248   hit
   ``cov_fifo_within_record``         ``alb_line_packer``    58     54     hit
   ``cov_admit_while_stalled``        ``alb_line_packer``    130    99     hit
   ``cov_drop_while_stalled``         ``alb_line_packer``    25     25     hit
   ``cov_inverted_record``            ``alb_line_packer``    159    149    hit
   ``cov_inverted_drop``              ``alb_line_packer``    4      5      hit
   ``cov_doppler_record``             ``alb_line_packer``    240    238    hit
   ``cov_doppler_drop``               ``alb_line_packer``    2      2      hit
   ``cov_pri_late_trailer``           ``alb_line_packer``    22     20     hit
   ``cov_sta_record``                 ``alb_line_packer``    154    135    hit
   ``cov_sta_drop``                   ``alb_line_packer``    3      2      hit
   ``cov_locked_write``               ``alb_regfile``        723    756    hit
   ``cov_commit_applied``             ``alb_regfile_commit`` 524    527    hit
   ``cov_refused_empty_mask``         ``alb_regfile_commit`` 10     10     hit
   ``cov_refused_zone_order``         ``alb_regfile_commit`` 7      7      hit
   ``cov_refused_overlap``            ``alb_regfile_commit`` 2      2      hit
   ``cov_refused_length``             ``alb_regfile_commit`` 15     23     hit
   ``cov_refused_mode``               ``alb_regfile_commit`` 36     32     hit
   ``cov_refused_scan``               ``alb_regfile_commit`` 4      4      hit
   ``cov_refused_geometry``           ``alb_regfile_commit`` 6      6      hit
   ``cov_refused_code``               ``alb_regfile_commit`` 90     84     hit
   ``cov_refused_doppler``            ``alb_regfile_commit`` 85     78     hit
   ``cov_refused_sta``                ``alb_regfile_commit`` 78     76     hit
   ``cov_refused_sta_beside_other``   ``alb_regfile_commit`` 32     28     hit
   ``cov_applied_sta``                ``alb_regfile_commit`` 72     68     hit
   ``cov_refused_code_invert``        ``alb_regfile_commit`` 35     31     hit
   ``cov_applied_invert_loose_chips`` ``alb_regfile_commit`` 41     50     hit
   ``cov_dither_in_distance``         ``alb_scan_encoder``   1042   993    hit
   ``cov_invert_eighth_shot``         ``alb_scan_seq``       7      6      hit
   ``cov_pair_first_zone``            ``alb_scan_seq``       287    278    hit
   ``cov_pair_later_zone``            ``alb_scan_seq``       377    300    hit
   ``cov_invert_first_zone``          ``alb_scan_seq``       190    165    hit
   ``cov_invert_later_zone``          ``alb_scan_seq``       163    117    hit
   ``cov_invert_last_zone``           ``alb_scan_seq``       106    57     hit
   ``cov_coded_last_zone``            ``alb_scan_seq``       286    264    hit
   ``cov_invert_with_pair``           ``alb_scan_seq``       134    95     hit
   ``cov_member_late``                ``alb_scan_seq``       124    87     hit
   ``cov_member_waits_due``           ``alb_scan_seq``       1143   1176   hit
   ``cov_ensemble_2``                 ``alb_scan_seq``       21     25     hit
   ``cov_ensemble_16``                ``alb_scan_seq``       32     32     hit
   ``cov_doppler_paired``             ``alb_scan_seq``       210    198    hit
   ``cov_doppler_inverted``           ``alb_scan_seq``       143    75     hit
   ``cov_doppler_coded``              ``alb_scan_seq``       332    338    hit
   ``cov_doppler_zones``              ``alb_scan_seq``       617    419    hit
   ``cov_sta_one_ring``               ``alb_scan_seq``       25     32     hit
   ``cov_sta_every_ring``             ``alb_scan_seq``       19     40     hit
   ``cov_sta_outer_ring``             ``alb_scan_seq``       103    73     hit
   ``cov_refused_in_flight``          ``alb_scan_walk``      912    974    hit
   ``cov_refused_period``             ``alb_scan_walk``      112    74     hit
   ``cov_refused_credit``             ``alb_scan_walk``      283    303    hit
   ``cov_frame_end_reversal``         ``alb_scan_walk``      1015   979    hit
   ``cov_frame_end_table``            ``alb_scan_walk``      532    523    hit
   ``cov_chip_len_1``                 ``alb_tx_gen``         137    213    hit
   ``cov_chip_len_16``                ``alb_tx_gen``         209    169    hit
   ``cov_invert_latched``             ``alb_tx_gen``         366    298    hit
   ``cov_invert_cuts_pattern``        ``alb_tx_gen``         22     33     hit
   ``cov_sta_cuts_pattern``           ``alb_tx_gen``         49     58     hit
   ================================== ====================== ====== ====== ======

The covergroup bins are listed below with their counts.

.. table:: Covergroup bins hit

   =================================================== ===== ===== ======
   Point                                               LARGE SMALL Status
   =================================================== ===== ===== ======
   ``cg_line.cp_zones.four``                           58    63    hit
   ``cg_line.cp_zones.one``                            603   577   hit
   ``cg_line.cp_zones.three``                          36    38    hit
   ``cg_line.cp_zones.two``                            157   161   hit
   ``cg_line.cp_format.rf``                            687   656   hit
   ``cg_line.cp_format.iq_decim_2``                    75    71    hit
   ``cg_line.cp_format.iq_decim_4``                    40    59    hit
   ``cg_line.cp_format.iq_decim_8``                    52    53    hit
   ``cg_line.cr_zones_format.four_x_iq_decim_2``       5     5     hit
   ``cg_line.cr_zones_format.four_x_iq_decim_4``       5     5     hit
   ``cg_line.cr_zones_format.four_x_iq_decim_8``       9     9     hit
   ``cg_line.cr_zones_format.four_x_rf``               39    44    hit
   ``cg_line.cr_zones_format.one_x_iq_decim_2``        62    54    hit
   ``cg_line.cr_zones_format.one_x_iq_decim_4``        19    42    hit
   ``cg_line.cr_zones_format.one_x_iq_decim_8``        35    36    hit
   ``cg_line.cr_zones_format.one_x_rf``                487   445   hit
   ``cg_line.cr_zones_format.three_x_iq_decim_2``      3     3     hit
   ``cg_line.cr_zones_format.three_x_iq_decim_4``      7     3     hit
   ``cg_line.cr_zones_format.three_x_iq_decim_8``      3     3     hit
   ``cg_line.cr_zones_format.three_x_rf``              23    29    hit
   ``cg_line.cr_zones_format.two_x_iq_decim_2``        5     9     hit
   ``cg_line.cr_zones_format.two_x_iq_decim_4``        9     9     hit
   ``cg_line.cr_zones_format.two_x_iq_decim_8``        5     5     hit
   ``cg_line.cr_zones_format.two_x_rf``                138   138   hit
   ``cg_line.cp_length.short_line``                    520   512   hit
   ``cg_line.cp_length.mid_line``                      308   309   hit
   ``cg_line.cp_length.full_line``                     26    18    hit
   ``cg_record.cp_type.drop``                          14    14    hit
   ``cg_record.cp_type.line``                          1088  1057  hit
   ``cg_record.cp_direction.forward``                  1059  1028  hit
   ``cg_record.cp_direction.reverse``                  43    43    hit
   ``cg_record.cp_ready.always_ready``                 843   826   hit
   ``cg_record.cp_ready.random_high``                  160   140   hit
   ``cg_record.cp_ready.random_low``                   66    83    hit
   ``cg_record.cp_ready.long_stall``                   33    22    hit
   ``cg_code.cp_chips.one``                            5     24    hit
   ``cg_code.cp_chips.two_to_seven``                   94    101   hit
   ``cg_code.cp_chips.eight_to_twelve``                60    56    hit
   ``cg_code.cp_chips.thirteen_to_sixteen``            101   73    hit
   ``cg_code.cp_chip_len.one``                         10    28    hit
   ``cg_code.cp_chip_len.sixteen``                     35    22    hit
   ``cg_code.cp_pair.first_zone``                      66    65    hit
   ``cg_code.cp_pair.later_zone``                      76    77    hit
   ``cg_coded_line.cp_pair_drop.shot_b_drop``          4     4     hit
   ``cg_coded_line.cp_comp_sat.saturated``             7     3     hit
   ``cg_coded_line.cp_coded_last.coded_last_zone``     150   156   hit
   ``cg_invert_line.cp_invert_first.first_zone``       87    79    hit
   ``cg_invert_line.cp_invert_later.later_zone``       21    29    hit
   ``cg_invert_line.cp_invert_last.last_zone``         91    83    hit
   ``cg_invert_line.cp_invert_by_pair.next_to_pair``   18    18    hit
   ``cg_invert_line.cp_invert_reserved.reserved_code`` 62    60    hit
   ``cg_invert_line.cp_eight_firings.eight``           66    56    hit
   ``cg_invert_line.cp_invert_drop.inverted_drop``     1     1     hit
   ``cg_doppler_line.cp_members.two``                  16    19    hit
   ``cg_doppler_line.cp_members.three_to_eight``       152   151   hit
   ``cg_doppler_line.cp_members.nine_to_fifteen``      20    18    hit
   ``cg_doppler_line.cp_members.sixteen``              31    31    hit
   ``cg_doppler_line.cp_wall.none``                    38    35    hit
   ``cg_doppler_line.cp_wall.one``                     110   108   hit
   ``cg_doppler_line.cp_wall.two``                     52    64    hit
   ``cg_doppler_line.cp_wall.three``                   19    12    hit
   ``cg_doppler_line.cp_gate.one``                     66    73    hit
   ``cg_doppler_line.cp_gate.two``                     124   87    hit
   ``cg_doppler_line.cp_gate.four``                    15    54    hit
   ``cg_doppler_line.cp_gate.eight``                   14    5     hit
   ``cg_doppler_line.cp_decim.eight``                  74    76    hit
   ``cg_doppler_line.cp_decim.four``                   145   143   hit
   ``cg_doppler_line.cp_late.late_member``             9     12    hit
   ``cg_doppler_line.cp_drop.doppler_drop``            1     1     hit
   ``cg_sta_line.cp_mask_size.size[0]``                19    24    hit
   ``cg_sta_line.cp_mask_size.size[1]``                20    24    hit
   ``cg_sta_line.cp_mask_size.size[2]``                20    14    hit
   ``cg_sta_line.cp_mask_size.size[3]``                14    16    hit
   ``cg_sta_line.cp_mask_size.size[4]``                4     32    hit
   ``cg_sta_line.cp_mask_size.size[5]``                18    -     hit
   ``cg_sta_line.cp_mask_size.size[6]``                24    -     hit
   ``cg_sta_line.cp_mask_size.size[7]``                11    -     hit
   ``cg_sta_line.cp_first_ring.ring[0]``               73    66    hit
   ``cg_sta_line.cp_first_ring.ring[1]``               14    22    hit
   ``cg_sta_line.cp_first_ring.ring[2]``               9     13    hit
   ``cg_sta_line.cp_first_ring.ring[3]``               14    4     hit
   ``cg_sta_line.cp_first_ring.ring[4]``               6     5     hit
   ``cg_sta_line.cp_first_ring.ring[5]``               5     -     hit
   ``cg_sta_line.cp_first_ring.ring[6]``               8     -     hit
   ``cg_sta_line.cp_first_ring.ring[7]``               1     -     hit
   ``cg_sta_line.cp_last_ring.ring[0]``                1     8     hit
   ``cg_sta_line.cp_last_ring.ring[1]``                1     1     hit
   ``cg_sta_line.cp_last_ring.ring[2]``                1     9     hit
   ``cg_sta_line.cp_last_ring.ring[3]``                9     33    hit
   ``cg_sta_line.cp_last_ring.ring[4]``                9     59    hit
   ``cg_sta_line.cp_last_ring.ring[5]``                9     -     hit
   ``cg_sta_line.cp_last_ring.ring[6]``                21    -     hit
   ``cg_sta_line.cp_last_ring.ring[7]``                79    -     hit
   ``cg_sta_line.cp_shift.h[0]``                       26    26    hit
   ``cg_sta_line.cp_shift.h[1]``                       20    26    hit
   ``cg_sta_line.cp_shift.h[2]``                       48    47    hit
   ``cg_sta_line.cp_shift.h[3]``                       36    11    hit
   ``cg_sta_line.cp_mode.iq``                          26    26    hit
   ``cg_sta_line.cp_mode.rf``                          104   84    hit
   ``cg_sta_line.cp_saturation.saturated``             108   92    hit
   ``cg_sta_line.cp_delay_range.out_of_window``        98    66    hit
   ``cg_sta_line.cp_drop.sta_drop``                    1     1     hit
   =================================================== ===== ===== ======
