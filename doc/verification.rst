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

For a synthetic transmit aperture (STA) line the model fires the rings of the
transmit mask in ascending order, each from its own ring alone with no
transmit delay, and blanks every ring from that pulse. It focuses each firing
with the two-way law of the specification in exact integer arithmetic. Within
a firing each ring's index is held at its running maximum before it is clamped
to the window, because the two-way law can fall near the probe. A sample whose
taps index differs from the law's index raises the delay-range flag, but only
where the transmitting and the receiving ring both have a non-zero weight. Each beam
sample is weighted by the transmitting ring's ramp, the firings are summed and
the output shift h is applied with saturation before the IQ path. The STA
tests also carry their own evaluation of the law, from which they find the
clamped samples that the window and far-field cases aim at. The point-target
tests find the focus of each scatterer from the front end's pulse and the paths
of every ring pair. The law is counted from acquisition index 0 at
T0 + ``rx_origin``, so with a non-zero origin each pair meets the echo at a
sample of its own, and the summed peak moves towards the probe and drops. The
peak must lie within one sample of that focus and reach 0.6 of the estimate
scaled by the coherence of the pairs there.

A compound line is modelled as M looks, each fired and timed as a Doppler
member and demodulated on its own, so the model's look pairs are those of an
IQ line of the same configuration. The estimate P of each look is summed
exactly over the window, and its angle, the applied phase and the phasor are
computed by the integer steps of the specification, with the angle table
written out in the model rather than taken from a package. Every look is
rotated and rounded once, the rotated looks are summed exactly, and the output
shift h is applied with saturation, whose flag joins the flags of the looks.
The phase words follow the pairs as the unsigned 16-bit values
Theta\ :sub:`1` to Theta\ :sub:`M-1`, and header beat 1 carries M in line and
drop records. The model admits the record at P + 80 and gives line done at
P + 83 + C + ceil((M - 1) / 2), where P is the cycle of the last IQ pair of
the last look at the processor, and the in-flight rule, the drop decision and
the refusals follow from these two cycles. The model's commit check adds the
COMPOUND cause with its rule on C skipped for decimation code 3. The model
self-test checks the angle on the axes and diagonals and against atan2 for
2,000 random estimates of every size, the phasor on the four quadrants and
every 97th phase against exp(-j 2 pi Theta / 65,536) within 4, rot(x, w\ :sub:`0`)
= 4 x, look 0 returned for a still target with M = 2\ :sup:`h`, quarter
turns undone, an empty and a one-cell window, saturation at h = 0 and not at
h = 5, the DR-50 corner worked by hand (16 looks whose pairs sit at -2\ :sup:`17`
in both parts, turned by pi / 4 through a one-cell window, summing to
-11,646,128 inside 25 bits), and the schedule, header, trailer and drop record
of a compound line.

A B-mode line is modelled as the IQ or compound line of the same set, whose
pairs the model turns into bytes with the package functions ``bmode_lambda``,
``bmode_gain``, ``bmode_level`` and ``bmode_byte``. The table T is computed
by ``bmode_log_table`` from its definition rather than copied from the
specification. The record carries bit 13 of header beat 0 and a byte count of
C, or C + 2 (M - 1) on a compound line. The bytes of the pairs come first,
followed on a compound line by the phase words, low byte first, and the last
payload beat is padded with zeros. The trailer is that of the same line
without the flag, and a dropped B-mode line gives a drop record with bit 13
set. The B-mode tests fire each set once without the flag and once with it,
over echoes that every line acquires alike, and compare every byte with their
own evaluation of the detector rule on the pairs of the line without the flag.
The model's byte function is held to the same rule on those pairs.
The detector arithmetic tests (``bmode_data_*``) plan their pairs instead.
Most of them set every ring to R = 0 and S = 0 with a single FIR tap, so the
test computes the pairs from the ADC values it places at the pins, holds the
model's pairs to that chain and compares every byte with the rule on them.

Every record passes the detector, whether its line has the flag or not. The
model therefore moves the admission and the line done of every record kind by
one constant, ``DETECTOR_LATENCY`` (16 cycles). Line done falls at L + 22 for
an RF line and at L + 34 + floor((3 D - 1) / SPC) for an IQ line, where L is
the cycle in which the last output word of the last firing leaves the blender.
It falls at P + 44 for a Doppler line in the large build and at P + 45 in the
small build, and at the compound cycles given above. The in-flight rule, the
drop decision and the refusals of every line kind follow from these cycles.

Every testbench is module-based SystemVerilog with tasks, runs in the simulator
and in Verilator, in both builds, with fixed seeds and assertions on, and ends
with one summary line of passed and failed checks. A cycle watchdog ends every
run that hangs. ``make test`` runs them all and ``.ci/run`` calls it.

The APB master of the top-level testbench and the bus driver of the register
file testbench drive a new random PWDATA in the setup phase and in every access
cycle of a read, with PSTRB 0, because a read gives PWDATA no meaning. A write
holds PWDATA and PSTRB through all of its cycles.

Every run starts from a random state drawn from its seed. The simulator runs
the design under test of the testbench (``alb_top``, or the unit under test) in
two states from random values, and Verilator builds every testbench with unique
values for X and randomizes every variable at start (``+verilator+rand+reset+2``).
The seed is ``SEED`` (1 unless set). Seed 0 is given to Verilator as
2147483647, because Verilator takes 0 as a request for a fresh seed. The random
top-level tests listed in ``SEED_TESTS`` also run in the simulator on each seed
of ``SEEDS`` (11, 23 and 37). Such a run is named after its test and seed (for
example ``top/multi_zone-seed23``) in the results and in
``dv/known_failures.txt``.

CI runs ``.ci/run``, which installs the packages it needs and runs its targets in
three lanes at once: ``make test`` followed by ``make coverage``, ``make formal``
followed by ``make formal-sim``, and ``make lint``, ``make elab`` and ``make
mutants``. Each target's log is printed whole when it ends, followed by a table
of every target's result and time, and the last line is the passed and failed
count of the tests. Verilator builds each testbench once per build, with its
coverage counters, in ``build/verilator``, and every Verilator run of ``make
test`` writes its coverage data, which CI measures (``COV_RUNS``) instead of
running the tests again. Verilator's lifetime optimizations are skipped, and
files that hold coroutines are compiled without optimization. In a CI run of
this revision on a clean clone with an empty home folder, the whole run took
2,533 s on the 8-core machine with nothing else running, and the longest lane
was ``make test`` (2,347 s, with 812 runs passed, none failed and no known
failure) followed by ``make coverage`` (175 s). ``make formal`` took 911 s,
``make mutants`` 401 s and ``make lint`` 86 s.

A new line mode must leave the older modes as they were. ``make
release-compare`` runs every short top-level test of an older release
(``OLD_RELEASE``, by default the last revision of release 1.5) in the
simulator, in both builds and with the same seeds, once on that release's RTL
and once on this one, with the testbench of this revision. The testbench names
registers, fields and widths that the older packages lack (the B-mode names
against release 1.5), so the script declares each missing one in a package of
the testbench copy and leaves the older RTL as it was. A capture module bound
into the testbench of both copies records every accepted stream beat, every
non-idle pulser word, every APB transfer and every interrupt edge with its
cycle, and the script compares the two records in order. Every record of
release 1.6 passes the 16 stages of the B-mode detector, so the stream beats
must carry the same data, last flag and reset bit, each one ``STREAM_OFFSET``
cycles (16) after the older one. Pulser words, transfers and interrupt edges
are compared cycle for cycle, and only the version field of the BUILD register
may differ.

Most tests wait for line done, or poll ``STATUS`` until no line is in flight,
before they go on. Each later commit, crossing and firing of the newer run
therefore comes up to 16 cycles later for every line done before it, and a
line fired later samples other pin values. The script pairs the records of the
two runs in order to tell these apart. A record whose header timestamp moved
belongs to a line fired in another cycle and is only counted. The timestamp
restarts at a reset, so a record after the first moved APB write is counted
the same way. Every other record must carry the same beats. The comparison was
checked on a copy of the ``corner_crossfade_end`` capture of the large build,
in which a stream beat moved by one cycle and a flipped payload bit were both
reported, the bit as a changed record, and with an offset of 0 every beat of
the unchanged copy was reported.

The script was run on the RTL of this revision for the 118 short tests of
release 1.5 at seed 1. Of the 236 test and build pairs, 7 were the same: the
pairs without stream beats of ``regs``, ``encoder_errors`` and ``tp_ramp`` in
both builds and ``apb_waits`` in the large build. No record fired in the same
cycle differed in a beat, so no older mode changed its samples. The records
of moved lines are checked only by the reference model of each test, which
every run on release 1.6 passed. The 229 differing pairs are grouped in the
table below.

.. list-table:: Differences from release 1.5
   :header-rows: 1

   * - Pairs
     - Tests
     - Differences
   * - 156
     - every test of two or more lines that is not listed below
     - records from the second or a later line come from lines fired up to 16 cycles later for each earlier line done, with the pulser words, transfers and interrupt edges that follow them. In ``doppler_random`` (large), ``dr6_disable_commit`` and ``sta_random`` (large) a ``STATUS`` or ``ERROR`` read also falls within 16 cycles of a line done.
   * - 23
     - ``compound_alternate``, ``compound_reset``, ``doppler_bmode``, ``doppler_reset``, ``dr33_record_masks``, ``reset_invert_shot_b``, ``reset_shot_b``, ``sta_alternate``, ``sta_refused``, ``sta_reset_ports``, ``sta_scan_reversal``, and ``doppler_refused`` (small)
     - every beat 16 cycles later, and the writes and reads that follow a line done 6 to 16 cycles later
   * - 14
     - ``acq_timing``, ``corner_crossfade_end``, ``corner_join_mid_word``, ``corner_word_boundary``, ``dither_commit``, ``dr4_centre_ring``, ``reset_mid_line``
     - every beat 16 cycles later, and the closing counter reads 6 to 8 cycles later
   * - 18
     - ``compound_stall_drop``, ``doppler_stall_drop``, ``fifo_refusal``, ``invert_stall_drop``, ``long_stall_drop``, ``pair_stall_drop``, ``sta_reset_counters``, ``sta_scan_counters``, ``sta_stall_drop``
     - beats that wait in the output FIFO leave when the sink is ready, 0 to 27 cycles later instead of 16, with the same data
   * - 5
     - ``latency_constant``, ``stall_traffic``, and ``line_rate`` (small)
     - beats as in the stall tests, ``STATUS.IN_FLIGHT`` and ``ERROR.SATURATION`` read within 16 cycles of a line done, and interrupt edges 16 cycles later
   * - 2
     - ``sta_scan_commit``
     - every beat 16 cycles later, and ``STATUS.IN_FLIGHT`` read within 16 cycles of a line done
   * - 10
     - ``linedone_doppler``, ``linedone_iq``, ``linedone_pair``, ``linedone_sta``, ``linedone_zoned``
     - the crossing decided in or after the cycle of line done fires on one release and is refused on the other, so ``ERROR.REFUSED``, ``CNT_FIRED`` and ``CNT_REFUSED`` read differently and one line more or less is recorded
   * - 1
     - ``apb_waits`` (small)
     - ``LINE_MODE`` read back as 0x0010_1030 on release 1.6 and 0x0000_1030 on release 1.5, because bit 20 is unused in release 1.5

The older RTL fails 22 of the runs, each on a changed version or timing.
``regs``, ``reset_invert_shot_b`` in both builds and ``sta_reset_line_done``
in the small build fail on the version 1.6 in BUILD. The five ``linedone``
tests, ``compound_refused``, ``sta_scan_commit`` and ``sta_scan_rate`` in both
builds and ``doppler_refused`` in the large build fail on a crossing, firing or
``STATUS.IN_FLIGHT`` read near a line done that comes 16 cycles earlier on
release 1.5. No read of the ``BMODE`` register at 0x0160 differed.

2. Unit testbenches
===================

The unit testbenches are listed below with what each checks. The model
self-test runs in ``make test`` as the unit entry ``unit/model_selftest``, in
both builds and in both simulators, like the testbenches of the RTL units.

