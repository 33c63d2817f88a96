=========================
Alaotra-BF Design Review
=========================

1. Method
=========

The architecture was reviewed before design work, independently of its design
and with only the requirements and the plan. Concrete cases were worked
through it step by step, its budgets were recomputed, and only faults that
could be shown with a failing case were reported. The plan was then fixed. A second reading of the
plan against the requirements found the cases of section 3. Each fault, its
severity, the fix and the test or run that covers it are listed below.

2. Findings of the first review
===============================

The findings of the first review are listed below.

.. list-table:: First review
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Without a receive origin per zone, zone 0 with centre transmit delay 219 and zone 1 with 91 placed one reflector at depths d + 219 and d + 91, and the crossfade blended two images.
     - critical
     - Each zone has ``rx_origin``, and acquisition index 0 is ``rx_origin`` samples after T0.
     - top-level test ``dr1_zone_origin``
   * - DR-2
     - With zones {0, 1}, S1 = 1200 and blend 64, zone 0 writes the buffer up to 1263 only, yet the last zone added the buffer over the whole line, so stale data of an earlier line reached the output.
     - critical
     - A firing uses the buffer term only below the previous firing's end, which its descriptor carries.
     - blender unit test, top-level test ``dr2_stale_buffer``
   * - DR-3
     - Reverse lines fired one encoder edge away from forward lines of the same entry.
     - major
     - Entry p is crossed at the edge between counts p - 1 and p in both directions.
     - sequencer unit test, top-level test ``latency_constant``
   * - DR-4
     - The centre ring (rho_sq = 0, sag = 0, joined at 0) read taps at indices -3 to -1, so every line raised the delay-range flag.
     - major
     - Acquisition starts with a pre-roll at index -8.
     - top-level test ``dr4_centre_ring``
   * - DR-5
     - S1 = 1200, blend1 = 64, S2 = 1232 passed the commit, and the weights summed to 1.0625 at sample 1248.
     - minor
     - A commit with S\ :sub:`next` < S + B is refused.
     - register-file unit test
   * - DR-6
     - A commit with scanning disabled in mid-line took effect at once and ran the second zone under a new configuration.
     - critical
     - Every commit waits until no line is in flight, and disabling scanning stops new crossings only.
     - register-file unit test, top-level test ``dr6_disable_commit``
   * - DR-7
     - A second commit during the background refill of the scan table swapped the halves again and left a mixed table.
     - critical
     - A commit armed during the refill waits for it, a busy bit shows it, and the halves swap only if the scan shadow was written.
     - register-file unit test
   * - DR-8
     - An empty zone mask passed the commit, so a fired line had no firing, no record and held the record credit.
     - major
     - An empty mask is refused at commit, and the reset value fires zone 0.
     - register-file unit test, scoreboard
   * - DR-9
     - A commit at a reversal inside the table, or an enable in mid-sweep, needed a search of the scan table to find the next entry.
     - major
     - The sequencer steps its entry index by one per crossing and arms on the table end in the direction of travel.
     - sequencer unit test
   * - DR-10
     - Changing the encoder glitch filter from 2 to 8 clocks during a scan made every later line transmit 6 clocks late.
     - major
     - The filter's delay is padded to that of its longest setting.
     - sequencer unit test
   * - DR-11
     - A full-rate line writes 1.125 beats per clock into a FIFO of one beat per word, so 128 beats of every 4,096-sample line were lost.
     - critical
     - The FIFO word holds two beats (1,024 x 128 bits).
     - packer unit test, top-level test ``dr11_full_line``
   * - DR-12
     - The recurrence kept a stale step from the previous firing at k = 0, so an outer ring's lane saturated for up to 256 samples.
     - critical
     - Each anchor delivers s, the residual and the first step, and the recurrence reloads all three.
     - focus-law unit test
   * - DR-13
     - The small build acquires a 4,096-sample line in 2,048 clocks, more than the 2,000 clocks of a 32 kHz line.
     - critical
     - None possible. The target stands, is tested and the shortfall is listed with its measured figure.
     - top-level test ``line_rate``, known issue
   * - DR-14
     - sag has the resolution of one phase step, so against the physical geometry 22% of samples landed on another phase, enough alone to break the -66 dBFS target.
     - major
     - The law is defined on the programmed values and is exact there, and every model uses the same values.
     - focus-law unit test, ``accuracy`` run

