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
     - ``make pnr`` lays out each of the eleven units alone, with the block's 6 ns port delays on every unit port, so the paths between units are timed only by full-size synthesis (``make synth``), not by a layout. The large FIR bank is laid out at one ring of eight. ``alb_top`` is not laid out whole, and the kit's DRC and LVS decks and the GDS merge are not run.
   * - One path from the register file through the sequencer and back stays combinational
     - The committed scan count on the commit port (a register of the register file) sets the sequencer's end-entry read address (``scan_rd_addr_o``) in the apply cycle, which addresses the scan-table RAM in the register file. The commit handshake itself is registered at both units. The unit layout of the sequencer gives this path +1.14 ns at the slow corner with 6 ns budgets at both ends (``make pnr``).
   * - Equivalence of the register file allows x in the reference
     - The reference of ``alb_regfile`` holds x from the ``unique case`` of the commit state machine, so its equivalence job lets an x take any value (``make equiv``). The other units are proved without that allowance.
   * - Packer record proof is bounded
     - The record-format properties of the line packer are proved to 14 cycles (large) and 18 cycles (small) with lines of at most 64 words, so drop records are covered by simulation only.
   * - Accuracy is measured inside the delay window
     - The legal geometry range of the interface specification (section 4.5) is wider than the delay window (section 4.6). Where a weighted tap leaves the window the index is clamped and the delay-range flag is set, which no delay-and-sum can match, so ``make accuracy`` draws only geometries whose weighted taps stay inside the window.
   * - Mutant proof 27 rests on an assumption checked by simulation
     - The k-induction proof of mutant row 27 assumes that the scan count changes only in a table-change cycle or in the end-entry reload after it. Nine top-level runs check that assumption with a bounded check, not a proof.