.. list-table:: Unit testbenches
   :header-rows: 1

   * - Testbench
     - Checks
   * - ``tb_regfile``
     - every register and table read back, PSLVERR cases, byte strobes, commit at a frame boundary under random APB traffic, every commit check, the freeze while armed, derived ramp increments, counters and flags with events in the clear cycle, reset in mid-access and an access in the first cycle after reset, the Doppler registers with their unused bits and byte strobes, every refusal of the Doppler check and its legal neighbour, the Doppler fields left unchecked without the flag, random line and ensemble settings against the model, ``ERROR.PRI_LATE`` from its event with its interrupt and a clear in the event's cycle, ``LINE_MODE.COMPOUND`` and ``COMPOUND`` with their unused bits, byte strobes and the lock while armed, the flag and every field of ``compound_cfg_o`` changing together one cycle after the apply, each term of the COMPOUND check alone with its legal neighbour (M of 1, 2, 16 and 17, W\ :sub:`1` = W\ :sub:`0` and W\ :sub:`0` + 1, W\ :sub:`1` = C and C + 1 for D = 4 and 8, h of 5 and 6, RF mode, D = 2, and DOPPLER or STA beside the flag), decimation code 3 refused under MODE alone, the compound fields left unchecked without the flag, random compound settings against the model, their reset values, ``LINE_MODE.BMODE`` (bit 20), ``BMODE`` (0x0160, SLOPE in bits 11:0 and FLOOR in bits 31:16) and ``GAIN`` entries 0 to 32 (0x0600 to 0x0680, bits 15:0) read back with their unused bits, byte strobes and reset values, the lock while armed and their apply by the commit, the BMODE cause for RF mode and for DOPPLER, alone and beside other causes, the MODE cause alone for decimation code 3 in IQ mode with the flag, and version 1.6 in ``BUILD``
   * - ``tb_scan``
     - quadrature decoding with glitches, illegal transitions and index pulses, crossing-to-fire latency in both directions and under filter changes, refusals of each kind, dither with hysteresis and an armed commit, commit at a reversal, arming after enable and after a table swap, zone descriptors and dead time, Doppler ensembles of 2 to 16 members with plain, coded, paired and inverted zones, the start of every member against F\ :sub:`0` + m T and the dead-time rule with T above, equal to and one below a member's duration and T = 0, late members and the members due after them, refusals and an armed commit during an ensemble, a reset in its fourth member, compound lines whose looks follow the same member rules (M of 2, 4 and 16, late looks and the look due after them, four zones with coded, paired and inverted shots), with the compound flag and M in the metadata, crossings refused during the looks and during a flush of 400 cycles before line done, a commit armed in the flush applied after line done, a step decided in the cycle of line done refused and one decided in the next cycle fired, and compound, Doppler and plain lines in turn, and forward and reverse steps, illegal changes and index edges with the index preset first sampled at every edge from 10 to 20 after a reset, a scan enable and a swap decision, at filter settings 0 and 15, whose count, illegal transitions and index position are checked against the adoption rule (adopted up to edge 16 after a reset, counted otherwise), and ``meta.bmode`` equal to the active B-mode flag at the start of every line, also when the shadow flag changes without a commit
   * - ``tb_tx``
     - every zone's pulser words against the pattern table for random delays, and coded firings with one to 16 chips of 1 to 16 samples, negative and zero chips, patterns shorter than the chip, code B for a shot B and codes cut short by the next firing
   * - ``tb_ingest``
     - acquisition timing and alignment for random receive origins and deskews, blanking (over the code length for coded firings), the acquisition length of coded firings, overrange mask and the ramp test-pattern checker with injected errors, the split line-first and member-first flags, and a Doppler line whose overrange falls in member 0 alone
   * - ``tb_delay``
     - read windows, tap offsets, phases and clamps for real focus laws and for laws with slopes 0 to 16, the index crossing a word boundary at every lane, over consecutive firings
   * - ``tb_focus``
     - every delay of every lane against the exact real-valued law over 24 random legal geometries per build, coded firings whose look-ahead reaches sample 4,351, consecutive firings, output timing, an illegal geometry
   * - ``tb_fir``
     - bit-exact output for every phase and bank, tap 0 at every window offset, saturation, and the response of a windowed-sinc bank to full-scale tones up to 0.3 of the sample rate against the theoretical response of its coefficients
   * - ``tb_apod``
     - weights, weighting and summation bit-exact, rings joining at every lane of a word, ramp lengths 0, 1 and random, ramps that end past sample 4,095, range and saturation flags
   * - ``tb_comp``
     - the pulse compressor bit-exact against its own model for Barker and Golay codes and random codes, chip lengths, shifts and chip filters, saturation, the exact cycle of every output word, uncoded firings passed in the same cycle, and a reset in mid-firing
   * - ``tb_blend``
     - one to four zones with random starts and blends, a crossfade at the last sample of the line, a buffer preloaded with an earlier line's data, pairs on the first and on later zones, lines of eight firings, saturation of the final rounding, firing-done timing, the RF path through the IQ unit, the member fields of every word, and Doppler lines whose range and saturation flags, raised in one member, stay set in the later members and clear at the next line's first firing
   * - ``tb_iq``
     - NCO, mixer and decimating filters bit-exact for all three factors, random NCO values and line lengths, consecutive RF and IQ lines, output completion time, the IQ pair latency of 13 cycles, and Doppler ensembles whose members start back to back or up to three cycles apart, with saturation carried from member to member and cleared by the next ensemble
   * - ``tb_packer``
     - records bit-exact under random and long stalls, drop records when the FIFO is full, credit, IQ record sizes, the coded and paired masks of the trailer, lines of up to eight firings, reset in mid-line while the output is stalled, Doppler records of 4 C / G words for both factors and every gate, the largest record from 16 members of eight firings, the PRI-late trailer bit, drops of Doppler lines, and compound records of 2 C + M - 1 words for D = 4 and 8 and odd and even M, fed as the Doppler processor sends them (one cell a cycle, then two phase words a cycle with the last alone when M is even), with the compound bit and M read back from the header bits of line and drop records, the largest record of 2,063 words from 16 looks of eight firings, late looks, a drop behind a stopped stream and a reset in the cells and in the phase words, then B-mode records: plain lines at D = 2, 4 and 8 (two bytes a cycle at D = 2 in the large build), compound lines of even and odd M, STA and zoned B-mode lines, drops behind a stopped stream, the exact admission limit (after 1,994 beats a record of 55 beats and 410 bytes is dropped, then a compound record of 52 beats and 386 bytes fills the FIFO to exactly 2,048 beats), a reset in a plain and in a compound B-mode line, and B-mode lines in the random mix, all with junk on the unused byte and word lanes
   * - ``tb_doppler``
     - the Doppler processor against a bit-true model of its own, written from the specification: random IQ pairs for every K and G with M = 2, 3 and 16, C from 8 to 512, still targets with zero-sum filters, exponents 0 to 24 and R0 in the rounding carry, cells with abs(R1) near R0, full-scale data and taps that take abs(y) to 2\ :sup:`20`, two lines in a row and a line after reset over a state memory left by earlier data, lines without the Doppler flag in bypass, random gaps and pairs timed at the shortest PRI, the exact latency and output rate, and a reset in each part of a line
   * - ``tb_bmode``
     - the B-mode detector against a bit-true model of its own, written from the specification (the table T computed from its definition and checked against the printed table, lambda, the depth gain, the byte and the clamps). The inputs are sampled every cycle and the output is expected exactly 16 cycles later: tag, range and saturation flags on every cycle, the words unchanged and the bytes 0 on lines without the flag, and on B-mode lines the words 0, the byte count and the bytes bit for bit, with every byte lane above the count at 0. Pairs come at the IQ demodulator's real rates for D = 2, 4 and 8 (two pairs a cycle at D = 2 in the large build), regrouped and with idle cycles. The cases are every exponent 0 to 35 and every mantissa segment with an unclamped byte, p = 0, 1 and 2\ :sup:`35`, pairs at and beside segment boundaries, uniform and log-uniform pairs, all 32 gain segments with g\ :sub:`32` used, random, lowest, highest, alternating and narrow gain tables, A = 0 and 4,095, F = 0 and 65,535, the extreme values of v, clamps at 0 and 255, compound records with M = 2, 16 and random M and C from 8 to 1,024, RF, IQ, Doppler and compound records without the flag between B-mode lines and back to back, 9 resets inside records and 80 random records. A coverage check at the end of the run fails it when a case was missed
   * - ``tb_ram``
     - the RAM wrappers mapped onto the kit's macro models against their behavioural form
   * - ``tb_model_selftest``
     - the reference model of the top-level testbench against hand-worked cases (arithmetic, single and multiple zones, coded and inverted firings, echoes of the transmitted waveform, IQ mode, Doppler arithmetic, member times, records and register words, and STA lines with a two-way delay that falls and recovers), with no RTL. Its B-mode cases are lambda for p = 1, 2, 3, 25, 2\ :sup:`35` - 1 and 2\ :sup:`35`, for 1,535, 1,536 and 1,537 on both sides of a segment boundary and for a case at e = 20 whose bits below t are dropped, 1,024 e for every power of two, 200,000 random p and every p from 1 to 5,000 within one unit of round(1024 log2 p) and 1.11 units of the logarithm (worst 1.090), G at r = 0, 64 and 127 with negative steps, a step of -1 and the last pair using g\ :sub:`32`, A = 0 and 4,095, F = 0 and 65,535, the clamp edges and both ends of v, B-mode records, the timing (line done of the STA example at D + 9,024 in the large build and D + 11,124 in the small build), the commit causes and the registers

