==========================================
Alaotra-BF Layout and Equivalence Sign-off
==========================================

1. Design
=========

Full-size synthesis of ``alb_top`` gives about 990,000 cells in the large
build and 450,000 in the small build (``make synth``), far past the 40,000
cells above which the block is laid out at reduced sizes or unit by unit. It
is therefore laid out unit by unit. Each of the twelve unit instances of
``alb_top`` is synthesized on its own with the parameters that ``alb_top``
gives it for the build, placed and routed by the router under the stock
OpenROAD-flow-scripts on IHP SG13G2, and its routed netlist is proved equal to
the unit's RTL by the equivalence checker. Units of up to about 160,000
cells, which one run takes in minutes, are laid out whole, and the FIR bank of
the large build, which is larger, is laid out at one ring. ``make pnr`` runs
synthesis and layout of every unit and checks the reports, and ``make equiv``
runs the equivalence checks. The tools behind each step are named in
Alaotra-BF Tool Bindings, section 1.

Every unit is laid out from one flow configuration, ``syn/pnr/config.mk``,
with the unit and its ring and sample counts given as make variables, and
from the block constraints in ``syn/alb.sdc``. The flow's own synthesis step
is replaced by the unit's netlist from the project's synthesis.

2. Settings
===========

The constraints and flow settings of every run are listed below.

.. table:: Layout settings

   =============================== ===========================================
   Setting                         Value
   =============================== ===========================================
   Clock ``clk_i``                 15.625 ns (64 MHz)
   Clock uncertainty               0.30 ns
   Input delay, data and reset     6.0 ns maximum, 1.0 ns minimum
   Output delay                    6.0 ns maximum, -0.5 ns minimum
   Encoder inputs                  false path, synchronized in ``alb_sync``
   Synthesis target                12 ns, reported and laid out at 15.625 ns
   Corners                         slow (1.08 V, 125 C), fast (1.32 V, -40 C)
   Hold repair margin              0.2 ns
   Core                            square, 100 um or more, 20 um inside the die
   Placement density               0.60
   SRAM macros                     kit macros, power grid of Metal5 stripes
   =============================== ===========================================

The kit characterizes the SRAM macros at -55 C for its fast corner, so the
fast corner of a unit with macros times them at -55 C and its cells at -40 C.

The reset port is a false path in synthesis, where its net has no buffer
tree, and it is timed in the layout as recovery and removal checks, so the
sign-off covers it. The SRAM supply pins ``VDD!``, ``VDDARRAY!`` and
``VSS!`` are Metal4 columns, which the macro grid joins by Metal5 stripes to
the TopMetal1 stripes of the cell grid. The core grows with the unit's cell
area, its SRAM macros and its pin count, and the macros are placed by the
flow's macro placer.

Hold is repaired once more after the clock tree without the flow's cap of
one buffer for every five cells, because the delay memory's window shift
registers need more hold buffers than that.

3. Runs
=======

The runs are listed below with the size at which each unit was laid out. A
unit laid out whole has the ring and sample counts (SPC) that ``alb_top``
gives it in that build.

.. table:: Runs

   ================ ====== ============== ================================================
   Unit             Build  Rings x SPC    Size and reason
   ================ ====== ============== ================================================
   alb_regfile      large  8 x 4          whole
   alb_scan_seq     large  8 x 4          whole
   alb_tx_gen       large  8 x 4          whole
   alb_adc_ingest   large  8 x 4          whole
   alb_focus_law    large  8 x 4          whole
   alb_delay_mem    large  8 x 4          whole
   alb_fir_bank     large  1 x 4          1 ring, 360,004 cells at 8 rings
   alb_apod_sum     large  8 x 4          whole
   alb_pulse_comp   large  8 x 4          whole
   alb_zone_blend   large  8 x 4          whole
   alb_iq_demod     large  8 x 4          whole
   alb_line_packer  large  8 x 4          whole
   alb_regfile      small  5 x 2          whole
   alb_scan_seq     small  5 x 2          whole
   alb_tx_gen       small  5 x 2          whole
   alb_adc_ingest   small  5 x 2          whole
   alb_focus_law    small  5 x 2          whole
   alb_delay_mem    small  5 x 2          whole
   alb_fir_bank     small  5 x 2          whole
   alb_apod_sum     small  5 x 2          whole
   alb_pulse_comp   small  5 x 2          whole
   alb_zone_blend   small  5 x 2          whole
   alb_iq_demod     small  5 x 2          whole
   alb_line_packer  small  5 x 2          whole
   ================ ====== ============== ================================================

The FIR bank holds one lane of eight taps for each ring and sample, so one
ring keeps every structure of the unit, the mid-word advance of the integer
delay among them. The register file, the focus law, the summation, the pulse
compressor, the IQ demodulator and the small FIR bank are past 40,000 cells,
but one run takes each of them whole.

4. Layout Results
=================