3. Findings of the second review
================================

The cases of the second reading are listed below. Each was settled in the
specification before the affected unit was written.

.. list-table:: Second review
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-15
     - Shadow writes made after a commit was armed in mid-frame reached the shadow, so the swap activated a half-written set that the check had not seen.
     - critical
     - Every shadow is frozen from arming until the commit is applied or refused. Writes in that time get PSLVERR, and the check runs on the frozen set.
     - register-file unit test
   * - DR-16
     - One count of encoder dither during a sweep was a reversal, so it ended the frame and let an armed commit split the image.
     - critical
     - A reversal needs a programmable distance (``ENC_REVERSE``), and each entry fires at most once per sweep.
     - sequencer unit test, top-level test ``dither_commit``
   * - DR-17
     - The step that ends a frame by reversal is also the reverse crossing of an entry, and the order of swap and firing was open.
     - major
     - The commit is applied first and the crossing belongs to the new set. Derived values are computed from the frozen set before it is ready.
     - sequencer unit test, top-level test ``reversal_commit``
   * - DR-18
     - One square-root pipeline is fully loaded by the anchors of the large build (64 roots in 64 clocks), and interleaving the recurrence would double the load.
     - major
     - The recurrence is single-cycle. The large build has two square-root pipelines and the small build one, so an anchor set is ready 55 of 64 clocks (large) and 43 of 128 clocks (small) after issue.
     - focus-law unit test
   * - DR-19
     - IQ pairs had no defined depth, so the filter delay shifted the image with the decimation factor and the first pairs held the previous line's tail.
     - major
     - Pair m is centred on depth m D with odd-length symmetric filters, zeros outside the line, and no history across lines.
     - IQ unit test, top-level test ``iq_lines``

4. Findings of the review of the registered handshakes
======================================================

The APB decode and the commit handshake were moved behind registers to meet
64 MHz, which changed the architecture, so the changed plan was read again
independently of the change, with only the requirements and the documents.
Every finding was then worked through the RTL in a
directed unit test. None showed a fault of the RTL. Each showed a case that
the documents left open or stated wrongly, and the documents now give the
outcome cycle by cycle. D is the cycle in which a step or a commit is
decided, and A1 is the first access cycle of an APB transfer. Where a case
turned out to be less serious once specified, the severity first found is
given before the final one. The findings are listed below.

.. list-table:: Review of the registered handshakes
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-20
     - A reversal step that crosses an entry while a commit is ready seemed to be judged in D with the old set, so a change of the bidirectional flag, the minimum period or the table could fire or refuse the wrong line.
     - critical, major once specified
     - The crossing is judged in D + 1 with the committed set from the commit port. The interface specification (section 6.6) gives the cycles.
     - sequencer unit test (reversal variants), top-level test ``reversal_commit``
   * - DR-21
     - A line seemed to count as in flight only from its fire strobe in D + 3, so two crossings in adjacent cycles could fire overlapping lines, and a commit could split a frame.
     - critical, major once specified
     - A line is in flight from D + 1 of its firing step through line done, and a fire blocks the apply.
     - sequencer unit test (adjacent crossings, last-entry commit)
   * - DR-22
     - A swap was not among the values taken at the apply, so the next step could fire on an entry of the old table.
     - major, minor once specified
     - A swap or a count change seen in D disarms the crossing judged in D + 1, and the end entries are read again from D + 2.
     - sequencer unit test (swap at the next step)
   * - DR-23
     - The apply looked tied to a step, so a commit with the encoder parked would never apply, and "applied" had no single cycle.
     - major, minor once specified
     - The apply condition is checked in every cycle. The set is in effect and ``STATUS.ARMED`` is clear from D + 2.
     - sequencer unit test (commit without a step), register-file unit test (accesses around the apply)
   * - DR-24
     - A second decision seemed possible while the first apply was pending, because ``commit_ready_o`` is a register.
     - major, minor once specified
     - No decision is taken in D + 1, and ``commit_ready_o`` falls at the end of D + 1. Assertions check one apply per ready.
     - sequencer unit test (two commits in a row)
   * - DR-25
     - The start of the scan refill was not given, so a scan write straddling the swap could be lost to the refill.
     - major, minor once specified
     - The refill runs from D + 2. A scan write with A1 up to D + 1 is locked, and one with A1 from D + 2 is held until the refill ends.
     - register-file unit test (accesses around the apply)
   * - DR-26
     - The commit check and APB reads share the shadow scan half, and the 1,024-cycle budget of the check had no start.
     - minor
     - APB takes precedence over the check's reads, and the check starts in the cycle after arming or after the refill ends.
     - register-file unit test (check during traffic)
   * - DR-27
     - With two or more access cycles, the cycle in which a write takes effect and the cycle a read samples were undefined.
     - minor
     - A write takes effect at the edge that ends its last access cycle, and a read returns the value of A1.
     - register-file unit test (access cycles)
   * - DR-28
     - A transfer whose setup phase falls in reset had no defined outcome.
     - minor
     - The first access cycle after the release is taken as the setup phase, so the transfer completes with one more wait state.
     - register-file unit test (access across reset)

