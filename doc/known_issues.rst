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
     - Acquiring 4,096 samples at 2 samples per clock takes 2,048 clocks, more than the 2,000 clocks of a 32 kHz line, and lines never overlap. ``make line-rate`` measures a line in flight for 2,307 cycles, so every second crossing at 32 kHz is refused and the best line rate is 27.7 kHz.
   * - The block is laid out unit by unit
     - ``make pnr`` lays out each of the twelve units alone, with the block's 6 ns port delays on every unit port, so the paths between units are timed only by full-size synthesis (``make synth``), not by a layout. The large FIR bank is laid out at one ring of eight. ``alb_top`` is not laid out whole, and the kit's DRC and LVS decks and the GDS merge are not run.
   * - One path from the register file through the sequencer and back stays combinational
     - The committed scan count on the commit port (a register of the register file) sets the sequencer's end-entry read address (``scan_rd_addr_o``) in the apply cycle, which addresses the scan-table RAM in the register file. The commit handshake itself is registered at both units. The unit layout of the sequencer, with 6 ns budgets at both ends, has no path under +1.17 ns at the slow corner (``make pnr``).
   * - Equivalence of the register file allows x in the reference
     - The reference of ``alb_regfile`` holds x from the ``unique case`` of the commit state machine, so its equivalence job lets an x take any value (``make equiv``). The other units are proved without that allowance.
   * - Packer record proof is bounded
     - The record-format properties of the line packer are proved to 14 cycles (large) and 18 cycles (small) with lines of at most 64 words, so drop records are covered by simulation only.
   * - Accuracy is measured inside the delay window
     - The legal geometry range of the interface specification (section 4.5) is wider than the delay window (section 4.6). Where a weighted tap leaves the window the index is clamped and the delay-range flag is set, which no delay-and-sum can match, so ``make accuracy`` draws only geometries whose weighted taps stay inside the window.
   * - A coded pair line runs below 32 kHz
     - The line-rate target of the requirements is measured on a single-firing line and is met in the large build. A coded line takes 256 / SPC more words per firing and a pair fires twice, so ``make line-rate`` measures a Golay-16 pair line of 4,096 samples in flight for 2,415 cycles (26.5 kHz) in the large build and 4,734 cycles (13.5 kHz) in the small build, and a Barker-13 line for 2,370 cycles (27.0 kHz) in the small build. Crossings that come earlier are refused and counted.
   * - Pair sidelobes do not cancel on wide apertures at shallow depth
     - Compression after dynamic focus stretches the code on outer rings (section 4.15 of the interface specification). With a ring 250 samples off axis, ``make sidelobes`` measures the peak sidelobe of a Golay-16 pair of 16-sample chips at -13.6 dB at depth 1,000 and -28.2 dB at depth 3,000 in the large build, against -44.5 dB for the unstretched code. Firmware must narrow the aperture of a coded zone through the join depths.
   * - The sidelobe figures rest on a pulse echo model
     - The front-end model echoes every chip as its fixed short pulse, not as the chip waveform of the pattern, and the chip filter of ``make sidelobes`` is matched to that pulse. No top-level test checks where the compression peak of a coded echo falls in the records; the records of coded lines are checked bit for bit against the reference model.
   * - Coded accuracy is measured below full scale
     - ``make accuracy`` picks the output shift of each coded line from a worst-case bound, so its compressed lines lie between -16 and -41 dBFS RMS. The -66 dBFS target is met with a wide margin there, but not measured near full scale.
   * - Saturation in the look-ahead words is checked only on random data
     - The top-level tests aim the delay-range flag at the extra beam words of a coded firing, but a FIR or sum saturation there is reached only by random data.
   * - The reference model does not limit a blanking length above 64
     - The interface specification limits the pattern length of the blanking window to 64. The top-level reference model uses the stored length, and no test writes a length above 64, so the difference is not exercised.
   * - Mutant proof 27 rests on an assumption checked by simulation
     - The k-induction proof of mutant row 27 assumes that the scan count changes only in a table-change cycle or in the end-entry reload after it. Nine top-level runs check that assumption with a bounded check, not a proof.
