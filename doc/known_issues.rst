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
     - Acquiring 4,096 samples at 2 samples per clock takes 2,048 clocks, more than the 2,000 clocks of a 32 kHz line, and lines never overlap. ``make line-rate`` measures a line in flight for 2,322 cycles, so every second crossing at 32 kHz is refused and the best line rate is 27.5 kHz.
   * - Large build misses 64 MHz by 0.08 ns in synthesis
     - Synthesis aimed at 12 ns and reported at 15.625 ns (``make synth``) leaves a worst setup slack of -0.08 ns (total -0.26 ns) on the APB path from ``paddr_i`` through the read decode to the read-data register, with the 6 ns input delay of the constraints. The small build meets with +0.09 ns. No layout has confirmed either figure.
   * - Release sign-off steps not run
     - Place and route at the slow and fast corners, equivalence of the routed netlists, the gate-level top-level test and the start from unknown state in the simulator are not built yet.
   * - Packer record proof is bounded
     - The record-format properties of the line packer are proved to 14 cycles (large) and 18 cycles (small) with lines of at most 64 words, so drop records are covered by simulation only.
   * - Commit request path is combinational across two units
     - ``commit_apply`` goes from the register file through the scan sequencer's same-cycle firing decision and back. Full-size synthesis (``make synth``) reports no failing path through it, but no layout has confirmed that.
   * - Mutant row 27 is waived without a finished proof
     - The mutant of the scan table walk survives every test. It is argued equivalent because the slot it changes only stands for entries past the table end, but its sequential equivalence proof did not finish, so the waiver rests on that argument.
   * - The test plan has no cover points yet
     - The coverage target counts cover properties and testbench counters, but the RTL holds no ``ALB_COVER`` properties and the testbenches no covergroups, so only line and branch figures are measured.