5. Findings of the review of coded excitation
=============================================

The addition of coded excitation, pulse compression and complementary pairs
was reviewed before its design, independently of it and with the
requirements, the plan and the specification of the built block. Cases of
ordinary operation, limits, mode changes and budgets were worked through.
The findings are listed below.

.. list-table:: Review of coded excitation
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-29
     - Shot A took its end from the next firing, which is shot B of the same zone. A paired zone 0 alone with START = BLEND = 0 gave shot A no output word, so the firing never ended and the line hung. A paired zone 3 with S = 3000 and B = 64 ended shot A at 3064, while shot B read the buffer to 4095 and added data of an earlier line.
     - critical
     - Both shots have the zone's end. Shot A reads the buffer below the previous zone's end and shot B below its own. Every fire strobe is asserted to have one output word or more.
     - top-level test ``dr29_pair_end``, sequencer and blender unit tests
   * - DR-30
     - A single-zone pair line on zone 1 kept START 1200 and BLEND 64 from a four-zone set. Shot A, the first firing, stored its samples with weight 1, but shot B added them with the ramp weight, which is 0 below 1200, so samples 0 to 1199 held shot A alone.
     - major
     - Shot B applies the weight that shot A applied, 1 for the first zone of the line and the ramp otherwise.
     - top-level test ``dr30_pair_weight``, blender unit test
   * - DR-31
     - Compression after dynamic focus stretches the code on outer rings by 2 / (1 + cos theta). The last chip of a 240-sample code lands 1.7 samples late on a ring 256 samples off axis at depth 3,000, so outer rings add incoherently and the sidelobes of a pair stop cancelling there.
     - major
     - The specification gives the slip and the code span that keeps it below an eighth of a carrier period for an aperture angle. Firmware narrows the aperture of a coded zone through its join depths.
     - ``make sidelobes`` (point-target peak and sidelobes of a Barker-13 line and a Golay-16 pair line with the real-geometry echo model)
   * - DR-32
     - The look-ahead of a coded firing reaches beam sample 4,351 and word 1,088 (large) or 2,176 (small). A depth index that wrapped at 4,096 would give an outer ring weight 0 and anchor the focus law at k = 0, corrupting the compressed samples from 3,848 on.
     - critical
     - The depth and word widths of the package hold the coded range, which the top checks at elaboration, and each unit asserts the range of its indices. The flags of the extra samples count.
     - top-level test ``coded_longest``, focus-law and apodization unit tests, ``make delay-accuracy``
   * - DR-33
     - The coded and paired zone masks need 8 bits, and the header has 6 free.
     - minor
     - Both masks are carried in free trailer bits.
     - top-level test ``dr33_record_masks``
   * - DR-34
     - A coded last zone lengthens the output latency by the compressor's lead and pipeline, against the rule that no register setting changes a timing count. A correlator stage holding a 16-way multiplexer, a negation and a wide addition would not meet 15.6 ns at the slow corner.
     - minor
     - The output latency is keyed on the last firing's coded flag, as the specification states. The tap multiplexer and the sign have a stage of their own, and each adder-tree stage holds one addition.
     - ``make latency`` (lines with coded and uncoded last zones), ``make synth``