The results of every run are listed below. Cells and area are measured by
``make pnr``: the cells are those of the unit's synthesis, and the area is
that of the placed cells and SRAM macros after layout. The slacks are the
worst setup and hold slacks at each corner after detailed routing and
extraction, the DRC count is that of the router's last iteration, and an
unrouted net is a signal net with two or more pins and no wire. The
equivalence column is the result of ``make equiv`` with the exit code of the
equivalence checker in parentheses.

.. table:: Layout and equivalence results

   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ==============
   Unit             Build  Cells    Area   Setup   Setup   Hold    Hold    DRC  Open Equivalence
                                    mm2    slow ns fast ns slow ns fast ns
   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ==============
   alb_regfile      large  98,548   2.76   +2.72   +6.76   +0.23   +0.15   0    0    equal (0)
   alb_scan_seq     large  4,119    0.10   +0.95   +2.32   +0.51   +0.19   0    0    equal (0)
   alb_tx_gen       large  18,639   0.32   +6.55   +8.18   +0.29   +0.16   0    0    equal (0)
   alb_adc_ingest   large  25,102   0.67   +5.77   +7.85   +0.37   +0.17   0    0    equal (0)
   alb_focus_law    large  159,875  2.22   +6.54   +8.09   +0.52   +0.15   0    0    equal (0)
   alb_delay_mem    large  11,006   1.84   +6.37   +8.03   +0.21   +0.08   0    0    equal (0)
   alb_fir_bank     large  49,763   0.70   +5.91   +7.96   +0.41   +0.16   0    0    equal (0)
   alb_apod_sum     large  60,070   0.83   +4.86   +7.50   +0.34   +0.15   0    0    equal (0)
   alb_pulse_comp   large  141,216  2.26   +2.05   +2.76   +0.41   +0.11   0    0    equal (0)
   alb_zone_blend   large  11,588   1.00   +6.27   +8.05   +0.37   +0.11   0    0    equal (0)
   alb_iq_demod     large  66,442   1.03   +5.82   +7.84   +0.39   +0.14   0    0    equal (0)
   alb_line_packer  large  3,387    1.64   +6.29   +8.05   +0.36   +0.11   0    0    equal (0)
   alb_regfile      small  95,592   2.67   +2.70   +6.76   +0.14   +0.14   0    0    equal (0)
   alb_scan_seq     small  4,091    0.10   +1.17   +2.41   +0.38   +0.18   0    0    equal (0)
   alb_tx_gen       small  8,311    0.18   +6.81   +8.23   +0.25   +0.18   0    0    equal (0)
   alb_adc_ingest   small  9,350    0.31   +5.40   +7.69   +0.34   +0.19   0    0    equal (0)
   alb_focus_law    small  52,638   0.76   +6.86   +8.25   +0.36   +0.13   0    0    equal (0)
   alb_delay_mem    small  4,926    0.68   +6.75   +8.20   +0.22   +0.09   0    0    equal (0)
   alb_fir_bank     small  113,815  1.56   +4.49   +7.37   +0.43   +0.10   0    0    equal (0)
   alb_apod_sum     small  19,031   0.28   +4.86   +7.49   +0.34   +0.18   0    0    equal (0)
   alb_pulse_comp   small  74,298   1.41   +2.16   +2.82   +0.40   +0.15   0    0    equal (0)
   alb_zone_blend   small  6,181    1.05   +5.94   +7.89   +0.34   +0.16   0    0    equal (0)
   alb_iq_demod     small  57,775   0.91   +5.91   +7.91   +0.38   +0.15   0    0    equal (0)
   alb_line_packer  small  2,926    1.64   +6.28   +8.03   +0.35   +0.12   0    0    equal (0)
   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ==============

Every run ends with every net routed and no DRC violation of the router.
Setup slack is large at both corners because the unit ports carry the
block's external delays of 6 ns, which leave most of the period inside the
unit, and the synthesis target of 12 ns.

Pulse inversion added a bit to the firing descriptor, the code set and the
line metadata, and changed the logic of the register file, the scan
sequencer, the transmit generator, the pulse compressor, the zone blender and
the line packer. These six units, and the ADC ingest, the focus law and the
FIR bank, whose ports take the firing descriptor or the code set, were laid
out and proved again for this revision in both builds. The delay memory and
the summation take none of the three types, and their RTL has not changed
since release 1.1, so their results are kept from that release. The results
of the IQ demodulator are kept from release 1.0 for the same reason. With one
or two threads on a shared machine, synthesis and layout of one unit took
from 1.2 to 17 minutes, and its equivalence check from 3 s to 7.5 minutes.

5. Equivalence Results
======================

The equivalence checker compares the routed netlist of each unit with a
reference written from the same copy of the RTL that synthesis read, with
the SRAM macros compared at their pins. Registers are free, not paired one to
one, and the mode is ``replace``, in which every power-up of the netlist must
act as one of the RTL. A run passes only on exit code 0.

