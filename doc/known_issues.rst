==========================
Alaotra-BF Known Issues
==========================

1. Open issues
==============

The open issues are listed below, one line and a reason each. A test that
fails stays in the suite and is listed in ``dv/known_failures.txt`` as well.

.. list-table:: Open issues
   :header-rows: 1

   * - Issue
     - Reason and figure
   * - Small build misses the 32 kHz line rate with 4,096-sample lines
     - Acquiring 4,096 samples at 2 samples per clock takes 2,048 clocks, more than the 2,000 clocks of a 32 kHz line, and lines never overlap. A single-firing RF line of 4,096 samples is in flight for 2,241 + floor(``rx_origin`` / 2) cycles (interface specification, section 9), 2,241 cycles (28.6 kHz) at ``rx_origin`` 0. ``make line-rate`` draws ``rx_origin`` 162 for its zone and measures the line in flight for 2,322 cycles, so every second crossing at 32 kHz is refused and the best line rate is 27.6 kHz. A B-mode line of 4,096 samples at D = 2 is the same (2,256 cycles in flight, 8 of 16 crossings refused).
   * - The applied delay misses the delay target against the real geometry
     - ``RING[r].SAG`` holds a ring's sag to 1/16 sample, so the programmed sag of a real ring is off by up to 1/32 sample, which moves the delay by up to half a phase step. Over 24 random spherically curved arrays per build, ``make delay-accuracy`` finds 79.87 % (large build) and 82.57 % (small build) of receive delays, and 69.17 % and 73.24 % of STA delays, equal to the real geometry rounded to 1/16 sample, never more than one step off, against the requirements' 99.9 %. The block applies the law of the programmed values bit for bit. A float evaluation of that law on the same arrays meets the target with the sag held to 1/4,096 sample for receive lines and 1/8,192 sample for STA lines, which needs a finer ``SAG`` field and a wider focus-law datapath.
   * - The block is laid out unit by unit
     - ``make pnr`` lays out each of the fourteen units alone, with the block's 6 ns port delays on every unit port, so the setup of paths between units is timed only by full-size synthesis (``make synth``), not by a layout. The large FIR bank is laid out at one ring of eight, and the large focus-law engine, which the two-way law of STA lines took past what one run takes, at five rings of eight, the fewest that keep both of its root pipelines. ``alb_top`` is not laid out whole. Hold between units is covered only by the port budgets, an input minimum delay of 0.5 ns against an output minimum delay of -0.5 ns on every unit port, with the 0.30 ns clock uncertainty as the margin of a joined path. Skew between the clock trees of two units, which are built separately, is not timed. The kit's DRC and LVS decks are run on two units of the small build only (``make drc-lvs``), because one unit takes 9 to 17 minutes of DRC and 4 to 6 minutes of LVS beside other runs.
   * - One path from the register file through the sequencer and back stays combinational
     - The end-entry reads of the scan walk now take their address from the registered scan count, so no path runs from the commit port to the scan-table RAM. ``CTRL.SCAN_ENABLE`` (a register of the register file) still reaches the scan-table read enable and address (``scan_rd_en_o``, ``scan_rd_addr_o``) through the walk's arming in the same cycle. Registering it would delay the effect of a write to ``CTRL`` by a cycle or lengthen the refill, which the timing counts and access rules fix. The unit layout of the sequencer, with 6 ns budgets at both ends, has this path at +2.12 ns (large build) and +1.89 ns (small build) at the slow corner (``make pnr``).
   * - Packer record proof is bounded
     - The record-format properties of the line packer are proved to 14 cycles (large) and 18 cycles (small) with lines of at most 64 words, so drop records are covered by simulation only. The large build's depth does not reach the end of an STA line that fires all eight rings, so the record of such a line is checked by simulation only, while the small build's depth reaches a line of all five. Nor does it reach the end of a compound record, the shortest of which is complete in step 15 of either build, so the large build checks the end of compound records in simulation only.
   * - Accuracy is measured inside the delay window
     - The legal geometry range of the interface specification (section 4.5) is wider than the delay window (section 4.6). Where a weighted tap leaves the window the index is clamped and the delay-range flag is set, which no delay-and-sum can match, so ``make accuracy`` draws only geometries whose weighted taps stay inside the window.
   * - A coded pair line runs below 32 kHz
     - The line-rate target of the requirements is measured on a single-firing line and is met in the large build. A coded line takes 256 / SPC more words per firing and a pair fires twice, so ``make line-rate`` measures a Golay-16 pair line of 4,096 samples in flight for 2,430 cycles (26.3 kHz) in the large build and 4,749 cycles (13.5 kHz) in the small build, and a Barker-13 line for 2,385 cycles (26.8 kHz) in the small build. Crossings that come earlier are refused and counted.
   * - Pair sidelobes do not cancel on wide apertures at shallow depth
     - Compression after dynamic focus stretches the code on outer rings (section 4.15 of the interface specification). With a ring 250 samples off axis, ``make sidelobes`` measures the peak sidelobe of a Golay-16 pair of 16-sample chips at -13.6 dB at depth 1,000 and -28.3 dB at depth 3,000 in the large build, against -44.5 dB for the unstretched code. Firmware must narrow the aperture of a coded zone through the join depths.
   * - Mutant proof 27 rests on an assumption checked by simulation
     - The k-induction proof of mutant row 27 assumes that the scan count changes only in a table-change cycle or in the end-entry reload after it. The scan walk asserts the part of that assumption that holds while the scan is armed (``count_change_seen_a``) in every simulation that contains it, which checks the simulated cases only, and the part for a disarmed scan is not checked.
   * - A plain inverted line runs below 32 kHz
     - An inverted pair fires twice, so ``make line-rate`` measures a plain inverted 4,096-sample line in flight for 2,271 cycles (28.2 kHz) in the large build and 4,461 cycles (14.3 kHz) in the small build. The line-rate target of the requirements is measured on a single-firing line. Crossings that come earlier are refused and counted.
   * - The partial products of the blender's split crossfade carry no mutant row
     - The crossfade product of the zone blender was split into two partial products to meet 64 MHz in the large build. The draw on those lines found no line that an operator of the fixed list fits, so the two partial products are covered by the blender's unit test and the top-level tests, not by a planted fault. Their sum carries row 78 (killed).
   * - Two bit-true tests keep the simplified echo model
     - The figure targets (``make harmonic``, ``make sidelobes``, ``make doppler``) use the two-way echo, in which every receive ring hears every ring's transmit along its own paths and the harmonic comes from the transmit field at the scatterer. The top-level tests ``coded_point_targets`` and ``invert_harmonic`` fire unfocused random transmit delays and check peak positions that rest on the older model, in which each ring hears only its own transmit, so they keep it. Their records are still checked bit for bit against the reference model.
   * - Mutant survivors beyond the two waivers
     - Of the 14 rows drawn on the lines of the Doppler revision, rows 62 and 64 survive and are proved equivalent (``make mutant-proofs``). Row 62 moves the decimator's member label one stage earlier, which no valid pair can see while members come at least 100 idle cycles apart, and row 64 widens an operand of a square that only the checker of abs(R1) <= R0 reads outside synthesis. The two waivers that the requirements allow are used by rows 11 and 27, so the two rows are listed as known survivors (``dv/mutants/known.txt``) and do not fail ``make mutants``. Row 83 of release 1.5 survives as well. It ties low the compound line-end flag of ``alb_doppler``, which only cover points read, and synthesis leaves them out, so it is proved equivalent and listed as a known survivor too. Row 101 of release 1.6 turns the bound ``entries_q >= 2`` of one end-entry address of the scan walk into ``entries_q > 2``, and at a count of 2 both forms address entry 0, so it is proved equivalent (``make mutant-proofs``) and listed as a known survivor.
   * - The Doppler velocity estimate reads low over a wide aperture
     - Both legs of an off-axis ring see only the share cos theta of the axial motion, so ``make doppler`` measures the estimate about 6 % low (mean cosine 0.934 in the large build and 0.939 in the small) with rings up to 250 samples off axis. The specification states the correction, and the host applies it.
   * - A two-tap wall filter needs a slow sweep
     - ``make doppler`` measures 20 dB of clutter rejection with a two-tap filter only while the probe moves less than W / 22 (large build) or W / 27 (small build) between members, and -17.5 dB at W / 17. Three and four taps reach 20 dB at W / 7 and W / 5. Firmware slows the sweep during Doppler frames.
   * - Harmonic accuracy is measured below full scale
     - The harmonic-band bank gains up to 2.3 at low frequencies, so inputs above about 877 LSB can saturate the FIR bank of an inverted zone. The inverted lines of ``make accuracy`` therefore peak at -19 to -26 dBFS, where the -66 dBFS target is met with a wide margin.
   * - Three of the nineteen lines changed for pulse inversion carry a mutant
     - The fixed operator list of the mutant script fits none of the other changed lines (the invert latch, the invert flag, the second-shot set, the commit term, the register bit and the trailer mask), and a fourth row left the table when the sequencer line it faulted was rewritten for STA lines. They are covered by the unit tests and the scan and packer proofs, not by a planted fault.
   * - An STA line runs far below 32 kHz
     - An STA line fires once per ring of its transmit mask and is one line in flight, so ``make line-rate`` measures a 4,096-sample line of every ring in flight for 9,021 cycles (7.09 kHz) in the large build and 11,121 cycles (5.75 kHz) in the small build. The line-rate target of the requirements is measured on a single-firing line. Crossings that come earlier are refused and counted.
   * - The two-way delay of an STA line is held near the probe
     - Where the depth is shallower than the sags of the transmitting and receiving rings the two-way delay falls with depth, and the delay memory holds each ring's index at its running maximum (interface specification, section 4.18). The held samples are focused late, and they count as clamped and set the delay-range flag where both weights are non-zero. Firmware sets the join depths of rings of positive sag past the held depths.
   * - STA accuracy is measured where no index is held
     - ``make accuracy`` draws STA geometries whose weighted taps stay inside the delay window and are never held at the running maximum, because no delay-and-sum can match a held or clamped sample. Held samples are checked bit for bit against the reference model by the top-level STA tests, not against the float model.
   * - An STA line needs a slow sweep
     - The probe moves between the firings of an STA line. With every ring transmitting ``make sta`` measures a peak loss of 1 dB when the shift over the line reaches W / 1.83 (large build) or W / 1.94 (small build) of the line's -6 dB width W, and about 3 dB at W. The specification gives the resulting sweep-speed limit, and firmware slows the sweep during STA frames.
   * - The commit and scan proofs leave parts to simulation
     - The commit proof covers the zone mask and the B-mode set only, and the other shadow registers and tables rest on the register file's unit test. No commit is applied within a bounded cover, so the apply path rests on the unbounded proof and the register file's unit test. The scan proof bounds every step of a line from the firing done before it, the next shot, ring or zone within ``LINE_DEAD_TIME`` + 1 cycles and the next member or look within max(T - 1, ``LINE_DEAD_TIME`` + 1). Firing done and line done are inputs of the sequencer, so the time from the start of a firing to its firing done and from the last firing to line done is checked by the top-level tests in simulation only, apart from the last 4 cycles to line done, which the packer proof covers.
   * - Gate-level runs are untimed and use the synthesized netlists
     - ``make gls`` and ``make gls-reset`` simulate the netlists of ``make synth`` without timing. The routed units of ``make pnr`` are proved equal to their RTL but not simulated, and the full width of the large build's transmit ring multiplexer is timed only by full-size synthesis.
   * - Simulation keeps the Doppler PRI near a member's duration
     - The specification allows a PRI up to 2\ :sup:`20` - 1 cycles. ``doppler_random`` draws it no more than 400 cycles above a member's duration, because one 16-member line at the largest PRI would take about half an hour in the simulator. Longer PRIs are covered only by the sequencer's proof.
   * - A compound line runs far below 32 kHz
     - A compound line fires M looks at the Doppler interval and is one line in flight until its flush has ended, so ``make line-rate`` measures a 4,096-sample line of four looks at the shortest never-late interval in flight for 5,625 cycles (11.38 kHz) in the large build and 10,008 cycles (6.39 kHz) in the small build, and one of sixteen looks for 19,131 cycles (3.35 kHz) and 36,654 cycles (1.75 kHz). The line-rate target of the requirements is measured on a single-firing line. Crossings that come earlier are refused and counted.
   * - A compound line needs slow axial motion and a slow sweep
     - The rotation corrects the phase of each look but not its envelope. ``make compound`` measures a loss of 1 dB of the target's peak against M times look 0 when the envelope walks by 0.56, 0.62 and 0.65 periods of f\ :sub:`0` over a line of 4, 8 and 16 looks, that is at 0.37, 0.17 and 0.086 of the aliasing velocity, and of the output energy at 0.91, 1.04 and 1.10 periods. It measures a loss of 1 dB with lateral probe motion at a shift over the line of W / 1.85 (4 looks) and W / 1.53 (16 looks) of the receive beam width in the large build. The specification gives the axial limits on both measures and the lateral limit, and firmware keeps the sweep and the look count within the axial limit on the peak and the lateral limit.
   * - The phase words read low over a wide aperture
     - Off-axis rings see only the share cos theta of an axial motion, so ``make compound`` measures the phase words at 0.927 (large build) and 0.930 (small build) of the phase turn of a target seen from the axis. The rotation applies the phase that the beam itself shows, so the sum is not affected, but a host that reads the phase words as an axial displacement must apply the aperture's mean cosine, as for Doppler lines.
   * - The full-scale corners of compound lines are reached only below the top level
     - The IQ filter passes about half the amplitude of a tone, so no echo reaches pairs of -2\ :sup:`17` at the Doppler processor. The top-level test ``compound_full_scale`` reaches pairs of about 0.48 of full scale (large build) and 0.3 (small build), and ``compound_dr51`` an estimate of about 2\ :sup:`43.7` and 2\ :sup:`42.3` against the bound of 2\ :sup:`45`. The exact corners of the design review (every pair at -2\ :sup:`17` over 1,024 cells, and sixteen full-scale looks at a phase of pi / 4 with h = 5) are checked in the Doppler processor unit test and the model self-test.
   * - The compound CORDIC has the thinnest margin of full-size synthesis
     - ``make synth`` of the large build measures +0.28 ns on the shift and add of the compound CORDIC, whose step count fans out to the shifters through a chain of buffers. Its RTL did not change in release 1.6, and release 1.5 measured the build's worst path at +0.98 ns elsewhere, so the margin moved with the synthesis of the larger netlist. The path meets 64 MHz, and giving each shifter a registered copy of the step count would widen the margin.
   * - B-mode bytes near the floor of weak tones differ from the float delay-and-sum chain
     - The one-LSB target holds against the float mapping of the block's own pairs (0.57 LSB at most, ``make bmode``). Against the float delay-and-sum chain the byte error of a 20 LSB tone reaches 4.3 LSB (large build) and 3.3 LSB (small build) just above the floor, where the rounding of the 18-bit chain before the detector is a large part of a small pair. Tones of 200 LSB and more stay within 0.63 LSB. The figure is reported and has no target.
   * - The largest B-mode powers are reached only below the top level
     - No echo gives I = Q = -131,072 at the detector, so ``bmode_data_full_scale`` reaches p = 2\ :sup:`34` at most, and v reaches 67,583 against the specification's bound of 68,607. Exponents 33 and 34 are reached only by full-scale levels, and below e = 16 the exact segment boundaries that are not a sum of two squares are left out. p = 2\ :sup:`35`, every exponent and every segment are checked in the detector's unit test and the model self-test.
   * - The CI run takes longer than half an hour
     - The requirements aim the CI run at half an hour. On this revision it took 2,533 s on an idle 8-core machine, and its longest lane was ``make test`` (2,347 s) followed by ``make coverage``. In ``make test`` Verilator builds the top-level testbench of both builds with coverage in about 23 minutes, because every task is copied into each place that calls it, and the testbench grew with the probe tests of B-mode lines.
   * - Resets shorter than two clock edges are not simulated at the top level
     - The bus master and the monitors of the testbench see a reset at the falling edge of the clock, so a reset held over a single rising edge and asserted after a falling edge would leave the bus master driving beside the first access. The top-level reset tests therefore hold ``rst_ni`` low for 2 to 10 edges. The specification gives no minimum reset width.
   * - The kit's LVS does not match the delay memory
     - ``make drc-lvs`` matches the transmit generator of the small build but not its delay memory. Three subcells of the kit's two-port SRAM macro (``RSC_IHPSG13_CDLYX1_DUMMY``, ``RSC_IHPSG13_DFPQD_MSAFFX2P``, ``RSC_IHPSG13_WLDRVX8``) fail against the kit's own CDL of the macro, also when the macro's GDS is checked alone, so the cells around the macros are not compared either. The deck's flat mode did not finish the macro alone within 30 minutes.
   * - The kit's DRC is waived for chip density and one rule inside the SRAM macro
     - The global density rules of Metal2 to TopMetal2 and the 800 um window coverage rules hold for a whole chip, whose fill is placed after integration, so ``syn/pnr/drc.waive`` waives them on a unit. Six M2.c1 markers lie inside the row decoder of the kit's two-port SRAM macro, which the flow places unchanged, and the waiver names that cell only.