6. Findings of the review of pulse inversion
============================================

The addition of pulse-inversion harmonic imaging was reviewed before its
design, independently of it and with the requirements, the plan, the
specification of the built block and the units that carried pairs. Cases of
ordinary operation, limits, mode changes and budgets were worked through.
The findings are listed below.

.. list-table:: Review of pulse inversion
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-35
     - A Barker-13 code with 13-sample chips fired as an inverted pair. The second harmonic of each chip goes with the square of its chip code, which is 1 for every chip, so the code vanished from the harmonic, and the compressor correlated an uncoded chip train against code A (peak 5 instead of 13, a plateau about 9 chips wide, no sidelobe margin). The bit-true and float models would have agreed with it.
     - major
     - ``INVERT`` is for uncoded zones. A fired zone with ``INVERT`` and ``CODED`` is refused at commit under the CODE cause.
     - top-level test ``invert_refusals``, register-file unit test
   * - DR-36
     - A 50 MHz probe in the large build with the NCO at 100 MHz puts the harmonic band at 0.31 to 0.47 fs, which no 8-tap bank interpolates (the windowed-sinc bank errs by -15.5 dB at 0.39 fs and -3 dB at 0.47 fs). The float model used the same coefficients and could not see it.
     - major
     - The specification states the usable band, with its top near 0.39 fs, and the probes it serves. The testbench designs a harmonic-band bank for that band.
     - ``make harmonic`` (error of the harmonic-band bank against the ideal delay across its band), ``make accuracy`` (inverted lines with that bank)
   * - DR-37
     - The plan gave a plain inverted 4,096-sample line about 2,200 clocks and a small probe motion between shots. It takes at least 2,259 + 2 floor(rx_origin / 4) + dead clocks, and with lines half a beam width apart fired back to back the second shot lands a quarter beam width away, so the fundamental cancels by only about 8 dB.
     - minor
     - The figures were corrected. The specification states the time between the shots and the sweep-speed limit that keeps the residual fundamental 20 dB below a still target. The front-end model can move scatterers between shots.
     - ``make line-rate`` (inverted line), ``make harmonic`` (cancellation still and with motion)
   * - DR-38
     - With zone 0 inverted, zone 1 plain, IQ by 4 and the NCO at 80 MHz for f0 = 40 MHz, the whole blended line is mixed at 2 f0, so zone 1 delivered its weak harmonic and the part of its fundamental in the filter's transition band. The plan's claim that plain zones are unchanged failed in IQ mode.
     - minor
     - The specification states that an IQ line is demodulated at one frequency after blending, and what a line that mixes inverted and plain zones gives.
     - top-level test ``invert_iq``
   * - DR-39
     - A single-zone plain inverted line fired the assertions that every shot B is coded, in the sequencer and the blender. Widening the paired set to get the second shot would have set the paired trailer mask for an inverted zone, and the transmitter and compressor would have selected code B for every shot B.
     - minor
     - The sequencer has a second-shot set, (CODED and PAIR) or INVERT, apart from the paired mask. Code B is selected only for shot B of a PAIR zone. The assertions follow the second-shot set, and the invert flag is latched with the play state of the firing.
     - top-level test ``invert_alone``, sequencer, transmitter and compressor unit tests

7. Findings of the review of the Doppler ensemble
=================================================

The addition of the Doppler ensemble was reviewed before its design,
independently of it and with the requirements, the plan and the
specification of the built block. Cases of ordinary operation, limits, mode
changes and budgets were worked through. The findings are listed below.