The detector testbench ran 422,264 checks in the large build and 575,434 in
the small build in ``make test`` (entry ``unit/bmode``), with none failed in
either simulator. It was itself checked against 17 faults planted in a
behavioural stand-in for the detector, among them a latency of 15 or 17
cycles, a dropped rounding, swapped phase bytes, a g\ :sub:`32` that is never
used and a reset that leaves the output set. It caught every one.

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
   * - ``apb_waits``
     - the exact wait states of every access type (register, write-only, read-only, W1C, unmapped, locked shadow write, other tables, scan table), an access in the first cycle after reset, scan-table accesses held by the clear after reset and by a refill, in fixed and random order
   * - ``apb_read_pwdata``
     - every word of the map read with a new PWDATA in every cycle of the read, against its reset value, a random word written before, and after lines and a refused commit the testbench shadow with the model's status, counters and causes, and scan-table reads held by the clear after reset and by three refills
   * - ``rf_single_zone``, ``multi_zone``
     - RF lines through every ring, one to four zones, against the reference model
   * - ``stall_traffic``, ``long_stall_drop``, ``fifo_refusal``
     - random stalls and APB traffic, drop records, refusal for lack of FIFO room
   * - ``corner_word_boundary``, ``corner_join_mid_word``, ``corner_crossfade_end``, ``corner_reversal``
     - the corner cases of the requirements
   * - ``reset_mid_line``
     - reset with a line in flight, a record held by a stalled stream, a commit armed, back-to-back APB transfers and encoder steps, then an access in the first cycle after reset, every counter and flag at its reset value, and lines against the reference model
   * - ``dr1_zone_origin``, ``dr2_stale_buffer``, ``dr4_centre_ring``, ``dr6_disable_commit``, ``dr11_full_line``, ``dr14_grid_geometry``
     - the design review findings of the same names
   * - ``dither_commit``, ``reversal_commit``
     - frame ends under dither and at a reversal with a commit ready
   * - ``latency_constant``, ``latency_long``
     - the transmit latency over many lines in both directions under stalls and register traffic
   * - ``line_rate``
     - 32 kHz line rate with 4,096-sample lines and 60% random ready
   * - ``accuracy``
     - one random legal geometry with ring joins and ramps inside a 512-sample line, five tones, captured and checked by the float model, which the test runs itself
   * - ``acq_timing``
     - acquisition alignment
   * - ``encoder_errors``, ``tp_ramp``, ``delay_range_sat``
     - illegal transitions, ramp test pattern, delay-range and saturation flags
   * - ``iq_lines``, ``iq_rf_switch``
     - IQ lines for every factor, switches between RF and IQ across frames
   * - ``coded_zones``
     - a four-zone line with uncoded zone 0 and coded zones 1 to 3, Barker-13 on one zone, crossfades between coded and uncoded zones
   * - ``golay_pairs``
     - Golay pairs of 8 and 16 chips on a single zone and on the last zone of four, with ring joins and ramps
   * - ``coded_longest``
     - 16 chips of 16 samples on a 4,096-sample line, joins above 0 and focus anchors past sample 4,096
   * - ``dr29_pair_end``, ``dr30_pair_weight``, ``dr33_record_masks``
     - the design review findings of the same names
   * - ``coded_commit``
     - a commit that turns a zone from uncoded to coded between frames
   * - ``pair_stall_drop``, ``reset_shot_b``
     - random stalls and drops of paired lines, reset in the middle of shot B with the output stalled and an access in the first cycle after it
   * - ``code_refusals``
     - every commit refusal of the code check and its accepted neighbours
   * - ``coded_random``
     - random coded and paired configurations under stalls and APB traffic
   * - ``blank_long``
     - a plain and a coded zone whose pattern length is written above 64, with echoes inside and just past the 64-sample blanking window, and the length read back as written
   * - ``lookahead_sat``
     - a coded line that saturates only inside the extra beam words of its firing, with the trailer flag, ``ERROR.SATURATION`` and the records against the model
   * - ``coded_point_targets``
     - a Barker-13 line and a Golay-16 pair line on a point target, with the echo of the chip waveform actually sent, and the compression peak at the scatterer's depth
   * - ``invert_linear``
     - inverted zones on a purely linear target with the echo of what each shot sent, every summed sample inside the residual bound of the specification
   * - ``invert_harmonic``
     - a harmonic target on inverted zones, records against the model and the harmonic peak at the scatterer's depth
   * - ``invert_mixed``
     - inverted zones mixed with plain, coded and paired zones with crossfades, four zones and eight firings
   * - ``invert_iq``
     - IQ at 2 f0 for every factor, and a line that mixes inverted and plain zones (DR-38)
   * - ``invert_refusals``
     - refusal of ``INVERT`` with ``CODED``, and with ``CODED`` and ``PAIR``, and acceptance of an uncoded inverted zone with illegal chip fields (DR-35)
   * - ``invert_alone``
     - a plain inverted line alone and after a coded pair line, with the trailer masks read from the record bits (DR-39)
   * - ``reset_invert_shot_b``, ``invert_stall_drop``
     - reset in the middle of shot B of an inverted line with the output stalled and an access in the first cycle after it, and a stall that drops an inverted line
   * - ``invert_random``
     - random lines mixing inverted, plain, coded and paired zones under stalls and APB traffic
   * - ``doppler_still``
     - still echoes on the first line after power-up, every word 0 with zero-sum filters of two to four taps, and M Re R1 within M of (M - 1) R0 with Im R1 = 0 without a wall filter
   * - ``doppler_moving``
     - targets turning 0.2 to 1.6 pi a member, past the aliasing limit, with one to four taps, and the phase of R1 summed over the record against the expected turn
   * - ``doppler_shapes``
     - nine ensemble shapes from N = 64 to 4,096, D = 4 and 8, M = 2 to 16 and G = 1 to 8, with abs(R1) <= R0 and the exponent rule checked on every output cell
   * - ``doppler_zones``
     - members of two, three and four zones mixing plain, coded, paired and inverted transmits with crossfades, over still and moving scatterers
   * - ``doppler_pri``
     - the start of every member on the pins with T equal to a member's duration, one cycle short, 0 and well above, for one zone and for plain, inverted and coded zones, with the PRI-late trailer bit, ``ERROR.PRI_LATE`` and its interrupt
   * - ``doppler_flags``
     - overrange and FIR saturation in member 0 alone or in every member, and delay range, with the trailer flags, the sticky ``ERROR`` bits and ``CNT_OVERRANGE``, which counts the line once
   * - ``doppler_exponent``
     - output cells with R0 at 2\ :sup:`17+e` - 1, inside and just below the rounding carry and just above 2\ :sup:`17+e`, from taps searched on a probe line, against sums computed in the test
   * - ``doppler_stall_drop``
     - a stalled stream that drops the eighth line of 1,024 words, then shorter records of a wider gate behind random stalls, with ``CNT_DROPPED``
   * - ``doppler_reset``
     - reset in a later member while the stream holds the record of the line before, an access in the first cycle after it, the Doppler registers and counters at their reset values, nothing of the cut line on the stream, then Doppler lines against the model
   * - ``doppler_refused``
     - crossings in every member of an ensemble refused and counted in ``CNT_REFUSED`` and ``ERROR.REFUSED``
   * - ``doppler_commit``
     - each refusal of the Doppler check beside its legal neighbour, the Doppler fields left unchecked without the flag, and a second cause beside the Doppler cause
   * - ``doppler_bmode``
     - frames of Doppler, RF and IQ lines switched by commits at frame ends, with the header bits read from the records
   * - ``doppler_random``
     - random ensembles of M = 2 to 16 members of plain, coded, paired and inverted zones with T of 0, below and above a member's duration, under stalls and APB traffic, also on the extra seeds, the first set always of 16 members of two to four zones
   * - ``compound_still``
     - still echoes with M = 2\ :sup:`h` for h = 1 to 4 and a random window, one line with the rotation off, each output equal bit for bit to a plain IQ line of the same configuration and every phase word 0
   * - ``compound_moving``
     - a target on the axis ring turning 0 to 1.6 pi a look, past the aliasing limit, each phase step against the turn expected from the echo's band, and the output peak within 0.85 to 1.1 of look 0 where the envelope walks three samples or less
   * - ``compound_walk_limit``
     - the point target and bench of ``make compound`` moving away with M = 4, 8 and 16 so that the envelope walks over the line by the peak limit for 1 dB of the axial motion table, then by twice that walk. The output peak near the target, fitted through three cells, must lie within 1.05 dB of M times the peak of look 0 from the model at the limit and more than 1 dB below it at twice the walk
   * - ``compound_rotate_off``
     - moving targets with ``ROTATE_OFF``, every output word equal to the plain sum formed in the test from the look pairs, and the phase words still the estimates
   * - ``compound_windows``
     - windows of the whole line, the first cell, the last cell, one cell on the target and cells without echo, whose phase words must all be 0
   * - ``compound_sizes``
     - seven shapes from C = 8 to 1,024 with M = 2, 7 and 16 and h = 0 to 5, random windows and the rotation off on some
   * - ``compound_zones``
     - looks of two to four zones mixing plain, coded, paired and inverted transmits with crossfades
   * - ``compound_pri``
     - the start of every look on the pins with T equal to a look's duration, one cycle short, 0 and well above, with the PRI-late trailer bit, ``ERROR.PRI_LATE`` and its interrupt
   * - ``compound_full_scale``
     - a tone on every ring at the centre, at the NCO frequency, whose phase steps by pi / 4 a look, with the saturation flag and ``ERROR.SATURATION`` for eight looks at h = 0 and neither for 16 looks at h = 4 and 5 (DR-50), and Theta\ :sub:`1` within 3 of 8,192 over a window clear of the line ends. The pairs reach about 0.48 of 2\ :sup:`17` (large build) and the sums 0.17 of 2\ :sup:`24`, because pairs at -2\ :sup:`17` in both parts cannot pass the IQ filter, and the model self-test checks that corner by hand
   * - ``compound_dr51``
     - a DC level of -2,047 on every ring over 1,024 cells with M = 2 and h = 1, the output equal to a plain IQ line of the same configuration (DR-51). I reaches 0.9 of -2\ :sup:`17` in the large build and 0.56 in the small one, so P reaches 2\ :sup:`43.7` and 2\ :sup:`42.3` of its bound of 2\ :sup:`45`
   * - ``compound_stall_drop``
     - a stalled stream that drops the seventh line of 1,039 words, the drop record's type, mode and compound bits, word count, line number and M read from its bits
   * - ``compound_reset``
     - reset in the flush with the stream holding the record of the line before, a write of ``COMPOUND`` in the first cycle after it, the registers and counters at their reset values, nothing of the cut line on the stream, then compound lines against the model
   * - ``compound_refused``
     - crossings during the looks and the flush refused and counted in ``CNT_REFUSED`` and ``ERROR.REFUSED``
   * - ``compound_overrange``
     - overrange in look 0 alone and in every look, with the trailer mask, ``ERROR.OVERRANGE`` and ``CNT_OVERRANGE``, which counts the line once
   * - ``compound_commit``
     - each term of the COMPOUND cause alone beside its legal neighbour, ``DOPPLER`` or ``STA`` with ``COMPOUND``, the MODE cause alone for decimation code 3, and the fields unchecked without the flag
   * - ``compound_alternate``
     - frames of compound, Doppler, STA and zoned lines switched by commits at frame ends, with the header and beat 1 read from the records
   * - ``compound_random``
     - random compound lines of plain, coded, paired and inverted zones with random windows, h, rotation and T under stalls and APB traffic, also on the extra seeds, the first set always of 16 looks
   * - ``linedone_zoned``, ``linedone_pair``, ``linedone_iq``, ``linedone_doppler``, ``linedone_sta``
     - after an RF line of two to four zones, a coded pair line, an IQ line, a Doppler ensemble and an STA line of two or more firings (RF in the first round, IQ in the second), a crossing decided in the cycle of line done, refused with ``CNT_REFUSED``, ``ERROR.REFUSED`` and no record, and in a separate line a crossing decided in the next cycle, fired and checked against the model
   * - ``sta_point_targets``
     - every ring transmitting on point scatterers over lines of 4,096 and 2,048 samples, one pulse per firing at the pulser pins, each scatterer peaking within a sample of its focus
   * - ``sta_sparse_masks``
     - each ring alone (the innermost and the outermost among them) and the even and odd rings on point targets, each scatterer peaking within a sample of its focus, with one pulse per mask bit counted at the pulser pins and the header and transmit mask read from the record bits
   * - ``sta_iq``
     - one STA line in RF and in IQ with D = 2, 4 and 8 on noiseless echoes, each IQ record equal to the demodulated RF record
   * - ``sta_window_edge``
     - two rings focused behind the array whose two-way index passes k + 252 below a sample k1, with no delay-range flag when the transmit weight is 0 up to k1 (a join at k1, or a ramp from k1 - 1) or over the whole line, and the flag with full transmit weight from k1 - 1. Then a flat transmitting ring at the centre with full weight, whose pair with a ring at the lowest sag clamps on every sample, without the flag while that ring's receive weight is 0 and with it once the ring joins
   * - ``sta_far_field``
     - S\ :sub:`t` + S\ :sub:`r` = 3,536 over 2,048 samples without the flag, then S\ :sub:`t` + S\ :sub:`r` between 3,800 and 4,000 on lines that end just before (no flag) and just after (flag, IQ) the first far-field clamp, with ``ERROR.DELAY_RANGE``
   * - ``sta_near_hold``
     - the worked example of the specification (R = 2\ :sup:`20` and S = 1,768 on the transmitting and a receiving ring), for which the test's own evaluation of the law must give n = 255 at k = 0, a lowest n of 128 near k = 210 and an index held through k = 441, with both rings joining at 442 (no flag), at 441 (flag), on a ramp from 441 (no flag) and at 300 (flag, the held taps checked through the record)
   * - ``sta_saturation``
     - every ring transmitting on one scatterer of 1,800 ADC counts, at h = 3 without and at h = 0 with the saturation flag and ``ERROR.SATURATION``, every h = 0 word within 4 of eight times the h = 3 word, clipped
   * - ``sta_full_scale``
     - full-scale DC (2047 and -2048) on every ring through flat rings and a bank that puts the FIR output exactly on its rail, so every ring and firing adds the same value. Every word must equal the value that the test computes from the rules of the specification, with the saturation flag and ``ERROR.SATURATION`` as in the table below
   * - ``sta_alternate``
     - frames of STA, zoned, coded and Doppler lines in RF and IQ, switched by commits at frame ends, with every header and beat 1 (transmit mask or sign of the position) read from the record bits at negative and positive positions
   * - ``sta_stall_drop``
     - a stalled stream that drops the eighth STA line of 1,024 samples from two rings, the drop record's type, STA bit, zone mask, word count and transmit mask read from its bits, ``CNT_DROPPED`` and ``ERROR.DROPPED``, then IQ records behind random stalls
   * - ``sta_reset``
     - reset in a later firing of an STA line while the stream holds the record of the line before, a write of ``LINE_STA`` in the first cycle after it, the registers and counters at their reset values, nothing of the cut line on the stream, then an STA line and a zoned line
   * - ``sta_refused``
     - crossings during STA lines, at least five of them after the second firing started, refused and counted in ``CNT_REFUSED`` and ``ERROR.REFUSED``, with exactly one record per fired line
   * - ``sta_commit``
     - each refusal of the STA cause (empty mask, rings 5 to 7 alone in the small build, no zone, two and four zones, ``CODED``, ``PAIR`` alone, ``INVERT``, ``DOPPLER``) beside its legal neighbour, with ``EMPTY_MASK``, ``LENGTH``, ``ZONE_ORDER``, ``CODE`` and ``DOPPLER`` beside it, the STA fields unchecked without the flag, and the header of the next line showing the set last applied
   * - ``sta_random``
     - one set for each mask size with random rings, h, geometry inside and past the far-field condition, zone, pattern, receive origin, mode, factor, dead time and blanking guard, under stalls and APB traffic, also on the extra seeds
   * - ``sta_reset_firings``
     - reset in the firing of every ring of an STA line of every ring, once with the stream stalled behind the record of the line before and once with it free, under APB traffic, encoder steps and overrange flags. Every port is sampled in reset, the first access after the release reads a reset value, reads ``TIMESTAMP`` as 1, writes ``LINE_STA`` or writes scan entry 0 (held through the 512-cycle clear), and the written value must show in the next line. The registers and counters are at their reset values, no beat leaves the stream, and the next two lines, of another mask (one ring in a third of the rounds), equal the model beat for beat, with the counters equal to the model's counts since the reset
   * - ``sta_reset_line_done``
     - the same, with the reset 0 to 5 cycles after the last output word of the last firing leaves the blender (from the timing counts), each offset with the stream stalled and free
   * - ``sta_reset_ports``
     - a reset while the pattern plays, with a record held on the stream and the interrupt raised by test-pattern mismatches, each of which must drop at once, and a transfer driven at the pins whose setup phase falls in reset. A register read, a register write and an unmapped read must complete with two wait states, 3 cycles after the release, and a scan-table write must be held through the clear
   * - ``sta_reset_encoder``
     - steps, an illegal change and an index pulse first sampled 2 to 13 cycles after the release, then one step at 15 cycles, or steps at 16, 17 and 25 cycles, of which those at 15 and 16 must be adopted and the others counted, against ``ENC_POSITION``, ``CNT_ILLEGAL``, ``ENC_INDEX_POSITION`` and the model, then STA lines against the model
   * - ``sta_reset_counters``
     - fired, refused, dropped, overrange, illegal and test-pattern counts raised by STA lines of 4,096 samples, a reset in a middle firing of the next line, every counter at 0 and ``TIMESTAMP`` restarted, then the same traffic counted from 0 against the model
   * - ``sta_scan_reversal``
     - STA lines over random encoder legs with reversals, dither and short steps back, on a forward table and then on a bidirectional one, with the fired crossings predicted from the scan rules and the direction and position of every header, ``STATUS.REVERSE`` and ``STATUS.SCAN_ARMED`` checked after every leg
   * - ``sta_scan_commit``
     - a commit armed between the firings of an STA line in the middle of a frame, in the line of the last entry and in a line whose frame a reversal ends, with ``STATUS.ARMED`` read in exact cycles up to its clear at line done + 3, every firing on the pins at D + 7 + i T\ :sub:`F` and every header from the set active before or after the commit
   * - ``sta_scan_rate``
     - three frames of back-to-back STA lines, bound by line done, by ``LINE_MIN_PERIOD`` equal to an IQ line and by a longer ``LINE_MIN_PERIOD``, with the first crossing decided in the last refused cycle and the next one fired, and the firing times, line done and counters checked
   * - ``sta_scan_stream``
     - STA lines of every ring (RF of 4,096 samples and IQ of 2,048) and of each ring alone, each fired in the cycle after the last line done, at 60 % random ready, with no drop, every record whole and every beat equal to the model
   * - ``sta_scan_counters``
     - STA lines of every ring with the stream stopped until seven records are held and two lines drop, one crossing refused in each line, then the counters, line number, error bits, ``STATUS`` and the interrupt, and a counter clear that leaves the line number counting
   * - ``sta_data_mask_bits``
     - ``LINE_STA`` written with every unused bit set, read back with the mask bits of the build's rings only and with a byte strobe, then lines whose written mask holds every bit, one ring or a random subset beside the bits of rings the build does not have. One pulse run per existing mask bit is seen at the pulser pins, one firing time apart, and a second line fires in the cycle after line done
   * - ``sta_data_shift``
     - every ring transmitting on noiseless echoes with h = 0 to 3 in RF and in IQ with D = 2, 4 and 8. Every unsaturated RF word of h differs from twice the word of h + 1 by at most 1, and each IQ record equals the demodulated RF record of the same h
   * - ``sta_data_length``
     - lines of 64 samples (RF and IQ with D = 8), 80 samples (IQ with D = 4) and 4,096 samples (RF with every ring and no receive origin or dead time, and IQ with D = 2), with the firing time read at the pulser pins. Then N = 72 (whole words but not a multiple of 16) and N = 4,112, each refused for the length alone beside a legal set
   * - ``sta_data_join_ramp``
     - a transmitting ring with its join beyond N, or at N - 1 with a ramp of 1, gives a line of zeros alone and leaves the line of the other rings unchanged, and a join at N - 1 without a ramp weighs the last sample only. Ramps of length 1 on every ring must equal steps one sample later, and ramps of 4,095 from 0 run in IQ
   * - ``sta_data_word_corners``
     - every ring joining inside a word, with random geometry whose two-way index moves its taps across a word boundary inside a word on a weighted pair of every transmitting ring, on lines of 64, 128 and 192 samples in RF and IQ
   * - ``sta_data_edge_echoes``
     - scatterers at depth 0 and N - 1 with every ring at full weight from 0, for every ring, the centre ring alone and the outermost ring alone, each peaking at its focus in RF, and the IQ records with D = 2 and 8 equal to the demodulated RF record
   * - ``sta_data_overrange``
     - an echo past full scale on one receiving ring, outside the blanking, in the first, a middle and the last firing of a line of every ring and in the second firing of a sparse IQ line, each on a different ring. The trailer mask holds that ring alone, ``CNT_OVERRANGE`` rises by one and ``ERROR.OVERRANGE`` is set, as the reference model gives, and the same echo inside a blanking guard of 60 samples flags nothing
   * - ``bmode_decim``
     - the logarithm table against its definition, then a full line of 4,096 samples at D = 2 over a DC level that the ring ramps spread along the line, and lines of 512 to 1,024 samples at D = 4 and 8 over speckle of one or two zones, each with a random gain table, A from 500 to 1,200 and F that centres the median pair. Every byte follows the rule from the pairs of the line without the flag, the record has 3 + ceil(C / 8) beats with bit 13 and a count of C (DR-55), an eighth or more of the even and of the odd pairs lie between the clamps (both lanes of the large build at D = 2), and the next line repeats every byte
   * - ``bmode_gain``
     - full lines at D = 2 and 8 over the spread level with A = 1,024 and a gain table that follows the level down the line with steps of at least 400 units, one segment rising to 32,767 and the next falling to -32,768. Every segment must show its interpolation against g\ :sub:`j` alone, the first pair g\ :sub:`0` and the last pair g\ :sub:`32` against g\ :sub:`31`
   * - ``bmode_silent``
     - lines of 256 to 1,024 samples of one to four zones at D = 2 and 8 with no echo and no noise, every word 0 without the flag, and every byte 0 with A = 4,095, F = 0 and every gain at 32,767, which would give 255 for any p of 1 or more
   * - ``bmode_clamp``
     - a level line at D = 4 whose gain lies far below the floor near the probe and far above it deep, then speckle at D = 2 and A = 4,095, which overfills the displayed range of 12 dB. Every byte follows the rule, and each line has pairs clamped at 0, pairs clamped at 255 and pairs between
   * - ``bmode_slope``
     - one level line of 4,096 samples at D = 4 for every setting. A = 0 gives every byte 0, A = 4,095 over gain steps of one unit, up and down in turn, must show the rounding of G in bytes of rising and of falling segments (DR-52), F = 0 keeps a quarter of the pairs between the clamps, and F = 65,535 on a level of 2,047 with the largest gains gives half the bytes or more above 0
   * - ``bmode_compound``
     - compound lines of M = 2, 16, 3 and 9 at D = 4 with a target moving 0.3 pi a look beside still scatterers, so that both bytes of a phase word are set. Every byte follows the rule, the count is C + 2 (M - 1), and each Theta\ :sub:`m` is read as two bytes, low byte first
   * - ``bmode_sta``
     - STA lines of every ring at D = 2 and of a random mask of three rings at D = 8 over speckle, each with one firing per mask ring and every byte following the rule
   * - ``bmode_zones``
     - IQ lines at random D over echoes of the transmitted waveform, of four zones (plain, coded, paired and inverted), of a coded and an inverted zone, and of a paired, an inverted and a plain zone, in shuffled order, every byte following the rule
   * - ``bmode_stall_drop``
     - full lines at D = 2 (2,048 bytes in 259 beats, seven to the FIFO) behind a stopped stream, of which the eighth drops, with ``ERROR.DROPPED``, ``CNT_DROPPED`` and the drop record's type, mode bit, bit 13, zero count and line number read from its bits. The next line is admitted whole
   * - ``bmode_reset``
     - reset while the pairs of a B-mode line pass the detector and the stalled stream holds the record before it, a write of ``BMODE`` in the first cycle after the release read back without its unused bits, ``LINE_MODE``, every ``GAIN`` entry, the errors, causes and counters at their reset values, nothing on the stream, then two B-mode lines of two zones
   * - ``bmode_commit``
     - the unused bits of ``BMODE`` and ``GAIN`` read as 0 and an access past g\ :sub:`32` ending with PSLVERR, then the BMODE cause for RF mode and for DOPPLER, each beside its legal neighbour (D = 2, DOPPLER without the flag, STA and compound IQ lines), and beside the DOPPLER, LENGTH, EMPTY_MASK, COMPOUND and STA causes, the MODE cause alone for decimation code 3, and the detector fields unchecked without the flag. ``CONFIG_CAUSE``, ``ERROR.CONFIG`` and the model's causes are checked, and the header of the next line shows the set last applied
   * - ``bmode_alternate``
     - ten frames over the same echoes switched by commits at frame ends: IQ without and with the flag and without it again, RF, STA with the flag, Doppler, compound with and without the flag, STA without it and IQ with it. The IQ line after a B-mode frame repeats the words of the one before, and the bytes of the IQ and compound B-mode frames follow the rule from the words of the frames without the flag
   * - ``bmode_random``
     - six sets of plain, coded, paired and inverted zones, STA lines and compound lines in turn, the first at D = 2, with random N, A (0 and 4,095 among them), F, gain tables up to the full range, M, windows and shift, random data or speckle, 30 to 100 % ready and a stall of up to 2,000 cycles, under APB traffic that reads ``BMODE`` and ``GAIN`` against the shadow and writes them while lines are in flight, every line with the flag and every record read from its bits, also on the extra seeds
   * - ``bmode_data_log_segments``
     - lines of 4,096 samples at D = 2 through a transparent chain (R = 0 and S = 0 on every ring, one FIR tap), whose planned ADC sums at the quarter-rate NCO give one power p per block of 256 samples: every power of two up to 2\ :sup:`32` (2\ :sup:`31` in the small build), p = 5, p just below 2\ :sup:`e` for e = 19 to 32 (31), the first p of every segment at e = 29 and of the segments at e = 12 that a sum of two squares reaches. With A = 4,095 and gains that put v at 2,048 at the start of each block and move it by 48, each target must be met and show a byte change for lambda + 1 and for lambda - 1, the model's pairs must equal the chain computed in the test, and every byte must follow the rule
   * - ``bmode_data_log_halves``
     - the lines and checks of ``bmode_data_log_segments`` for the p at which lambda's interpolation lands on an exact half, (T[s + 1] - T[s]) t = 512 modulo 1,024, in every segment that has such a t, at e = 20 (24 segments or more) and at e = 30 (29 in the small build)
   * - ``bmode_data_gain_halves``
     - 16 blocks of p = 2\ :sup:`20` on a line of 4,096 samples at D = 2 with A = 2,048 and gain steps of -127 to 5 units and of plus and minus 65,535, each pair at r = 64 (odd steps) or r = 32 (even steps) placed on an exact half of the rounding of G and at v = 32 m + 16, an exact half of the byte's rounding. The byte at each such pair must differ from the byte of G - 1, the two blocks at v = -16 and -48 must give 0, and every byte must follow the rule
   * - ``bmode_data_gain_table``
     - a full-scale level summed over the two shots of an inverted zone at D = 2, 4 and 8, with A = 4,095 and gains alternating between 32,767 and -32,768, where at least 12 of the points among g\ :sub:`1` to g\ :sub:`30` at 32,767 (F = 65,535) or at -32,768 (F = 0) must give bytes between the clamps at their own depth. Then g\ :sub:`31` = -32,768 and g\ :sub:`32` = 32,767 on lines of 4,096 samples at each D and of 3,984 samples at D = 2, where some byte of the last segment must differ from the byte of g\ :sub:`31` alone
   * - ``bmode_data_slope_floor``
     - A = 0 over pairs of every power of two from 1 to 2\ :sup:`15` with random gains and F, and the lowest v of -98,303 (p = 1, A = 4,095, F = 65,535, every gain at -32,768), each giving every byte 0. With A = 1, F = 1,023 and every gain at 32,767 but those of two blocks at 32,766, pairs of p = 0 and 1 must give 0, and the pairs of p = 2 must meet v = 32,767 and v = 32,768 exactly, more than 50 pairs each, with byte 0 and byte 1 there. Segment starts at e = 8 and 16 take the lambda checks of ``bmode_data_log_segments`` at F = 0
   * - ``bmode_data_zero_power``
     - blocks of p = 0 between blocks of p = 1 at D = 2 and 8, with A = 4,095, F = 0 and every gain at 32,767. Every pair of p = 0 must give 0 and every other pair 255, with at least C / 4 pairs of p = 0, C / 8 pairs of p = 1 and eight places where the two sit side by side
   * - ``bmode_data_full_scale``
     - full-scale ADC values through two FIR taps at their largest and an inverted zone at D = 2, -2,048 on every ring with the NCO at 0 and the pattern -2,048, 0, 2,047, 0 at the quarter-rate NCO, for (A, F) of (4,095, 0), (1, 0), (4,095, 65,535) and (818, 40,000). The model's pairs must equal the chain computed in the test, and every line must carry the saturation flag, an empty overrange mask and a quarter of its pairs above 2\ :sup:`33` (NCO at 0) or 2\ :sup:`32`. Pairs of p = 2\ :sup:`34` (I = -131,072, Q = 0) must appear with the NCO at 0 and give 255 at (4,095, 0) and 1 at (1, 0). At the quarter-rate NCO every pair whose filter sees only the inside of the line must equal the pair of a line saturated at -131,072, 131,071, 131,071 and -131,072 in turn, which +2,048 would give as well, and at F = 65,535 a quarter of the bytes must lie between the clamps
   * - ``bmode_data_zones``
     - lines of 1,024 samples over planned pairs of 2\ :sup:`12` to 2\ :sup:`21`: four plain zones with crossfades at D = 2, then coded, paired, inverted and plain zones at D = 4 and an inverted and a coded zone at D = 8, both in shuffled order. Each set fires without the flag and then with it, and the model's B-mode line must carry the words of the line without the flag and bytes that follow the rule on those words
   * - ``mode_mix_random``
     - two sets of each of 12 line classes (zoned RF and IQ, coded, paired, inverted, Doppler, STA in RF and IQ, compound, and plain, STA and compound B-mode lines) in random order, each applied at a frame end, some at a turn of the encoder whose step fires the new set, and before about one set in three an invalid set breaking one or two of ten commit rules, which is refused while the old set fires on. Lines run at 20 to 100 % ready with a drop burst or a stall of up to 2,000 cycles, a fast sweep that meets lines in flight, and APB traffic that reads the counters, ``BMODE`` and ``GAIN`` and writes the last two (refused with ``ERROR.LOCKED`` while armed), and every class, every drop record read from its bits and the counters are checked, also on the extra seeds
   * - ``mode_mix_stall``
     - one set of each of the 12 classes, of 768 to 1,024 samples with records of 18 beats or more, behind a stopped stream. Each set fires until one of its lines is dropped, the FIFO is then given room for two records and the next two lines must be admitted, with a drop record of every class read from its bits and the counters checked
   * - ``mode_mix_timing``
     - two lines of each of the 12 classes, of 128 to 512 samples, the first fired forward with ``STATUS.IN_FLIGHT`` read clear at D + 3 and set at line done, and the second in reverse after a turn with it read set at D + 4 and clear one cycle after line done. Every C\ :sub:`T0` at the pulser pins and the model's admission and line done must equal the test's own timing counts, and the first beat of all 24 records must follow the first payload word at the line packer by the same number of cycles
   * - ``bmode_regs_fields``
     - reset values of ``BMODE``, every ``GAIN`` entry, ``LINE_MODE`` and ``CONFIG_CAUSE``, then SLOPE of 0, 1, 2,048 and 4,095 with FLOOR of 0, 1, 32,768 and 65,535 and bits 15:12 set, ``GAIN`` entries of 0x0000, 0x0001, 0x7FFF, 0x8000, 0x8001 and 0xFFFF with junk in bits 31:16, every byte strobe pattern on ``BMODE``, a ``GAIN`` entry and ``LINE_MODE`` (bit 20 beside COMPOUND in byte 2) and addresses with bits 1:0 set, read back and held against the model's signed values. Unmapped neighbours and aliases (past g\ :sub:`32`, above ``BMODE`` and with high address bits set) must end with PSLVERR and change nothing, the ``BMODE``, ``GAIN`` and unmapped accesses take one wait state, and in the large build the word below ``BMODE`` is ``DESKEW[7]``
   * - ``bmode_regs_gain_sign``
     - ``GAIN`` entries written with junk in bits 31:16 under an IQ line of 4,096 samples at D = 4 over a level that the ring ramps spread, whose pairs use g\ :sub:`0` to g\ :sub:`32`. Every entry is negative, g\ :sub:`0` = -32,768 and every other entry is placed so that the pair at its depth (the last pair for g\ :sub:`32`) lies inside the displayed range. Every byte must follow the rule with the signed 16-bit values, the unsigned reading of each entry on its own must change some byte, and each entry reads back as its low 16 bits
   * - ``bmode_regs_refused``
     - commits of new gains, SLOPE and FLOOR refused under the BMODE cause alone (RF mode, DOPPLER) and beside DOPPLER, EMPTY_MASK, ZONE_ORDER, OVERLAP, SCAN (513 entries), GEOMETRY, CODE, MODE (decimation code 3), LENGTH with COMPOUND (N = 4,112), and DOPPLER, LENGTH, EMPTY_MASK and GEOMETRY together, a B-mode IQ line refused for LENGTH alone (N = 48), and the BMODE cause armed inside a sweep, refused without a frame end. Each must set ``CONFIG_CAUSE``, ``ERROR.CONFIG`` and ``irq_o``, keep the shadow and the causes (also after a write to ``CONFIG_CAUSE`` and the clear of ``ERROR.CONFIG``) and leave the next lines with the bytes of the active set, and the same values in a legal set are then applied
   * - ``bmode_regs_locked``
     - two sweeps of a bidirectional table of six entries, with a commit of new gains (forward) or of SLOPE and FLOOR (reverse) armed inside the sweep. A ``GAIN`` write in the first access cycle after ``CMD.COMMIT``, ``BMODE`` writes under every strobe, every ``GAIN`` entry and ``LINE_MODE`` must end with PSLVERR after one wait state, set ``ERROR.LOCKED`` and ``irq_o`` and leave the armed set, a second ``CMD.COMMIT`` must change nothing, ``STATUS.ARMED`` must read set at line done + 2 or clear at line done + 3 of the last entry's line, and the lines before and after the frame end must carry the bytes of the old and the new set
   * - ``bmode_regs_frame_apply``
     - the sweeps of ``bmode_regs_locked`` without the locked writes, for new gains alone and for SLOPE and FLOOR alone, each forward and in reverse
   * - ``bmode_regs_apply_cycle``
     - 11 rounds of a commit of new gains or of SLOPE and FLOOR, armed after a line on an inner entry and applied in D by the step back over that entry, whose crossing fires with the new set, met by one access whose first access cycle is D, D + 1 or D + 2: a write of ``BMODE``, ``GAIN`` (g\ :sub:`0` to g\ :sub:`2`, which the line of 256 samples uses) or ``LINE_MODE``, or a read of ``STATUS`` or ``BMODE``. A write in D or D + 1 must end with PSLVERR and ``ERROR.LOCKED`` and one in D + 2 be taken, ``STATUS`` must show BUSY and ARMED in D + 1 and neither in D + 2, ``BMODE`` must read the new shadow, and the line before D and the crossing must carry the bytes of the old and the new set
   * - ``bmode_regs_refill``
     - a commit that swaps the scan table and moves the gains, polled until ``STATUS`` shows BUSY and REFILL alone, then ``BMODE`` and ``GAIN`` writes in the refill, taken with one wait state, and a commit armed in the refill, which locks a ``GAIN`` write at once. ``STATUS.ARMED`` must stay set while REFILL shows and clear within 1,036 cycles of the last read that shows it, and the next line must carry the bytes of the second set
   * - ``bmode_regs_mode_bit``
     - ``LINE_MODE`` bit 20 cleared in the shadow with new detector values and later set again, each time first without a commit, when two lines keep the active set, and then committed, which makes the lines plain or gives them the new bytes. Then the shadow bit flips every 5 to 60 cycles while eight lines fire in both directions, each with the bytes of the committed set
   * - ``bmode_regs_commit_cycle``
     - eight rounds in both scan directions with ``CMD.COMMIT`` first accessed in D - 1, D, D + 1 and D + 2 around an apply decided in D. ``STATUS.ARMED`` and BUSY, a ``BMODE`` write behind the command (PSLVERR and ``ERROR.LOCKED`` only after a new arm) and ``STATUS.ARMED`` around the next frame end must show a second apply only for D + 1 and later, and the bytes of every line must follow the set in effect
   * - ``bmode_regs_cause_held``
     - a commit refused under BMODE, then a commit refused under LENGTH, with ``CONFIG_CAUSE`` reading the BMODE cause up to the arm, 0 from the first access cycle after it until the check ends and LENGTH after it, then a legal commit armed in a sweep that reads 0 while it waits and after its apply
   * - ``bmode_scan_line_done``
     - 14 sets (B-mode IQ lines at D = 2, 4 and 8, one of 4,096 samples at D = 2, compound B-mode lines of odd M, of even M and with late looks, an STA B-mode line, and four sets without the flag), each probed by a crossing decided in the cycle of line done, refused with ``STATUS.IN_FLIGHT`` set in that cycle, and by one decided in the next cycle, which fires. The firing times and the model's admission and line done must equal the timing counts, which put line done of the STA example at D + 9,024 and D + 11,124, and over the 28 records the first beat must follow the first payload word at the line packer and every filled B-mode payload beat its last byte by one delay each, and the last beat must follow line done by one delay where the last payload beat is filled and by another where it is not
   * - ``bmode_scan_byte_stream``
     - plain B-mode lines at D = 8 whose byte counts are 0, 2, 4 and 6 modulo 8, and compound B-mode lines of M = 2 to 5 at D = 8 and of M = 16 at D = 4, each fired without and with the flag over the same echoes at 45 % ready. Every byte must follow the rule and the count must be C + 2 (M - 1), and the 18 records are read from their own bits with no drop and no beat changed before ``m_axis_tready_i``
   * - ``bmode_scan_reversal``
     - ten frames on a bidirectional table of eight entries with a reversal distance of 1, over IQ, compound and STA sets with the flag in even frames and without it (some in RF) in odd ones, each armed after a line inside the sweep and applied by the last entry or by a reversal that crosses an entry with the new set. The test follows the scan rules step by step on its own, checks ``STATUS.REVERSE`` and ``STATUS.SCAN_ARMED`` after every leg and reads the type, mode, STA, compound, zone, direction, B-mode bit, count, line number and position of every record against those rules, with no refusal
   * - ``bmode_scan_refusal``
     - a B-mode IQ line whose ``LINE_MIN_PERIOD`` ends 151 to 401 cycles after its line done, crossed during the line, after line done and in the last refused and first allowed cycle of the period, then a compound B-mode line whose period ends inside its flush, crossed in the flush, either side of the end of the period, and in the cycle of line done and the next. Every crossing but the first allowed one and the one after line done must be refused, with ``CNT_FIRED``, ``CNT_REFUSED``, ``LINE_NUMBER`` and ``ERROR.REFUSED`` read after each step and after a counter clear, and the records must be numbered without gaps
   * - ``bmode_scan_rate``
     - 20 crossings 2,000 cycles apart (32 kHz) over B-mode lines of 4,096 samples at D = 2 at 60 % random ready. Whether each fires follows from the line done of the line before (all fire in the large build, some are refused in the small one), and the counters, one B-mode line record per fired line at its position, no drop and every C\ :sub:`T0` at the pulser pins must agree with that
   * - ``bmode_scan_stall_mix``
     - six plain IQ lines of 2,048 samples, two B-mode lines of 4,096 samples at D = 2, a plain line, a compound B-mode line and two small lines queued behind a stopped stream, which then drains at 35 % ready after a stall of 3,000 cycles, and small plain, B-mode, compound and STA B-mode sets queued behind stalls of 200 to 1,500 cycles. The model's drops must fall exactly where the FIFO had no room, the drop records of plain, B-mode and compound B-mode lines must carry bit 13, the compound bit and a count of 0, and ``CNT_DROPPED`` and the unchanged beats are checked
   * - ``bmode_reset_detector``
     - eight rounds of a refused commit that raises ``CONFIG_CAUSE``, ``ERROR.CONFIG`` and ``irq_o``, then a reset of 2 to 10 cycles under APB traffic, encoder steps and overrange, asserted 0 to 15 cycles after the last pair of a B-mode line at D = 2, 4 or 8 reaches the detector with the stream free, or up to 19 cycles with the stream stalled behind the record before. Every port is checked in reset, the first access after the release (a read of ``BMODE``, g\ :sub:`0`, g\ :sub:`32`, ``LINE_MODE`` or ``CONFIG_CAUSE`` in turn) returns 0, the registers, counters and ``irq_o`` are at their reset values, nothing leaves the stream or fires over a sweep each way, and two B-mode lines of a fresh set, numbered from 0, equal the model
   * - ``bmode_reset_stalled``
     - the checks of ``bmode_reset_detector`` after a reset with a B-mode record partly sent and the stream stopped, while its line is in flight or after its line done (six rounds, lines of 1,024 to 4,096 samples at D = 2 or 4), and after the eighth full line at D = 2 is dropped behind a stopped stream, with ``ERROR.DROPPED`` and ``CNT_DROPPED`` of 1
   * - ``bmode_reset_commit``
     - the checks of ``bmode_reset_detector`` after a reset that cuts a commit of new ``BMODE`` and ``GAIN`` values (clearing the flag in odd rounds) in its check or while it waits for a frame end, after a ``GAIN`` write refused with ``ERROR.LOCKED``, or that cuts more than ten back-to-back ``GAIN`` writes, in six rounds with the stream free and stalled. The first access is a write of g\ :sub:`0` or g\ :sub:`32`, which must not be locked, and after a line without the flag a commit of ``BMODE`` and the flag alone gives a B-mode line on the reset gains and the entry written first
   * - ``bmode_reset_first_access``
     - each of ten first accesses (a read and a write of ``BMODE``, g\ :sub:`0`, g\ :sub:`32`, ``LINE_MODE`` and ``CONFIG_CAUSE``) after a reset at a random point of a B-mode line, a read returning 0, a write taking effect and a write of ``CONFIG_CAUSE`` ending with PSLVERR, each with one wait state. Then a g\ :sub:`32` write, a ``BMODE`` write and a ``LINE_MODE`` read driven at the pins with their setup phase in reset must complete with two wait states, 3 cycles after the release, and every round ends with the checks of ``bmode_reset_detector``
   * - ``bmode_reset_compound``
     - the checks of ``bmode_reset_detector`` after a reset in look 0, in a later look, in the flush after the last pair and while the bytes of the phase words pass the detector, in compound B-mode lines of M = 2, 16 and 3 to 8 (eight rounds, the last four stalled), followed by compound B-mode lines
   * - ``bmode_reset_sta``
     - the checks of ``bmode_reset_detector`` after a reset in the first, a middle and the last firing and after the last output word of STA B-mode lines of every ring and of random masks of two rings or more (eight rounds, three stalled), with every firing on its timing count, followed by STA B-mode lines of a random mask
   * - ``bmode_reset_applied``
     - four rounds of lines without the flag, then a commit that sets it, applied at once with scanning disabled or by the frame end of a reversal with scanning enabled, and a reset within 12 cycles of reading ``STATUS.ARMED`` clear, before any line of the new set. The checks of ``bmode_reset_detector`` follow, with a line without the flag and a B-mode line on the reset gains