The reference of the register file holds x, because the ``unique case`` of the
commit state machine leaves the next scan index and cause open for states that
never occur. Its job therefore sets ``golden_x: dont_care``, under which an x
may take any value, and both builds pass with it. The reference of the
transmit generator holds x in the large build too. There the chip code of the
third sample of a word is read from the three chips that the sample can reach,
by an index of two bits whose fourth value never occurs, and that value is
written as x. Its job sets ``dont_care`` as well, and the same routed netlist
was also proved with ``golden_x: free`` in a job of its own, with exit code 0,
so the x hides no difference. The transmit generator of the small build and
the other ten units are proved with ``golden_x: free``.

The IQ demodulator was first proved with ``dont_care`` too, because its
decimator divided by the run-time factor, and a divide by zero reads as x. The
slot and flush counts are now taken from a case on the factor, and the unit
was laid out and proved again in both builds with ``free``.

6. Failing Paths
================

No run fails a layout check. The smallest setup slack, +0.95 ns at the slow
corner in the large scan sequencer and +1.17 ns in the small one, is on the
combinational paths from ``scan_cfg_i`` and ``commit_scan_cfg_i`` to
``scan_rd_addr_o``, which carry the 6 ns input and output delays at both
ends. The smallest hold slack, +0.08 ns at the fast corner, is in the large
delay memory, from ``out_offset_q[49]`` to the port ``win_offset_o[49]``. Of
the runs of this revision, the small FIR bank has the smallest, +0.10 ns
from ``g_ring[2].g_lane[1].u_lane.coef_q[39]`` to ``low_q[2][19]`` of the
same lane.

The pulse compressor has +2.05 ns (large) and +2.16 ns (small) at the slow
corner, on the uncoded bypass from ``beam_range_i`` and ``beam_data_i`` to
``comp_range_o`` and ``comp_data_o``. The bypass has no register, so this
path too carries both port delays.

Full-size synthesis times ``alb_top`` at 64 MHz before any buffering or
sizing, with ideal clocks. The figures of ``make synth`` are listed below.

.. table:: Full-size synthesis

   ====== ======== ====== ======== ============================================================
   Build  Cells    Area   Setup    Worst path
                   mm2    ns
   ====== ======== ====== ======== ============================================================
   large  988,229  17.23  +0.02    ``u_iq_demod.u_mixer.sin_q[16]`` to ``q_product_q[67]``
   small  454,246  9.83   +0.94    ``u_iq_demod.u_decim.u_i_fir.pre_q[79]`` to ``product_q[170]``
   ====== ======== ====== ======== ============================================================

Both builds meet with no negative setup slack, the large build by only
0.02 ns, on the Q product of the IQ mixer. The RTL of the IQ demodulator did
not change, and the crossfade product of the zone blender, the tightest path
of release 1.1 at +0.38 ns, now has +0.78 ns. Synthesis spends spare time on
area, so the worst path of the full-size netlist moves by some tenths of a
nanosecond when any part of the block changes. Laid out as a unit, the IQ
demodulator meets with +5.82 ns at the slow corner. The RTL changed after the
first full-size run only in assertions and cover points, and a second run on
the final RTL gave the same netlist in both builds. The worst path inside the
pulse compressor has +1.64 ns (large, from ``filter_q[41]`` to
``u_filter.high_q[3][2][24]``) and +1.75 ns (small, from ``filter_q[98]`` to
``u_filter.low_q[0][6][25]``), and the worst path inside the transmit
generator has +5.38 ns (large, from ``phase_q[30]`` to ``chip_q[38]``).

The first layout of the large delay memory missed hold by 0.051 ns at the
fast corner, from ``raw_index_q[222]`` to ``index_q[222]``, a register to
register path through one AND gate, because hold repair stopped at the
flow's buffer cap with 4,383 paths short of the margin. The second hold
repair of section 2 removed it, and no RTL change was needed.

7. Not Run
==========

The steps below were not run, for the reasons given.

.. table:: Steps not run

   ========================================== =====================================================
   Step                                       Reason
   ========================================== =====================================================
   Layout of ``alb_top`` whole                988,229 cells (large) and 454,246 (small) in
                                              ``make synth``, far past the size of one run
   Paths between units                        each unit port carries the block's 6 ns external
                                              delays, not the delays of the neighbouring unit
   FIR bank at 8 rings (large)                360,004 cells, laid out at one ring
   GDS merge, kit DRC and LVS                 the flow stops at its final report, and the
                                              router's DRC is the check of ``make pnr``
   Gate-level test and start from X           run by ``make gls`` and ``make gls-reset``
                                              instead (Alaotra-BF Verification, section 4)
   ========================================== =====================================================

The cell count of the FIR bank at 8 rings comes from the same unit synthesis
as ``make pnr``, run once with the ring count of the build.