.. list-table:: Review of the Doppler ensemble
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-40
     - K = 2 with taps [1, -2, 1], M = 4 and a still cell of 20,000 in every member. The plan let every member below K ignore what it read, so member 1 dropped x0 from the history and member 2 computed x2 - 2 x1 + 0 = -20,000, giving R0 = 4e8 for pure clutter, or stale data of an earlier line or of the state before a reset. Member K also used an R0, R1 and y that no rule defined.
     - critical
     - The rule is set per field. Every member shifts the raw history, and member m uses only the history written by members m - 1 to 0. Member K ignores the R0, R1 and y it reads and writes R0 = abs(y)\ :sup:`2`, R1 = 0 and y. Members above K use the whole word.
     - top-level test ``doppler_still`` (K = 1, 2 and 3 from a random state memory), Doppler processor unit test
   * - DR-41
     - R0 = 2\ :sup:`18` - 1. The smallest shift that brings R0 below 2\ :sup:`17` is 1, and rounding half up then gives 131,072 = 2\ :sup:`17`, which the 18-bit word reads as -131,072. Cutting bits of the products before accumulation would also have broken abs(R1) <= R0, on which the R1 words rely.
     - critical
     - The exponent is the smallest shift for which the rounded R0 is below 2\ :sup:`17`. y is rounded once to 22 bits, and every later product and sum is exact.
     - top-level test ``doppler_exponent``, Doppler processor unit test
   * - DR-42
     - N = 4,096, D = 8, no dead time and a PRI equal to the member duration. Member m's last IQ pair reached the packer 17 cycles after member m + 1's strobe, and the ingest and blender cleared the overrange, range and saturation flags on every first strobe, so an overrange in member 0 alone left the trailer mask 0, ``CNT_OVERRANGE`` uncounted and ``ERROR.OVERRANGE`` clear. The plan's read-after-write gap between members was also about 88 clocks, not more than a hundred.
     - major
     - The first flag is split into member-first (datapath restart) and line-first (flags, packer, in-flight checks). The member index and last-member flag travel in the word tag, and the flags reach the trailer as the OR over every member. The read-after-write assertion is per cell.
     - top-level test ``doppler_flags``, blender, IQ demodulator and ingest unit tests
   * - DR-43
     - The plan's member duration counted the delay lead twice. The timing counts give 1,125 + floor(rx_origin / 4) + dead clocks for a 4,096-sample firing in the large build, so its example PRI of 1,200 was late for any rx_origin of 304 and more. A record of 2,048 words is 576 beats, not 1,152, and y needs 22 bits, not 21.
     - minor
     - The member duration is given from the timing counts, summed over the member's firings with the compressor's lead of coded firings. The figures were corrected and y is 22 bits.
     - top-level test ``doppler_pri`` (PRI equal to the duration and one cycle shorter), ``make latency``

8. Findings of the review of the synthetic transmit aperture
============================================================

The addition of the synthetic transmit aperture was reviewed before its
design, independently of it and with the requirements, the plan and the
specification of the built block. The delay law, the window, the line buffer
and the records were worked through concrete geometries and masks. The findings are listed below.

.. list-table:: Review of the synthetic transmit aperture
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-44
     - The plan summed the two one-way legs, each rounded as the receive law rounds it. With t = r, R = 2\ :sup:`20`, S = 0 and k = 32, sqrt(Q) = 1,055.515 and each leg rounds to 1,056, so the applied delay was 2,112, while the exact two-way delay 2,111.03 rounds to 2,111. For t = r only even phases were ever used, wrong on half the samples, and for t != r on about a quarter. Measuring the delay target on the receive law alone would have eased it.
     - critical
     - The two-way delay is rounded once, s\ :sub:`t` + s\ :sub:`r` + c with c from the residuals e = Q - s\ :sup:`2` by the integer rule of the interface specification, section 4.18, in two products of about 17 by 17 bits per ring and lane, each split over two stages. The delay target applies to STA lines.
     - focus-law unit test (every STA delay bit for bit against the rule, the case above), ``make delay-accuracy`` (STA firings against the exact two-way delay over 24 random geometries per build inside the far-field condition and 6 past it), reference-model self-test (the case above)
   * - DR-45
     - Large build, mask 0xFF, a full-scale coherent tone. Each firing gives beam 131,008 and v = 524,032, the buffer reaches 4,192,256 after eight firings, and sat18((b + 2) >> 2) clips at 131,071. Every sample whose beam exceeds 16,384 in each firing clipped, so a full-scale STA line missed the accuracy target by some 60 dB.
     - major
     - A shadowed output shift h (0 to 3) beside the mask gives out = sat18((b + 2\ :sup:`h+1`) >> (h + 2)). With h = 0 the rule is that of every other line. The buffer holds 23 bits.
     - top-level test ``sta_saturation`` (h = 3 with no saturation, h = 0 with the flag), ``make accuracy`` (coherent STA lines towards full scale with every ring transmitting, at h = 3 in the large build and h = 2 in the small)
   * - DR-46
     - R = 2\ :sup:`24` - 1 and S = 2,400 for t = r at k = 4,000. The receive law gives n - k = -133, inside the window, and the two-way law gives n - k = -265, clamped at k - 221 with both weights at 32,768, from k near 1,900 to the end of the line. The plan claimed that the join depths keep every weighted tap inside the window, which holds only in the near field.
     - major
     - The specification states the far-field condition S\ :sub:`t` + S\ :sub:`r` <= 3,536 for every transmitting ring and every ring that joins before N. Outside it the clamp and flag act as for the receive law. The flag counts only where a\ :sub:`r` and a\ :sub:`t` are both non-zero.
     - top-level tests ``sta_far_field`` and ``sta_window_edge``, apodization unit test, ``make accuracy`` (STA geometries drawn inside the condition)
   * - DR-47
     - The header had five free bits, and the large build's transmit mask needs eight, so it could only go in the trailer. A dropped STA line has no trailer, so its drop record would say STA but not which rings fired, while a zoned drop record carries its zone mask.
     - minor
     - Header beat 1 bits 31:24, which repeat the position's sign on other lines, carry the transmit mask of an STA line, in line and drop records.
     - top-level test ``sta_stall_drop``, packer unit test, packer proof ``record_sta`` (``make formal``)

