=================================
Alaotra-BF Verification
=================================

1. Approach
===========

The block is verified at two levels. The hardest units have testbenches of
their own, each with an independent model written from the specification. The
whole block is verified by one top-level testbench whose transaction-level
reference model maps a line configuration, the crossing cycle and the ADC pin
history to the expected record, bit for bit, and to the expected firing times.
The reference model and the top-level tests were written from the
specification without reading the RTL. A NumPy and SciPy float model checks the
accuracy target on data captured from the top-level testbench.

Every testbench is module-based SystemVerilog with tasks, runs in the simulator
and in Verilator, in both builds, with fixed seeds and assertions on, and ends
with one summary line of passed and failed checks. A cycle watchdog ends every
run that hangs. ``make test`` runs them all and ``.ci/run`` calls it.

2. Unit testbenches
===================

The unit testbenches are listed below with what each checks.

.. list-table:: Unit testbenches
   :header-rows: 1

   * - Testbench
     - Checks
   * - ``tb_regfile``
     - every register and table read back, PSLVERR cases, byte strobes, commit at a frame boundary under random APB traffic, every commit check, the freeze while armed, derived ramp increments, counters and flags with events in the clear cycle, reset in mid-access and an access in the first cycle after reset
   * - ``tb_scan``
     - quadrature decoding with glitches, illegal transitions and index pulses, crossing-to-fire latency in both directions and under filter changes, refusals of each kind, dither with hysteresis and an armed commit, commit at a reversal, arming after enable and after a table swap, zone descriptors and dead time
   * - ``tb_tx``
     - every zone's pulser words against the pattern table for random delays
   * - ``tb_ingest``
     - acquisition timing and alignment for random receive origins and deskews, blanking, overrange mask and the ramp test-pattern checker with injected errors
   * - ``tb_delay``
     - read windows, tap offsets, phases and clamps for real focus laws and for laws with slopes 0 to 16, the index crossing a word boundary at every lane, over consecutive firings
   * - ``tb_focus``
     - every delay of every lane against the exact real-valued law over 24 random legal geometries per build, consecutive firings, output timing, an illegal geometry
   * - ``tb_fir``
     - bit-exact output for every phase and bank, tap 0 at every window offset, saturation, and the response of a windowed-sinc bank to full-scale tones up to 0.3 of the sample rate against the theoretical response of its coefficients
   * - ``tb_apod``
     - weights, weighting and summation bit-exact, rings joining at every lane of a word, ramp lengths 0, 1 and random, range and saturation flags
   * - ``tb_blend``
     - one to four zones with random starts and blends, a crossfade at the last sample of the line, a buffer preloaded with an earlier line's data, firing-done timing, the RF path through the IQ unit
   * - ``tb_iq``
     - NCO, mixer and decimating filters bit-exact for all three factors, random NCO values and line lengths, consecutive RF and IQ lines, output completion time
   * - ``tb_packer``
     - records bit-exact under random and long stalls, drop records when the FIFO is full, credit, IQ record sizes, reset in mid-line while the output is stalled
   * - ``tb_ram``
     - the RAM wrappers mapped onto the kit's macro models against their behavioural form

3. Top-level tests
==================

The top-level tests are listed in ``dv/tests/top_tests.txt``. Each runs in both
builds unless the list says otherwise, and tests tagged ``long`` run only from
the measured make targets of section 4. The test list maps onto the
requirements and the design review as below.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - Purpose
   * - ``regs``
     - register map, reset values and access rules through the top
   * - ``rf_single_zone``, ``multi_zone``
     - RF lines through every ring, one to four zones, against the reference model
   * - ``stall_traffic``, ``long_stall_drop``, ``fifo_refusal``
     - random stalls and APB traffic, drop records, refusal for lack of FIFO room
   * - ``corner_word_boundary``, ``corner_join_mid_word``, ``corner_crossfade_end``, ``corner_reversal``, ``reset_mid_line``
     - the corner cases of the requirements
   * - ``dr1_zone_origin``, ``dr2_stale_buffer``, ``dr4_centre_ring``, ``dr6_disable_commit``, ``dr11_full_line``, ``dr14_grid_geometry``
     - the design review findings of the same names
   * - ``dither_commit``, ``reversal_commit``
     - frame ends under dither and at a reversal with a commit ready
   * - ``latency_constant``, ``latency_long``
     - the transmit latency over many lines in both directions under stalls and register traffic
   * - ``line_rate``
     - 32 kHz line rate with 4,096-sample lines and 60% random ready
   * - ``accuracy``, ``acq_timing``
     - capture for the float model, acquisition alignment
   * - ``encoder_errors``, ``tp_ramp``, ``delay_range_sat``
     - illegal transitions, ramp test pattern, delay-range and saturation flags
   * - ``iq_lines``, ``iq_rf_switch``
     - IQ lines for every factor, switches between RF and IQ across frames

4. Measured targets
===================

The requirements' targets are measured by the make targets below. Their
figures are reported in the README.

.. list-table:: Measured targets
   :header-rows: 1

   * - Make target
     - Measures
   * - ``make delay-accuracy``
     - share of exact delays and the largest error over random legal geometries, per build
   * - ``make accuracy``
     - RF error of captured lines against the float delay-and-sum model, tones up to 0.3 of the sample rate
   * - ``make latency``
     - transmit latency over 10,000 lines with random stalls and register traffic, both directions
   * - ``make line-rate``
     - refusals and drops at 32 kHz with 4,096-sample lines and 60% random ready
   * - ``make mutants``
     - the 30 drawn one-line faults against the unit tests named in ``dv/mutants/mutants.tsv``

5. Invariants
=============

The three invariants of the design are checked as below. Every fired line
yields exactly one line record or one drop record, in firing order, which the
top-level scoreboard checks on every test and the packer's assertions check on
every line. Table swaps happen only between frames, which the top level
asserts (no commit applied while a line is in flight) and the sequencer tests
check under dither and reversals. The delay error stays within its bound,
which ``tb_focus`` checks on every sample and every top-level record checks
through the exact model.
