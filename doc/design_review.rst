=========================
Alaotra-BF Design Review
=========================

1. Method
=========

The architecture was reviewed before design work by readers who had no part in
it and who had only the requirements and the plan. They worked concrete cases
through it step by step, recomputed its budgets, and reported only faults they
could show with a failing case. The plan was then fixed. A second reading of the
plan against the requirements found the cases of section 3. Each fault, its
severity, the fix and the test or run that covers it are listed below.

2. Findings of the first review
===============================

The findings of the first review are listed below.

.. table:: First review

   ===== ====================================================================== ========= ======================================================================== ===========================================
   ID    Failing case                                                           Severity  Fix                                                                      Covered by
   ===== ====================================================================== ========= ======================================================================== ===========================================
   DR-1  Without a receive origin per zone, zone 0 with centre transmit delay   critical  Each zone has ``rx_origin``, and acquisition index 0 is ``rx_origin``    top-level test ``dr1_zone_origin``
         219 and zone 1 with 91 placed one reflector at depths d + 219 and                samples after T0.
         d + 91, and the crossfade blended two images.
   DR-2  With zones {0, 1}, S1 = 1200 and blend 64, zone 0 writes the buffer    critical  A firing uses the buffer term only below the previous firing's end,     blender unit test, top-level test
         up to 1263 only, yet the last zone added the buffer over the whole               which its descriptor carries.                                            ``dr2_stale_buffer``
         line, so stale data of an earlier line reached the output.
   DR-3  Reverse lines fired one encoder edge away from forward lines of the    major     Entry p is crossed at the edge between counts p - 1 and p in both       sequencer unit test, top-level test
         same entry.                                                                      directions.                                                              ``latency_constant``
   DR-4  The centre ring (rho_sq = 0, sag = 0, joined at 0) read taps at        major     Acquisition starts with a pre-roll at index -8.                          top-level test ``dr4_centre_ring``
         indices -3 to -1, so every line raised the delay-range flag.
   DR-5  S1 = 1200, blend1 = 64, S2 = 1232 passed the commit, and the weights   minor     A commit with S\ :sub:`next` < S + B is refused.                         register-file unit test
         summed to 1.0625 at sample 1248.
   DR-6  A commit with scanning disabled in mid-line took effect at once and    critical  Every commit waits until no line is in flight, and disabling scanning   register-file unit test, top-level test
         ran the second zone under a new configuration.                                   stops new crossings only.                                                ``dr6_disable_commit``
   DR-7  A second commit during the background refill of the scan table        critical  A commit armed during the refill waits for it, a busy bit shows it,     register-file unit test
         swapped the halves again and left a mixed table.                                 and the halves swap only if the scan shadow was written.
   DR-8  An empty zone mask passed the commit, so a fired line had no firing,   major     An empty mask is refused at commit, and the reset value fires zone 0.   register-file unit test, scoreboard
         no record and held the record credit.
   DR-9  A commit at a reversal inside the table, or an enable in mid-sweep,    major     The sequencer steps its entry index by one per crossing and arms on     sequencer unit test
         needed a search of the scan table to find the next entry.                        the table end in the direction of travel.
   DR-10 Changing the encoder glitch filter from 2 to 8 clocks during a scan    major     The filter's delay is padded to that of its longest setting.            sequencer unit test
         made every later line transmit 6 clocks late.
   DR-11 A full-rate line writes 1.125 beats per clock into a FIFO of one       critical  The FIFO word holds two beats (1,024 x 128 bits).                       packer unit test, top-level test
         beat per word, so 128 beats of every 4,096-sample line were lost.                                                                                         ``dr11_full_line``
   DR-12 The recurrence kept a stale step from the previous firing at k = 0,    critical  Each anchor delivers s, the residual and the first step, and the        focus-law unit test
         so an outer ring's lane saturated for up to 256 samples.                         recurrence reloads all three.
   DR-13 The small build acquires a 4,096-sample line in 2,048 clocks, more     critical  None possible. The target stands, is tested and the shortfall is      top-level test ``line_rate``, known issue
         than the 2,000 clocks of a 32 kHz line.                                          listed with its measured figure.
   DR-14 sag has the resolution of one phase step, so against the physical      major     The law is defined on the programmed values and is exact there, and     focus-law unit test, ``accuracy`` run
         geometry 22% of samples landed on another phase, enough alone to                 every model uses the same values.
         break the -66 dBFS target.
   ===== ====================================================================== ========= ======================================================================== ===========================================

3. Findings of the second review
================================

The cases of the second reading are listed below. Each was settled in the
specification before the affected unit was written.

.. table:: Second review

   ===== ====================================================================== ========= ======================================================================== ===========================================
   ID    Failing case                                                           Severity  Fix                                                                      Covered by
   ===== ====================================================================== ========= ======================================================================== ===========================================
   DR-15 Shadow writes made after a commit was armed in mid-frame reached the   critical  Every shadow is frozen from arming until the commit is applied or      register-file unit test
         shadow, so the swap activated a half-written set that the check had              refused. Writes in that time get PSLVERR, and the check runs on the
         not seen.                                                                        frozen set.
   DR-16 One count of encoder dither during a sweep was a reversal, so it       critical  A reversal needs a programmable distance (``ENC_REVERSE``), and each    sequencer unit test, top-level test
         ended the frame and let an armed commit split the image.                         entry fires at most once per sweep.                                      ``dither_commit``
   DR-17 The step that ends a frame by reversal is also the reverse crossing    major     The commit is applied first and the crossing belongs to the new set.    sequencer unit test, top-level test
         of an entry, and the order of swap and firing was open.                          Derived values are computed from the frozen set before it is ready.      ``reversal_commit``
   DR-18 One square-root pipeline is fully loaded by the anchors of the large   major     The recurrence is single-cycle, and the square-root throughput is       focus-law unit test
         build (64 roots in 64 clocks), and interleaving the recurrence would             sized with margin for the anchors of both builds.
         double the load.
   DR-19 IQ pairs had no defined depth, so the filter delay shifted the image   major     Pair m is centred on depth m D with odd-length symmetric filters,       not built yet (IQ path)
         with the decimation factor and the first pairs held the previous                 zeros outside the line, and no history across lines.
         line's tail.
   ===== ====================================================================== ========= ======================================================================== ===========================================