The top-level tests of the built STA line found one more fault of the plan,
listed below with the review's findings.

.. list-table:: Finding of the STA tests
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-48
     - Large build, rings with positive sag near 4,000 (in 1/16 sample) and R = 2\ :sup:`20`. Each leg of the two-way law changes by 8 (8 k - S) / sqrt(Q) per sample, so while 8 k < S both legs fall, and n drops by up to one sample per sample in the first few hundred samples. The delay memory's window only moves forward, so it read stale taps there, its window assertions fired, and the records differed from the model at samples 3 to 40 of lines whose weights were still zero.
     - major
     - Within a firing the index of each ring is held at its running maximum before the clamp of section 4.6, and a sample whose index this changes counts as clamped, so it sets the delay-range flag only where it is weighted. The specification gives the depth to which the index can be held, and firmware sets the join depths past it. The receive law never decreases, so other lines are unchanged.
     - top-level tests ``sta_random``, ``sta_far_field`` and ``sta_sparse_masks``, delay memory unit test

9. Findings of the review of compound lines
===========================================

The addition of per-line motion-compensated compounding was reviewed before
its design, independently of it and with the requirements, the plan and the
specification of the built block. Cases of ordinary operation, limits, mode
changes and budgets were worked through. The review confirmed the gap between
looks, the width of the shared state word, an even cell count in every legal
line, the record of at most 581 beats and the line time of about 5,600 cycles
for four looks. The findings are listed below.

.. list-table:: Review of compound lines
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-49
     - The plan gave c PRF / (4 f\ :sub:`0`) as the velocity limit and claimed a gain of M for a compensated target, but the rotation corrects the phase only. In the large build at f\ :sub:`0` = 30 MHz each look shifts the echo by 4.27 samples at the aliasing velocity, so with 16 looks at half that velocity look 15 lies 32 samples deeper than look 0, and with a pulse of 15 MHz bandwidth the peak of the sum falls 6.6 dB below M. The float model uses the same phase-only rule, so an accuracy test cannot see it.
     - major
     - The limit is the envelope walk over the line, (M - 1) 2 v T / (c 64 MHz), against the pulse. The specification gives the walk for a loss of 1 dB of the target's peak and of the output energy for each M from measured figures and keeps the aliasing velocity as a second bound.
     - ``make compound`` (gain against M for M = 2, 4, 8 and 16 over axial motion, rotation on and off, and the walks at which each M loses 1 dB of peak and of energy), top-level test ``compound_walk_limit`` (peak at the peak limit and at twice that walk)
   * - DR-50
     - M = 16 and h = 4 with a still cell at (-131,072, -131,072) in every look, Theta\ :sub:`1` = pi / 4 and theta = 0 after it. Looks 1 to 15 each rotate to a real part of -185,364, and the output (-131,072 - 15 x 185,364) / 16 = -181,973 saturates. The worst output at h = 4 is M sqrt(2) / 16 of full scale, so no shift of the plan kept 12 or more looks below full scale.
     - minor
     - h goes from 0 to 5, and the commit refuses h > 5. At h = 5 the worst output of 16 looks is 0.71 of full scale.
     - top-level test ``compound_full_scale`` (h = 0 with the flag, h = 5 without), the exact corner in the model self-test and the Doppler processor unit test, commit checks in the register file unit test
   * - DR-51
     - Re P reaches 1,024 x 2 x 2\ :sup:`34` = 2\ :sup:`45` when every pair of the window is (-131,072, -131,072) in both looks, and the 46-bit cell sums of the Doppler processor that the plan offered to share end at 2\ :sup:`45` - 1. With M = 2, a window of 1,024 cells and h = 1, Re P wrapped to -2\ :sup:`45`, theta\ :sub:`1` read pi, and the output was 0 instead of look 0.
     - minor
     - P is kept in 47 bits, and the specification bounds abs(P) by 2\ :sup:`45`.
     - top-level test ``compound_dr51``, Doppler processor unit test (estimates near 2\ :sup:`45` over 1,024 cells)