The cases of ``sta_full_scale`` are listed below. The beam of one firing is
then 131,068 or -131,072 in the large build, the highest and lowest values that
eight rings can reach, and 81,918 or -81,920 in the small build.

.. table:: Full-scale STA cases

   ============= ============ ===== ===============
   Input (LSB)   Firings      h     Saturation flag
   ============= ============ ===== ===============
   2047          every ring   3     no
   -2048         every ring   3     no
   2047          1            0     no
   2047          2            0     yes
   -2048         2            1     no
   -2048         3            0     yes
   ============= ============ ===== ===============

The line-done tests predict line done from the counts of section 9 of the
interface specification and the cycle C\ :sub:`T0` of the line's last firing,
which they read at the pulser pins. Every ring (the transmitting ring alone on
an STA line) plays four positive samples from T0 with no transmit delay, and a
coded zone has non-zero chips of four samples, so each firing makes exactly one
run of pulser words. The crossing's encoder edge is placed 19 cycles before the
intended decision. The lines have 64 to 256 samples, a random encoder filter,
``LINE_MIN_PERIOD`` 0 and a stream that is always ready, so only the in-flight
rule can refuse. Each test runs two rounds unless ``+linedone_rounds`` says
otherwise, and also checks the model's line done against the prediction.

The reference model decides a step in the cycle that the specification gives,
19 cycles after the first sampling edge and three cycles after the decoder
sees the level, and takes the line state and the commit of that cycle.