10. Findings of the review of B-mode lines
==========================================

The addition of B-mode detection was reviewed before its design,
independently of it and with the requirements, the plan and the specification
of the built block. Cases of ordinary operation, limits, mode changes and
budgets were worked through. The review confirmed that the power reaches
2\ :sup:`35` only at I = Q = -131,072, that lambda fits 16 bits and
lambda + G - F 18 bits signed, that the last cell of every line uses
g\ :sub:`32` and never indexes past it, that 32 table segments with one
interpolation step keep lambda within one unit of the rounded logarithm, that
a phase word loses nothing as two bytes, and that a B-mode record of at most
2,048 bytes takes about 432 of a line's 2,000 cycles at 60 % ready. The
findings are listed below.

.. list-table:: Review of B-mode lines
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-52
     - With a 16-bit slope, A = 65,535, g\ :sub:`j` = 0, g\ :sub:`j+1` = 1 and r = 64, the block's G = (64 + 64) >> 7 = 1 against the exact 0.5. With lambda 1.49 units from the real logarithm the byte was up to 2.5 LSB from the float mapping, so the one-LSB target failed for every A above 2\ :sup:`14` (displayed ranges under 3 dB).
     - major
     - A is 12 bits. A byte is then off by at most 0.5 + 1.61 A / 2\ :sup:`16`, 0.6 LSB at the largest A, and the smallest displayed range is 12 dB.
     - ``make bmode`` (byte error against the float mapping on the block's own pairs over random A, F and gain tables, at most one LSB), top-level test ``bmode_slope`` (A = 4,095 with gain steps of one unit across segments)
   * - DR-53
     - The plan's float model used 10 log10 p in place of lambda, 340 times too small. p = 2\ :sup:`16`, A = 818 and G = F = 0 gave 205 in the block and about 1 in the model, so the target failed on every pair.
     - minor
     - The float model uses the real 1024 log2 p.
     - ``make bmode``, hand-worked bytes in the model self-test
   * - DR-54
     - The plan let a line without the flag bypass the detector with a shorter latency. In the latency run with commits that toggle BMODE, the first record beat and line done, and so the earliest crossing that is accepted, moved by the difference, so timing depended on a register setting.
     - minor
     - Every record passes the detector's 16 stages, so the timing counts grew once and are the same for every line.
     - ``make latency`` (commits that toggle BMODE between lines, every count on its value, zero variation)
   * - DR-55
     - The plan gave an IQ line of 4,096 samples at D = 2 as 2,048 words (576 beats) and 1.2 Gbit/s at 32 kHz. It is 2,048 pairs, 4,096 words (1,152 beats) and 2.4 Gbit/s, so the B-mode record of 256 beats is 4.5 times smaller, not 2.25. The plan also said that pairs arrive at SPC / D per cycle at most, but a compound flush gives one per cycle at every D.
     - minor
     - Figures corrected. One lane per pair a cycle still suffices, two in the large build.
     - record sizes reported by ``make bmode`` and checked in the top-level test ``bmode_decim``