The model reads the ADC pins from a history that holds the newest 131,072
cycles. It also holds the cycles that each fired line acquires until the
line's record is checked, so an ensemble of any length and T is computed
exactly, and a line that reads a cycle no longer held fails. Simulation time
is what bounds T. ``doppler_random`` draws T of 0, up to 31 cycles below a
member's duration or up to 400 cycles above it, so its longest line (16
members of four coded pair zones at N = 1,024) lasts about 140,000 cycles in
the small build. The simulator ran ``doppler_random`` at about 10,000 cycles
per second (300,000 cycles in 32 s in the large build), so one line of 16
members at the largest T of 2\ :sup:`20` - 1 cycles would take about half an
hour, and T stays within a few hundred cycles of a member's duration.

4. Measured targets
===================

The requirements' targets are measured by the make targets below. Their
figures are reported in the README. The simulator runs of the
targets that ``make figures`` collects and of ``make mutants`` start from the
random state of ``SEED``, as the tests do.

.. list-table:: Measured targets
   :header-rows: 1

   * - Make target
     - Measures
   * - ``make delay-accuracy``
     - share of exact delays and the largest error over random legal geometries, per build, then the share of STA delays equal to the exact two-way delay rounded once and their largest error over 24 random geometries inside the far-field condition with every ring transmitting, with every STA delay also checked bit for bit against the two-way law, then the share of receive and STA delays equal to the delay of the real geometry and their largest error over 24 random curved arrays per build
   * - ``make accuracy``
     - RF error of captured lines against the float delay-and-sum model over eight random legal geometries per build with ring joins (mid-word among them) and apodization ramps inside the line, 4,096-sample lines, tones 0.03, 0.1, 0.17, 0.23 and 0.3 of the sample rate, over the whole line, then compressed lines of six geometries with four codes each (Barker, Golay pairs and random codes) against the float model with the same chips and chip filters, among them coded and paired lines that peak within 1 dB of full scale, then inverted lines in the harmonic band with the harmonic-band bank and harmonic targets against the float model of the summed shots, with the residual of linear targets, then STA lines of four random geometries inside the far-field condition and the delay window with six transmit masks each (every ring, alternate rings, the outermost ring alone and a random sparse mask) against the float model of the summed firings, among them a line that gives every ring one geometry and one tone phase so that its firings add towards full scale at the smallest output shift that cannot saturate, then compound IQ lines of four random geometries with 2, 3, 8 and 16 looks whose tone moves by up to 0.9 of a quarter wavelength a look, one of them summed without rotation, and a coherent line towards full scale, against the float model of the rotated and summed looks with its own float phase estimate over the same window
   * - ``make latency``
     - transmit latency over 10,000 lines with random stalls and register traffic, both directions, then the transmit latency and the output latency over 10,000 lines with coded and uncoded last zones, then both over 10,000 lines with inverted zones, and the start of each shot B against the time between the shots that the specification gives, then 1,000 lines of Doppler and RF sets in both directions under stalls and register traffic, with every firing against the timing counts, the spacing m T of the members and the Doppler latency of 24 cycles from the last IQ pair of output cell 0 to the first record beat, then 2,000 lines under stalls and register traffic in sets of 25, three sets in four of them STA lines with a random mask and shift and the rest plain lines, with the transmit latency of every line, the T0 of every STA firing against the reference model, the spacing of the firings against the timing counts and the first record beat of an STA line against that of a plain line, then 1,000 lines of compound and RF sets under stalls and register traffic with every look against the timing counts, the spacing m T of the looks and the first record beat of a compound line against P + 64, and eight compound lines whose line done is probed by crossings decided in its cycle and in the next, then 13,500 lines of 1,000 sets (``latency_bmode``) whose every commit toggles BMODE, 500 of them with the scan stopped and 500 armed and applied at a frame end, with B-mode IQ, compound and STA lines between RF, IQ, Doppler and compound lines under random stalls and APB traffic, with T0 of every line, every firing against the timing counts and the first record beat against the first payload word at the line packer, then 24 crossings that probe line done (DR-54)
   * - ``make line-rate``
     - refusals and drops at 32 kHz with 4,096-sample lines and 60% random ready, the best rate of a Barker-13 line, of a Golay-16 pair line and of a plain inverted line, the best rate of a Doppler line of eight members (N = 4,096, D = 8) at the shortest T at which no member is late, the best rate of a 4,096-sample STA line from every ring with no receive origin and no dead time, and the best rate of a compound line of 4 and of 16 looks (N = 4,096, D = 4) at the shortest T at which no look is late, then B-mode lines of 4,096 samples at D = 2 at 32 kHz with 60% random ready, their best rate, and B-mode and IQ lines of the same set at a faster rate
   * - ``make harmonic``
     - error of the harmonic-band FIR bank against the ideal delay across its band and above it, and the fundamental cancellation and harmonic peak of a point target, still and with lateral motion between the shots, on the axis and half a beam width off it. The requirements set no figure for them.
   * - ``make doppler``
     - velocity error of a target on the axis over a sweep to 1.5 times the aliasing limit with one and two taps, clutter rejection of each wall filter still and with lateral probe motion of W/64 to W/4 a member, and R0 and R1 of every captured line against the float model of the ensemble. The requirements set no figure for them.
   * - ``make sidelobes``
     - peak position, main-lobe width, peak and integrated sidelobe levels of a point target for a Barker-13 line and a Golay-16 pair line at a short and at the longest chip, with the echo of the chips actually sent and the real-geometry echo model, against the float model and the unstretched code. The requirements set no figure for them.
   * - ``make sta``
     - lateral -6 dB width and peak sidelobe of point targets at seven depths from 500 to 3,500 samples over 29 lateral offsets out to six nominal beam widths, for an STA line of every ring, a single-zone line and a four-zone line, then the loss of the STA peak when the targets move by W/8 to 2 W between the first and the last firing (W the STA line's own width), and the lines captured with their acquisitions against the float model. The requirements set no figure for them.
   * - ``make compound``
     - coherent gain of a point target on the axis against the still line of the same M, for M = 2, 4, 8 and 16 with axial motion of 0 to a quarter wavelength a look, rotation on and off, the envelope walks at which the gain (output energy) and the peak of the target against M times look 0 fall by 1 and 3 dB, the phase words against the true displacement, the SNR gain of a still target in noise against 10 log10 M, and the loss with lateral probe motion of W/8 to 2 W over the line for 4 and 16 looks, every line against the float model. The requirements set no figure for them.
   * - ``make bmode``
     - lambda over every p from 1 to 2\ :sup:`35` (688,128 runs of equal lambda, both ends of each) against 1024 log2 p and its rounded value, then in each build the bytes of 198 B-mode lines over 15 IQ lines of the same echoes (random A from 0 to 4,095, F and gain tables, and A = 4,095 with gain steps of one unit) against the float mapping of the IQ line's pairs and against the integer rule, the bytes of tone lines against the float delay-and-sum chain, and the record sizes at N = 4,096 (DR-52, DR-53, DR-55). The target fails if a run fails, a figure does not parse, a byte is more than one LSB from the float mapping, fewer than 25 % of the bytes lie between the clamps, or a stated bound is exceeded
   * - ``make mutants``
     - the drawn one-line faults of ``dv/mutants/mutants.tsv`` against the unit tests named in it, in the large build, then the proofs of the waived and known rows
   * - ``make gls``
     - ``rf_single_zone`` on the synthesized netlist of each build, with the kit's cell and SRAM models, against the reference model
   * - ``make gls-reset``
     - every control output (``pready_o``, ``pslverr_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``irq_o``, each ``tx_pulse_o`` bit) known in reset and in 500 cycles after it, netlist started from X

The law figures of ``make delay-accuracy`` compare the applied delay with the
focus law and the two-way law of the interface specification (sections 4.5
and 4.18), evaluated on the programmed ``rho_sq`` and ``sag``. Its
real-geometry figures compare the delay with the geometry that those values
approximate. The testbench draws 24 spherically curved arrays per build, with
ring 0 on the axis and ring r at radius rho = 64 + p r + u samples. The pitch
p is an integer from 17 to 24 samples in the large build and from 20 to 31 in
the small build, u is real and below p / 2, and the curvature radius Rc is real
and lies between 600 and 2,000 samples. A ring's sag is s = rho\ :sup:`2` /
(2 Rc), and the ring is programmed with ``rho_sq`` = round(256 rho\ :sup:`2`)
and ``sag`` = round(16 s). With d(k) = sqrt(rho\ :sup:`2` + (k / 2 - s)\ :sup:`2`)
for each ring, the references in units of 1/16 sample are given below.

.. list-table:: Real-geometry references of make delay-accuracy
   :header-rows: 1

   * - Line
     - Reference
     - Samples counted
   * - receive, uncoded, N = 4,096
     - round(16 (k / 2 + d\ :sub:`r`\ (k)))
     - k = 0 .. 4,095 of every ring
   * - STA, every ring transmitting, N = 4,096
     - round(16 (d\ :sub:`t`\ (k) + d\ :sub:`r`\ (k)))
     - k = 0 .. 4,095 of every pair of transmitting ring t and receiving ring r

Each figure is the share of delays equal to its reference and the largest
error in phase steps, against the requirements' target of 99.9 % and one
step. The real rho and s are used in double precision and rounded once. The
arrays are drawn only under ``+real_geometry`` and after the law figures are
taken, so the unit test of the regression does not run them and the law
figures count the same samples in both runs. The law checks keep their own
verdict. ``make delay-accuracy`` also fails,
naming the figure, when a real-geometry figure misses the target. Because
``sag`` holds the sag to 1/16 sample, its rounding moves the delay by up to
half a phase step, and both real-geometry figures miss the target in both
builds.

The B-mode figures of release 1.6 are listed below for both builds. Over
every p, ``make bmode`` found lambda at most 1.1047 units from
1024 log2 p and at most one unit from its rounded value, with lambda from 0
to 35,840. Every byte of its B-mode lines (236,544 in all) equalled the
integer rule applied to the pairs of the IQ line, and the bound
0.5 + 1.61 A / 2\ :sup:`16` held.

.. list-table:: B-mode figures
   :header-rows: 1

   * - Figure
     - LARGE
     - SMALL
   * - byte against the float mapping, largest
     - 0.571 LSB
     - 0.567 LSB
   * - byte against the float delay-and-sum chain, largest, for tones at 0.03, 0.1, 0.17, 0.23 and 0.3 fs of 2,040, 700, 200, 60 and 20 LSB
     - 0.54, 0.53, 0.63, 1.93 and 4.29 LSB
     - 0.54, 0.55, 0.62, 1.26 and 3.32 LSB
   * - byte against the float delay-and-sum chain, RMS
     - 0.36 LSB
     - 0.36 LSB
   * - payload beats of B-mode against IQ records, N = 4,096, D = 2, 4 and 8
     - 256, 128 and 64 against 1,152, 576 and 288
     - the same
   * - compound record, M = 4, D = 4, N = 4,096
     - 1,030 bytes, 129 payload beats against 577
     - the same
   * - ``latency_bmode``, T0
     - 26 cycles on every line
     - 26 cycles on every line
   * - ``latency_bmode``, firings on their timing counts
     - 159,350
     - 151,995
   * - ``latency_bmode``, first record beat after the first payload word at the line packer (8,000 B-mode and 5,500 other lines)
     - 4 cycles, no variation
     - 4 cycles, no variation
   * - ``latency_bmode``, line-done probes
     - every probe on its count
     - every probe on its count
   * - B-mode lines at 32 kHz, 60% ready
     - 16 of 16 fired, none refused or dropped
     - 8 of 16 refused (a known issue)
   * - cycles in flight of a B-mode line
     - 1,158 (55.3 kHz)
     - 2,256

At 49.2 kHz in the large build ``make line-rate`` kept 32 of 32 B-mode lines,
while 10 of 32 IQ lines of the same set were dropped. Because every record now
passes the detector, the output latencies of ``make latency`` grew by
16 cycles. The first record beat now follows C\ :sub:`T0` +
floor(``rx_origin`` / SPC) of the last firing by 119 cycles (uncoded) and
199 cycles (coded) in the large build, and by 190 and 334 cycles in the small
build. ``make accuracy`` was run again on this revision and passed with its
figures unchanged. ``make delay-accuracy`` gives its law figures of the
earlier releases and fails on its real-geometry figures, which miss the
target (Alaotra-BF Known Issues, section 1).

Each row of the mutant table is a one-line fault that ``dv/mutants/run.py``
plants in a copy of the RTL, and the unit test named in the row must fail on
it. A failed check or assertion and the testbench's cycle watchdog are kills,
and a build error or a wall-clock time-out is none. ``dv/mutants/draw.py``
draws the lines, about half of them in control logic, and takes each fault
from its fixed list of operators. A revision draws only on the lines it added
or changed (``--since``), and rows already drawn follow their text when edits
move it (``--relocate``). Draws skip code that synthesis does not see, which
is every ``ifndef SYNTHESIS`` block, every checker block and every assertion
or cover line. A row leaves the table only when it does not build or its text
is gone. At most two survivors can be waived, each shown equivalent by a proof
in ``dv/mutants/eqy/``. A survivor proved equivalent beyond the waivers is
listed in ``dv/mutants/known.txt`` and in the known issues. It is reported as
known and does not fail ``make mutants``, but its proof still runs.

The rows are listed below by the revision that drew them, with the result of
``make mutants`` on release 1.6. Every row runs in the large build.

.. list-table:: Mutant rows
   :header-rows: 1

   * - Drawn for
     - Rows
     - Killed
     - Waived
     - Survived
   * - release 1.0
     - 28
     - 26
     - 2 (rows 11 and 27)
     - 0
   * - release 1.1 (pulse compression)
     - 12
     - 12
     - 0
     - 0
   * - pulse inversion
     - 3
     - 3
     - 0
     - 0
   * - Doppler ensembles (rows 51 to 65)
     - 14
     - 12
     - 0
     - 2 (rows 62 and 64)
   * - synthetic transmit aperture (rows 66 to 81)
     - 16
     - 16
     - 0
     - 0
   * - release 1.5, compound lines (rows 82 to 96)
     - 15
     - 14
     - 0
     - 1 (row 83)
   * - release 1.6, B-mode lines (rows 97 to 112)
     - 16
     - 15
     - 0
     - 1 (row 101)

The table holds 104 rows, of which 98 are killed, 2 are waived (rows 11 and
27) and 4 are known survivors (rows 62, 64, 83 and 101).

For release 1.6 16 rows were drawn with the seed text ``alaotra-1.6`` on the
lines changed since release 1.5, eight in control logic and eight in data.
Thirteen fall in the B-mode detector, two in the packer and one in the scan
walk. Fourteen were killed at once. Row 99 turns the bound of the phase-byte
loop from < into <=, which fills a byte lane above the count. It survived
until ``tb_bmode`` checked that the byte lanes above the count stay 0, as the
Alaotra-BF Microarchitecture now states (section 5.15), and that check kills
it. The rows drawn before follow their text to its new lines in the packer,
the register file and the scan walk.

Row 101 turns the bound ``entries_q >= 2`` of the scan walk's end-entry read
into ``entries_q > 2``. The two differ only at a count of 2, where both
address entry 0, so the read is unchanged. ``dv/mutants/eqy/101.eqy`` proves
the row equivalent and fails on a change that is not, and the row is listed
as a known survivor because both waivers stay on rows 11 and 27.

For release 1.5 15 rows were drawn on the lines changed since release 1.4.
Eight of them were drawn in the Doppler processor with the seed text
``alaotra-compound``. Four fall in the CORDIC, one each in the compound cell
control, the compound flush and the state memory, and one in the processor's
top module. Seven more were drawn with the seed text ``alaotra-1.5`` on the
changed lines of the register file, the sequencer, the encoder, the packer and
the transmit generator. Five of them fall in the commit check, one in the
packer and one in the transmit generator. Only three changed data lines of
those units fit an operator of the fixed list, so that draw gave seven rows,
not eight. Every row is killed by its unit test except row 83. Row 88 changes
the look field of a compound state read, which only the state memory's checks
read, and the assertion ``compound_read_after_write_a`` kills it.

Row 83 ties low the compound line-end flag in ``alb_doppler``, which only the
compound cover points read. Synthesis leaves the cover points out, so no
output can change, and ``dv/mutants/eqy/83.eqy`` proves the processor's
outputs equal with its submodules as black boxes. The row is listed as a
known survivor beside rows 62 and 64. The rows drawn before follow their text
to its new lines in the register file, the sequencer, the packer, the
transmit generator and the Doppler processor.

For the STA revision 16 rows were drawn with the seed text ``alaotra-sta`` on
the lines changed since release 1.3. Seven of them fall in the focus law and
the delay memory, three in the scan sequencer, three in the blender, two in
the transmit generator and one in the commit check. The whole table was run
again after the last changes to the testbenches and the reference model, and
every STA row is killed by its unit test. Row 47 of the pulse inversion rows
left the table because the sequencer line it faulted was rewritten for STA
lines. Rows 5, 26 and 28 of release 1.0 follow their text to its new lines in
the delay memory, which gained the running maximum of each ring's index above
them.

For the Doppler revision 14 rows were drawn on the lines changed since
release 1.2, five of them in the Doppler processor. Row 60 gave a second
driver to one element of ``cell_sum`` in ``alb_doppler_norm`` and did not
build, so it left the table and row 65 was drawn in the Doppler processor in
its place. Row 17 of release 1.0 left the table because the register file's
address split was rewritten when its read decode moved to
``alb_regfile_decode.sv``.

Rows 62 and 64 survive and are proved equivalent, but both waivers are taken,
so they are listed as known survivors. Row 64 widens one operand of
``r1_square`` in ``alb_doppler_norm``, which only the assertion
``r1_within_r0_a`` reads and whose low bits do not change
(``dv/mutants/eqy/64.eqy``). It was drawn before draws skipped code outside
synthesis. Row 62 takes the member of an IQ pair one decimator stage early.
The demodulator reads the member only with a valid pair, and
``dv/mutants/eqy/62.sby`` proves by induction that the two stages agree on
every valid pair while members reach the demodulator at least 100 idle cycles
apart. A member lasts at least 101 cycles beyond its line words. The stages
part on a valid pair only when members are 6 idle cycles apart or fewer,
which no legal ensemble reaches, so no test written from the specification
can kill the row.

Beside the drawn rows, 24 faults aimed at the STA rules of the interface
specification (section 4.18) and at the review rows DR-44 to DR-48 were
planted by hand, each in a copy of the RTL. These are deliberate test bugs,
and none of them is in the table. Each copy ran the 15 STA top-level tests,
``linedone_sta`` and the extra seeds of ``sta_random`` in both builds in the
simulator, and the unit test of the changed unit. The top-level tests caught
22 of them. A fault that drops the build's ring mask from a LINE_STA write was
caught only by the register file's unit test in the small build, because the
testbench masks the value before it writes it. ``sta_data_mask_bits``, added
since, writes the unused bits as they are, and its read-back checks caught the
same fault in a copy. A fault that clears the overrange mask at each firing of
an STA line was caught only by the ingest unit test, and it also passed the
STA reset tests added since, which raise overrange flags at random in every
firing. ``sta_data_overrange``, added later, raises the flag in the first and
in a middle firing alone, whose bit that fault clears before the trailer. A
fault in the upper
limit of the delay memory's hold was caught only by the assertion
``clamp_exact_a``, with the records equal to the model's.

5. Invariants
=============

The three invariants of the design are checked as below. Every fired line
yields exactly one line record or one drop record, in firing order, which the
top-level scoreboard checks on every test and the packer's assertions check on
every line. Table swaps happen only between frames, which the top level
asserts (no commit applied while a line is in flight) and the sequencer tests
check under dither and reversals. ``bmode_regs_locked`` and
``bmode_regs_frame_apply`` check that the detector fields of an armed commit
reach only the lines after the frame end. The delay error stays within its
bound, which ``tb_focus`` checks on every sample and every top-level record
checks through the exact model.

A Doppler ensemble is one line in flight and yields one record. Its members
fire in order, each at F\ :sub:`0` + m T or, when late, as soon as the
dead-time rule allows. ``tb_scan`` and ``doppler_pri`` check this on the pins,
and the sequencer proof covers member order and spacing for every input
(Alaotra-BF Formal Verification, section 4). The packer proof covers the
records of Doppler lines (same document, section 3).

While ``rst_ni`` is low no port may accept or give a transfer. The top-level
testbench asserts this in every test on both clock edges (``pready_o``,
``pslverr_o``, ``m_axis_tvalid_o`` and ``irq_o`` low, every ``tx_pulse_o``
code off). Every random choice of the testbench derives from the run seed
(``SEED``), so different seeds give different stimulus.

6. Cover points
===============

The cover points of the plan are cover properties in the RTL and covergroup
bins in the top-level testbench. A cover property is placed in the assertion
block at the end of the module whose logic it watches. A per-lane point is
written once for each lane, and lanes 2 and 3 exist in the large build only.
The covergroups are in ``tb_cover``, a passive monitor that sees the block's
ports only. ``make coverage`` counts every point in each build and fails on a
point that is not hit (Alaotra-BF Code Coverage, section 6).

The cover properties are listed below with the tests that hit them.

.. list-table:: Cover properties
   :header-rows: 1

   * - Point
     - Module
     - Hit when
     - Hit by
   * - ``cov_fifo_full``
     - ``alb_line_packer``
     - every one of the 2,048 FIFO beats holds a beat not yet taken
     - ``tb_packer``
   * - ``cov_fifo_no_credit``
     - ``alb_line_packer``
     - the free space, less the beats promised to records, is below a drop record
     - ``tb_packer``, ``fifo_refusal``
   * - ``cov_fifo_within_record``
     - ``alb_line_packer``
     - a line is admitted and leaves less than its own record size free
     - ``tb_packer``, ``line_rate``, ``dr11_full_line``, ``long_stall_drop``
   * - ``cov_admit_while_stalled``
     - ``alb_line_packer``
     - a line is admitted while a beat waits with ``m_axis_tready_i`` low
     - ``tb_packer``, ``long_stall_drop``, ``fifo_refusal``, ``stall_traffic``
   * - ``cov_drop_while_stalled``
     - ``alb_line_packer``
     - a drop record is written while a beat waits with ``m_axis_tready_i`` low
     - ``tb_packer``, ``fifo_refusal``, ``long_stall_drop``
   * - ``cov_word_cross_lane0`` to ``cov_word_cross_lane3``
     - ``alb_delay_mem``
     - the word holding the lowest tap of lane l differs from that of the sample before (lane 0 against the top lane of the previous word)
     - ``tb_delay``, ``corner_word_boundary`` and most RF tests
   * - ``cov_index_step_mid_word``
     - ``alb_delay_mem``
     - the integer delay index differs between two lanes of one delay word
     - ``tb_delay``, ``corner_word_boundary`` and most RF tests
   * - ``cov_ring_join_lane0`` to ``cov_ring_join_lane3``
     - ``alb_apod_sum``
     - the first non-zero weight of a ring falls in lane l (lane 0 from the second word on)
     - ``tb_apod``, ``corner_word_boundary`` and most RF tests (``corner_join_mid_word`` for lanes 0, 1 and 3)
   * - ``cov_crossfade_at_line_end``
     - ``alb_zone_blend``
     - the last firing starts with a crossfade that ends on the last sample of the line (S + B = N, B > 0)
     - ``corner_crossfade_end``
   * - ``cov_zones_1`` to ``cov_zones_4``
     - ``alb_zone_blend``
     - the last firing of a line of one, two, three or four zones starts
     - ``tb_blend``, ``multi_zone``
   * - ``cov_decim_2``, ``cov_decim_4``, ``cov_decim_8``
     - ``alb_iq_demod``
     - the last IQ word of a line with D = 2, 4 or 8 leaves the demodulator
     - ``tb_iq``, ``iq_lines``, ``iq_rf_switch``
   * - ``cov_overrange_seen``
     - ``alb_adc_ingest``
     - an acquired sample outside the blanking window carries its overrange flag
     - ``tb_ingest``, ``rf_single_zone``
   * - ``cov_overrange_blanked``
     - ``alb_adc_ingest``
     - an overrange flag falls inside the blanking window and is ignored
     - ``tb_ingest``
   * - ``cov_test_pattern_mismatch``
     - ``alb_adc_ingest``
     - the ramp checker flags a ring
     - ``tb_ingest``, ``tp_ramp``
   * - ``cov_reset_in_stalled_line``
     - ``alb_top``
     - reset is asserted in the clock after one with a line in flight and ``m_axis_tready_i`` low
     - ``reset_mid_line``, ``reset_shot_b``, ``reset_invert_shot_b``, ``doppler_reset``
   * - ``cov_commit_applied``
     - ``alb_regfile_commit``
     - a commit is applied
     - ``tb_regfile`` and every top-level test that commits
   * - ``cov_refused_empty_mask``, ``cov_refused_zone_order``, ``cov_refused_overlap``, ``cov_refused_length``, ``cov_refused_mode``, ``cov_refused_scan``, ``cov_refused_geometry``
     - ``alb_regfile_commit``
     - a commit is refused with that cause
     - ``tb_regfile`` (``regs`` also refuses an empty mask and a length, ``iq_rf_switch`` a mode)
   * - ``cov_locked_write``
     - ``alb_regfile``
     - a shadow write is refused while a commit is armed
     - ``tb_regfile``, ``dither_commit``, ``reset_mid_line``
   * - ``cov_dither_in_distance``
     - ``alb_scan_encoder``
     - a step against the direction stays within the reversal distance
     - ``tb_scan``, ``dither_commit``, ``corner_reversal``
   * - ``cov_refused_in_flight``, ``cov_refused_period``, ``cov_refused_credit``
     - ``alb_scan_walk``
     - a crossing is refused because a line is in flight, the minimum period has not passed, or the FIFO has no room for a drop record
     - ``tb_scan`` (``doppler_refused`` and ``line_rate`` also for a line in flight, ``fifo_refusal`` for the credit)
   * - ``cov_frame_end_reversal``, ``cov_frame_end_table``
     - ``alb_scan_walk``
     - a frame ends at a reversal or at the last table entry
     - ``tb_scan``, ``corner_reversal``, ``dither_commit``
   * - ``cov_pair_first_zone``, ``cov_pair_later_zone``, ``cov_coded_last_zone``
     - ``alb_scan_seq``
     - a shot B of the first zone or of a later zone starts, or the last firing of a line is coded
     - ``tb_scan``, ``pair_stall_drop``, ``coded_random``
   * - ``cov_chip_len_1``, ``cov_chip_len_16``
     - ``alb_tx_gen``
     - a coded firing with chips of 1 or 16 samples starts playing
     - ``tb_tx``, ``pair_stall_drop``, ``coded_random`` (1), ``code_refusals`` (16)
   * - ``cov_coded_blank_beyond_pattern``
     - ``alb_adc_ingest``
     - a coded firing blanks a sample past the first 64 of its code
     - ``pair_stall_drop``, ``coded_random``, ``golay_pairs`` and most coded tests
   * - ``cov_anchor_past_line``, ``cov_delay_past_line``
     - ``alb_focus_law``
     - an anchor set or a delay word lies past sample 4,095
     - ``tb_focus``, ``coded_longest``, ``dr29_pair_end``
   * - ``cov_clamp_high_past_line``, ``cov_clamp_low_past_line``
     - ``alb_delay_mem``
     - an index is clamped at either limit past sample 4,095
     - ``tb_delay``
   * - ``cov_word_past_line``
     - ``alb_fir_bank``
     - a FIR word lies past sample 4,095
     - ``tb_fir``, ``coded_longest``
   * - ``cov_full_weight_past_line``, ``cov_ramp_weight_past_line``, ``cov_range_past_line``
     - ``alb_apod_sum``
     - a full or ramp weight, or the range flag, falls past sample 4,095
     - ``tb_apod``
   * - ``cov_chips_one``, ``cov_chips_short``, ``cov_chips_mid``, ``cov_chips_long``
     - ``alb_pulse_comp``
     - a coded firing with 1, 2 to 7, 8 to 12 or 13 to 16 chips starts
     - ``tb_comp``, ``coded_random``, ``pair_stall_drop``
   * - ``cov_len_one``, ``cov_len_max``, ``cov_shot_b``, ``cov_corr_sat``
     - ``alb_pulse_comp``
     - a coded firing with chips of 1 or 16 samples or a shot B starts, or a compressed word saturates
     - ``tb_comp``, ``coded_random``, ``coded_zones`` (saturation)
   * - ``cov_shot_b``, ``cov_shot_b_first_zone``, ``cov_shot_b_past_ramp``, ``cov_line_saturation``
     - ``alb_zone_blend``
     - a shot B starts, a shot B of the first zone starts, a shot B adds past its crossfade, or the final rounding saturates
     - ``tb_blend`` (all four), ``pair_stall_drop`` and ``coded_random`` (the shot B points)
   * - ``cov_refused_code``
     - ``alb_regfile_commit``
     - a commit is refused for its code check
     - ``tb_regfile``, ``code_refusals``
   * - ``cov_refused_code_invert``, ``cov_applied_invert_loose_chips``
     - ``alb_regfile_commit``
     - a commit is refused for a fired zone with CODED and INVERT, or applied with an uncoded inverted zone whose chip fields a coded zone could not have
     - ``tb_regfile``, ``invert_refusals``
   * - ``cov_invert_first_zone``, ``cov_invert_later_zone``, ``cov_invert_last_zone``, ``cov_invert_eighth_shot``, ``cov_invert_with_pair``
     - ``alb_scan_seq``
     - an inverted shot B of the first, a later or the last zone starts, an inverted shot B is the eighth firing, or it fires in a line with a paired zone
     - ``tb_scan``, ``invert_mixed``, ``invert_random``
   * - ``cov_invert_latched``, ``cov_invert_cuts_pattern``
     - ``alb_tx_gen``
     - an inverted firing is latched, or it cuts a pattern still playing
     - ``tb_tx``, ``invert_random``
   * - ``cov_shot_b_unpaired``, ``cov_invert_bypass``
     - ``alb_pulse_comp``
     - a coded shot B without PAIR starts (driven by the unit testbench only, because the sequencer never fires one), or an inverted shot B takes the bypass
     - ``tb_comp`` (both), ``invert_random`` (bypass)
   * - ``cov_invert_shot_b``, ``cov_invert_first_zone``, ``cov_invert_later_zone``
     - ``alb_zone_blend``
     - an inverted shot B starts, on the first zone or on a later zone
     - ``tb_blend``, ``invert_mixed``, ``invert_random``
   * - ``cov_inverted_record``, ``cov_inverted_drop``
     - ``alb_line_packer``
     - the record of a line with an inverted zone is written, or such a line is dropped
     - ``tb_packer``, ``invert_stall_drop``, ``invert_random``
   * - ``cov_doppler_record``, ``cov_doppler_drop``, ``cov_pri_late_trailer``
     - ``alb_line_packer``
     - the record of a Doppler line is written, a Doppler line is dropped, or a record with the PRI-late bit is written
     - ``tb_packer`` (all three), every Doppler test (record), ``doppler_stall_drop`` (drop), ``doppler_pri`` and ``doppler_random`` (PRI-late bit)
   * - ``cov_refused_doppler``
     - ``alb_regfile_commit``
     - a commit is refused for its Doppler check
     - ``tb_regfile``, ``doppler_commit``
   * - ``cov_member_late``, ``cov_member_waits_due``
     - ``alb_scan_seq``
     - a member starts late, or a member ready to start waits until it is due
     - ``tb_scan``, ``doppler_pri``, ``doppler_random`` (both), most Doppler tests (waiting)
   * - ``cov_ensemble_2``, ``cov_ensemble_16``
     - ``alb_scan_seq``
     - the last member of an ensemble of 2 or of 16 members starts
     - ``tb_scan``, ``doppler_shapes``, ``doppler_commit`` (both), ``doppler_random`` (2), ``doppler_exponent`` (16)
   * - ``cov_doppler_paired``, ``cov_doppler_inverted``, ``cov_doppler_coded``, ``cov_doppler_zones``
     - ``alb_scan_seq``
     - a paired, an inverted, a coded or a later-zone firing of a member after the first starts
     - ``tb_scan``, ``doppler_zones``, ``doppler_random`` (all four), ``doppler_pri`` (all but the paired firing)
   * - ``cov_overrange_kept_by_member``
     - ``alb_adc_ingest``
     - a later member starts while the line's overrange mask is set
     - ``tb_ingest``, ``doppler_flags``, ``doppler_shapes``
   * - ``cov_flags_kept_by_member``
     - ``alb_zone_blend``
     - a later member starts while the line's range or saturation flag is set
     - ``tb_blend``, ``doppler_flags`` and most Doppler tests
   * - ``cov_sat_kept_by_member``
     - ``alb_iq_demod``
     - the first IQ pair of a later member leaves while the line's saturation flag is set
     - ``tb_iq``
   * - ``cov_wall_0`` to ``cov_wall_3``, ``cov_gate_1`` to ``cov_gate_8``, ``cov_ensemble_2``, ``cov_ensemble_16``
     - ``alb_doppler``
     - the last output of a Doppler line with that K, G or M leaves the processor
     - ``tb_doppler`` (all), ``doppler_commit`` (all but ``cov_gate_8``), ``doppler_shapes`` (all but ``cov_wall_1``), and other Doppler tests
   * - ``cov_exp_zero``, ``cov_exp_max``, ``cov_round_carry``
     - ``alb_doppler_norm``
     - an output cell leaves with exponent 0 or 31, or R0 rounds up to 2\ :sup:`17` and takes the next exponent
     - ``tb_doppler`` (all three), ``doppler_exponent`` (0 and the carry), most Doppler tests (0)
   * - ``cov_sta_round_up``, ``cov_sta_round_down``
     - ``alb_focus_twoway``
     - an STA sample of some lane takes the two-way correction c = +1 or c = -1
     - ``tb_focus``, ``sta_point_targets``, ``sta_window_edge`` and most STA tests
   * - ``cov_index_held``
     - ``alb_delay_mem``
     - a lane's index is held at the running maximum of its ring
     - ``tb_delay``, ``sta_point_targets``, ``sta_iq`` and most STA tests
   * - ``cov_held_at_high``
     - ``alb_delay_mem``
     - a held lane is also clamped at the top of the window
     - ``tb_delay``, ``sta_far_field``, ``sta_random``
   * - ``cov_held_below``
     - ``alb_delay_mem``
     - a held lane is also clamped at the bottom of the window
     - ``tb_delay``, ``sta_random`` (large build)
   * - ``cov_sta_blank_late_ring``
     - ``alb_adc_ingest``
     - the outermost ring is blanked over the window of an STA firing
     - ``tb_ingest``, ``sta_point_targets``, ``sta_sparse_masks``, ``sta_window_edge``
   * - ``cov_sta_overrange_blanked``
     - ``alb_adc_ingest``
     - an overrange sample falls inside the blanked window of an STA firing
     - ``tb_ingest``
   * - ``cov_sta_cuts_pattern``
     - ``alb_tx_gen``
     - an STA firing starts while the pattern of other rings is still playing and cuts it off
     - ``tb_tx``
   * - ``cov_sta_range``
     - ``alb_apod_sum``
     - an STA sample sets the delay-range flag
     - ``tb_apod``, ``sta_window_edge``, ``sta_far_field``, ``sta_saturation``
   * - ``cov_sta_clamp_unweighted``
     - ``alb_apod_sum``
     - a ring of an STA sample is clamped where a weight is zero, and sets no flag
     - ``tb_apod``, ``sta_window_edge``, ``sta_point_targets`` (large build)
   * - ``cov_sta_single_firing``, ``cov_sta_later_firing``
     - ``alb_zone_blend``
     - an STA line of one firing, or a later firing of an STA line, starts
     - ``tb_blend``, ``sta_sparse_masks``, ``sta_window_edge``, ``sta_point_targets``
   * - ``cov_sta_shift_3``
     - ``alb_zone_blend``
     - an STA firing with h = 3 starts
     - ``tb_blend``, ``sta_point_targets``, ``sta_saturation``
   * - ``cov_sta_saturation``
     - ``alb_zone_blend``
     - a sample of an STA line saturates at the output rounding
     - ``tb_blend``, ``sta_saturation``
   * - ``cov_sta_record``, ``cov_sta_drop``
     - ``alb_line_packer``
     - the record of an STA line is admitted, or an STA line is dropped
     - ``tb_packer``, ``sta_stall_drop`` (both), every STA test (records)
   * - ``cov_refused_sta``, ``cov_refused_sta_beside_other``
     - ``alb_regfile_commit``
     - a commit is refused under the STA cause, alone or with another cause
     - ``tb_regfile``, ``sta_commit``
   * - ``cov_applied_sta``
     - ``alb_regfile_commit``
     - a commit that sets LINE_MODE.STA is applied
     - ``tb_regfile`` and every STA test
   * - ``cov_sta_one_ring``, ``cov_sta_every_ring``, ``cov_sta_outer_ring``
     - ``alb_scan_seq``
     - an STA line of one firing, the last firing of a line of every ring, or a later firing on the outermost ring is sent
     - ``tb_scan``, ``sta_sparse_masks``, ``sta_point_targets``, ``sta_random``
   * - ``cov_decim_2``, ``cov_decim_4``, ``cov_decim_8``
     - ``alb_bmode``
     - lane 0 takes a pair at D = 2, 4 or 8
     - ``tb_bmode``, ``bmode_decim`` (all three), ``bmode_random``
   * - ``cov_second_lane``
     - ``alb_bmode``
     - the last lane takes a pair (lane 1 of the large build, at D = 2)
     - ``tb_bmode``, ``bmode_decim``, ``bmode_gain``, ``bmode_stall_drop`` and the other B-mode tests at D = 2
   * - ``cov_phase_bytes``, ``cov_phase_single``
     - ``alb_bmode``
     - the detector sends the bytes of phase words, or those of one phase word alone
     - ``tb_bmode``, ``bmode_compound`` (both), ``bmode_alternate``, ``bmode_random``
   * - ``cov_power_zero``, ``cov_power_max``
     - ``alb_bmode_lane``
     - a pair with p = 0, or with its leading one at bit 35, enters the lane
     - ``tb_bmode`` (both), ``bmode_silent`` (p = 0)
   * - ``cov_depth_zero``, ``cov_segment_last``
     - ``alb_bmode_lane``
     - the pair at depth 0, or a pair of gain segment 31, reaches the gain stage
     - ``tb_bmode`` and every B-mode test (depth 0), ``bmode_decim``, ``bmode_gain``, ``bmode_slope`` and ``bmode_stall_drop`` (segment 31)
   * - ``cov_slope_zero``, ``cov_slope_max``
     - ``alb_bmode_lane``
     - a pair reaches the byte stage with A = 0 or A = 4,095
     - ``tb_bmode``, ``bmode_slope`` (both), ``bmode_silent`` and ``bmode_clamp`` (4,095)
   * - ``cov_clamp_low``, ``cov_clamp_high``
     - ``alb_bmode_lane``
     - a pair with p > 0 is clamped at 0 or at 255
     - ``tb_bmode``, ``bmode_clamp``
   * - ``cov_bmode_record``, ``cov_bmode_drop``
     - ``alb_line_packer``
     - the record of a B-mode line that is not a compound line is admitted, or a B-mode line is dropped
     - ``tb_packer``, ``bmode_stall_drop`` (both), every B-mode test (records)
   * - ``cov_bmode_padded_beat``, ``cov_bmode_whole_beats``
     - ``alb_line_packer``
     - the record of a B-mode line is admitted whose bytes end inside a payload beat, or at the end of one
     - ``tb_packer``, ``bmode_compound`` (inside a beat), ``bmode_decim`` and ``bmode_stall_drop`` (at the end)
   * - ``cov_bmode_full_pairs``
     - ``alb_line_packer``
     - SPC / 2 bytes of a B-mode line that is not a compound line arrive in one cycle (two in the large build)
     - ``tb_packer``, ``bmode_decim`` and the other B-mode tests at D = 2
   * - ``cov_bmode_compound_record``, ``cov_bmode_compound_odd_end``
     - ``alb_line_packer``
     - the record of a compound B-mode line is admitted, or the last phase word of such a line arrives alone (M even)
     - ``tb_packer``, ``bmode_compound`` (both), ``bmode_alternate``, ``bmode_random``
   * - ``cov_bmode_sta_record``
     - ``alb_line_packer``
     - the record of an STA B-mode line is admitted
     - ``tb_packer``, ``bmode_sta``, ``bmode_alternate``, ``bmode_random``

The covergroup ``cg_record`` is sampled on every record and ``cg_line`` on
every line record except those of Doppler lines, whose word count gives no
factor. The scoreboard samples ``cg_doppler_line`` on every Doppler line it
checks, dropped or not, and ``cg_compound_line`` on every compound line, with M,
h, the window and ``ROTATE_OFF`` from the model's active set and the output
saturation from the model, because a drop record carries none of them.
``cg_line`` skips compound records too. ``cg_sta_line`` is sampled on every STA record, line
or drop, with the transmit mask, the mode and the flags read from the record
and h from the model's active set. Its bins of mask size and ring are array
bins up to the build's ring count, so the small build has no bins for rings 5
to 7 or for more than five rings. Bin ``size[i]`` counts masks of i + 1 rings,
``ring[i]`` ring i and ``h[i]`` the shift i.

The scoreboard samples ``cg_bmode_line`` on every B-mode record, line or drop,
with D, the kind (plain, compound or STA), the zones and their coded and
inverted flags from the model's active set. Its lane bin counts two lanes for
a line that is not a compound line at D = 2 in the large build, and one lane
otherwise, so the small build has no bin for two lanes. ``cg_bmode_bytes`` and
``cg_bmode_gain`` are sampled on every B-mode line record. A and F come from
the active set, and the clamps, the zero powers and the gain segments come
from the model's last record, because a byte shows none of them. A gain
segment j is counted where a pair gives g\ :sub:`j+1` a non-zero weight, so
segment 31 is the use of g\ :sub:`32`. ``cg_line`` skips B-mode records, as
it skips compound records. The covergroup bins are listed below with the tests
that hit them.

.. list-table:: Covergroup bins
   :header-rows: 1

   * - Coverpoint
     - Bins
     - Hit by
   * - ``cg_line.cp_zones``
     - one, two, three, four zones
     - ``rf_single_zone``, ``multi_zone``, ``iq_lines``
   * - ``cg_line.cp_format``
     - RF, IQ with D = 2, 4 and 8
     - ``rf_single_zone``, ``iq_lines``, ``iq_rf_switch``
   * - ``cg_line.cr_zones_format``
     - each zone count in RF mode
     - ``rf_single_zone``, ``multi_zone``
   * -
     - one to four zones in IQ mode with each factor
     - ``iq_lines`` (one zone also ``iq_rf_switch``)
   * - ``cg_line.cp_length``
     - N up to 256, from 257 to 4,095, and 4,096
     - ``rf_single_zone``, ``long_stall_drop``, ``line_rate``, ``dr11_full_line``
   * - ``cg_record.cp_type``
     - line and drop records
     - ``rf_single_zone``, ``long_stall_drop``, ``fifo_refusal``
   * - ``cg_record.cp_direction``
     - forward and reverse crossings
     - ``rf_single_zone``, ``corner_reversal``, ``reversal_commit``
   * - ``cg_record.cp_ready``
     - ready always, on half or more of the cycles, on less than half, or low for 200 cycles in a row
     - ``rf_single_zone``, ``line_rate``, ``stall_traffic``, ``long_stall_drop``
   * - ``cg_code.cp_chips``
     - 1, 2 to 7, 8 to 12 and 13 to 16 chips
     - ``coded_random``, ``pair_stall_drop``, ``code_refusals`` (one chip), ``golay_pairs`` and ``coded_zones`` (8 to 16)
   * - ``cg_code.cp_chip_len``
     - chips of 1 and of 16 samples
     - ``coded_random``, ``pair_stall_drop``
   * - ``cg_code.cp_pair``
     - a pair on the first zone and on a later zone
     - ``golay_pairs`` (first zone), ``dr30_pair_weight`` (later zone), ``coded_random``, ``pair_stall_drop``
   * - ``cg_coded_line.cp_pair_drop``
     - a paired line dropped whole
     - ``pair_stall_drop``
   * - ``cg_coded_line.cp_comp_sat``
     - a line whose compressed samples saturated
     - ``coded_zones``, ``coded_random``
   * - ``cg_coded_line.cp_coded_last``
     - a line whose last zone is coded
     - ``coded_random``, ``pair_stall_drop`` and most coded tests
   * - ``cg_invert_line.cp_invert_first``, ``cp_invert_later``, ``cp_invert_last``
     - a line whose first, a later or the last zone is inverted
     - ``invert_mixed``, ``invert_random``
   * - ``cg_invert_line.cp_invert_by_pair``
     - a line with an inverted zone next to a paired zone
     - ``invert_mixed``, ``invert_random``
   * - ``cg_invert_line.cp_invert_reserved``
     - an inverted zone whose pattern holds a reserved code
     - ``invert_mixed``, ``invert_random``
   * - ``cg_invert_line.cp_eight_firings``
     - a line of eight firings
     - ``invert_mixed``
   * - ``cg_invert_line.cp_invert_drop``
     - an inverted line dropped whole
     - ``invert_stall_drop``
   * - ``cg_doppler_line.cp_members``
     - 2, 3 to 8, 9 to 15 and 16 members
     - ``doppler_shapes`` and ``doppler_commit`` (2, 3 to 8 and 16), ``doppler_moving``, ``doppler_still`` and ``doppler_random`` (9 to 15)
   * - ``cg_doppler_line.cp_wall``
     - K = 0, 1, 2 and 3
     - ``doppler_still``, ``doppler_moving``, ``doppler_commit``
   * - ``cg_doppler_line.cp_gate``
     - G = 1, 2, 4 and 8
     - ``doppler_shapes`` (all), ``doppler_moving`` (1, 2 and 8), ``doppler_random`` (1, 2 and 4)
   * - ``cg_doppler_line.cp_decim``
     - D = 4 and 8
     - ``doppler_shapes``, ``doppler_bmode``, ``doppler_random``
   * - ``cg_doppler_line.cp_late``
     - a line with a late member
     - ``doppler_pri``, ``doppler_random``
   * - ``cg_doppler_line.cp_drop``
     - a Doppler line dropped whole
     - ``doppler_stall_drop``
   * - ``cg_compound_line.cp_looks``
     - 2, 3 to 8, 9 to 15 and 16 looks
     - ``compound_sizes``, ``compound_still``, ``compound_random``
   * - ``cg_compound_line.cp_shift``
     - h = 0 to 5
     - ``compound_sizes``, ``compound_still``, ``compound_full_scale``
   * - ``cg_compound_line.cp_window``
     - a window inside the line, from cell 0, to cell C, over the whole line and of one cell
     - ``compound_windows``, ``compound_random``
   * - ``cg_compound_line.cp_late``
     - a line with a late look
     - ``compound_pri``, ``compound_random``
   * - ``cg_compound_line.cp_rotate_off``
     - a line with ``ROTATE_OFF``
     - ``compound_rotate_off``, ``compound_still``
   * - ``cg_compound_line.cp_saturation``
     - a line whose output saturated
     - ``compound_full_scale``
   * - ``cg_compound_line.cp_drop``
     - a compound line dropped whole
     - ``compound_stall_drop``
   * - ``cg_sta_line.cp_mask_size``
     - masks of 1 to NUM_RINGS rings
     - ``sta_random`` (all), ``sta_sparse_masks`` (1 and the alternate masks), ``sta_saturation`` (every ring)
   * - ``cg_sta_line.cp_first_ring``, ``cp_last_ring``
     - each ring of the build first and last in the mask
     - ``sta_sparse_masks``
   * - ``cg_sta_line.cp_shift``
     - h = 0, 1, 2 and 3
     - ``sta_sparse_masks``, ``sta_random``
   * - ``cg_sta_line.cp_mode``
     - RF and IQ
     - ``sta_iq``, ``sta_random``
   * - ``cg_sta_line.cp_saturation``
     - a line with the saturation flag
     - ``sta_saturation``, ``sta_full_scale``
   * - ``cg_sta_line.cp_delay_range``
     - a line with the delay-range flag
     - ``sta_window_edge``, ``sta_far_field``, ``sta_near_hold``
   * - ``cg_sta_line.cp_drop``
     - an STA line dropped whole
     - ``sta_stall_drop``
   * - ``cg_bmode_line.cp_decim``
     - D = 2, 4 and 8
     - ``bmode_decim`` (all), ``bmode_gain``, ``bmode_silent`` and ``bmode_sta`` (2 and 8), ``bmode_clamp`` (2 and 4), ``bmode_slope`` (4), ``bmode_random``
   * - ``cg_bmode_line.cp_lanes``
     - one lane, and two lanes in the large build
     - ``bmode_decim`` and ``bmode_gain`` (both), ``bmode_stall_drop`` (two), ``bmode_compound`` (one)
   * - ``cg_bmode_line.cp_kind``
     - plain, compound and STA lines
     - ``bmode_alternate`` (all), ``bmode_random`` (all), ``bmode_compound`` (compound), ``bmode_sta`` (STA), most B-mode tests (plain)
   * - ``cg_bmode_line.cp_zones``
     - one zone, and two to four zones
     - ``bmode_gain`` and ``bmode_slope`` (one), ``bmode_zones``, ``bmode_alternate`` and ``bmode_reset`` (several), ``bmode_random``
   * - ``cg_bmode_line.cp_coded``, ``cp_inverted``
     - a line with a coded or paired zone, and one with an inverted zone
     - ``bmode_zones``, ``bmode_random``
   * - ``cg_bmode_line.cp_drop``
     - a B-mode line dropped whole
     - ``bmode_stall_drop``
   * - ``cg_bmode_bytes.cp_slope``
     - A = 0, 1 to 4,094 and 4,095
     - ``bmode_slope`` (all), ``bmode_silent`` and ``bmode_clamp`` (4,095), most B-mode tests (1 to 4,094)
   * - ``cg_bmode_bytes.cp_floor``
     - F = 0, 1 to 65,534 and 65,535
     - ``bmode_slope`` (all), ``bmode_silent`` (0), most B-mode tests (1 to 65,534)
   * - ``cg_bmode_bytes.cp_clamp_low``, ``cp_clamp_high``
     - a line with a pair of p > 0 clamped at 0, and one clamped at 255
     - ``bmode_clamp``
   * - ``cg_bmode_bytes.cp_zero_power``
     - a line with a pair of p = 0
     - ``bmode_silent``
   * - ``cg_bmode_gain.cp_segment``
     - gain segments 0 to 31, segment 31 the use of g\ :sub:`32`
     - ``bmode_gain``, ``bmode_decim``, ``bmode_slope`` and ``bmode_stall_drop`` (all, on lines of 4,096 samples), every B-mode test (the segments of its lines)
