==========================================
Alaotra-BF Layout and Equivalence Sign-off
==========================================

1. Design
=========

Full-size synthesis of ``alb_top`` gives about 980,000 cells in the large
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
   alb_fir_bank     large  1 x 4          1 ring, 360,070 cells at 8 rings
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
   alb_regfile      large  98,319   2.76   +2.78   +6.80   +0.24   +0.15   0    0    equal (0)
   alb_scan_seq     large  4,095    0.10   +1.17   +2.42   +0.44   +0.18   0    0    equal (0)
   alb_tx_gen       large  18,457   0.31   +6.72   +8.21   +0.49   +0.17   0    0    equal (0)
   alb_adc_ingest   large  25,088   0.67   +5.39   +7.70   +0.36   +0.15   0    0    equal (0)
   alb_focus_law    large  159,883  2.22   +6.58   +8.12   +0.34   +0.15   0    0    equal (0)
   alb_delay_mem    large  11,006   1.84   +6.37   +8.03   +0.21   +0.08   0    0    equal (0)
   alb_fir_bank     large  49,716   0.70   +5.98   +7.97   +0.39   +0.15   0    0    equal (0)
   alb_apod_sum     large  60,070   0.83   +4.86   +7.50   +0.34   +0.15   0    0    equal (0)
   alb_pulse_comp   large  141,834  2.27   +2.81   +3.10   +0.39   +0.14   0    0    equal (0)
   alb_zone_blend   large  11,572   1.00   +5.99   +7.93   +0.46   +0.13   0    0    equal (0)
   alb_iq_demod     large  66,442   1.03   +5.82   +7.84   +0.39   +0.14   0    0    equal (0)
   alb_line_packer  large  3,352    1.64   +6.11   +8.00   +0.34   +0.08   0    0    equal (0)
   alb_regfile      small  95,786   2.66   +2.47   +6.65   +0.35   +0.19   0    0    equal (0)
   alb_scan_seq     small  4,107    0.10   +0.98   +2.33   +0.49   +0.18   0    0    equal (0)
   alb_tx_gen       small  8,203    0.18   +6.20   +7.98   +0.52   +0.18   0    0    equal (0)
   alb_adc_ingest   small  9,336    0.31   +5.81   +7.87   +0.33   +0.17   0    0    equal (0)
   alb_focus_law    small  52,653   0.76   +6.57   +8.23   +0.35   +0.15   0    0    equal (0)
   alb_delay_mem    small  4,926    0.68   +6.75   +8.20   +0.22   +0.09   0    0    equal (0)
   alb_fir_bank     small  113,774  1.56   +4.18   +7.29   +0.39   +0.14   0    0    equal (0)
   alb_apod_sum     small  19,031   0.28   +4.86   +7.49   +0.34   +0.18   0    0    equal (0)
   alb_pulse_comp   small  74,277   1.41   +2.16   +2.82   +0.39   +0.13   0    0    equal (0)
   alb_zone_blend   small  6,144    1.05   +6.40   +8.07   +0.25   +0.14   0    0    equal (0)
   alb_iq_demod     small  57,775   0.91   +5.91   +7.91   +0.38   +0.15   0    0    equal (0)
   alb_line_packer  small  2,918    1.63   +6.41   +8.11   +0.36   +0.08   0    0    equal (0)
   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ==============

Every run ends with every net routed and no DRC violation of the router.
Setup slack is large at both corners because the unit ports carry the
block's external delays of 6 ns, which leave most of the period inside the
unit, and the synthesis target of 12 ns. Every unit but the IQ demodulator
was laid out and proved again for this revision, and the results of the IQ
demodulator are kept from the previous revision because its RTL did not
change. With two or three threads on a shared machine, synthesis and layout
of one unit took from 1.1 to 7.8 minutes, and its equivalence check from 2 s
to 3 minutes.

5. Equivalence Results
======================

The equivalence checker compares the routed netlist of each unit with a
reference written from the same copy of the RTL that synthesis read, with
the SRAM macros compared at their pins. Registers are free, not paired one to
one, and the mode is ``replace``, in which every power-up of the netlist must
act as one of the RTL. A run passes only on exit code 0.

The reference of the register file holds x, because the ``unique case`` of
the commit state machine leaves the next scan index and cause open for states
that never occur. Its job therefore sets ``golden_x: dont_care``, under which
an x may take any value, and both builds pass with it. The other eleven units
are proved with ``golden_x: free``. The IQ demodulator was first proved with
``dont_care`` too, because its decimator divided by the run-time factor, and
a divide by zero reads as x. The slot and flush counts are now taken from a
case on the factor, and the unit was laid out and proved again in both builds
with ``free``.

6. Failing Paths
================

No run fails a layout check. The smallest setup slack, +0.98 ns at the slow
corner in the small scan sequencer and +1.17 ns in the large one, is on the
combinational paths from ``scan_cfg_i`` and ``commit_scan_cfg_i`` to
``scan_rd_addr_o``, which carry the 6 ns input and output delays at both
ends. The smallest hold slack, +0.08 ns at the fast corner, is in the large
delay memory, from ``out_offset_q[49]`` to the port ``win_offset_o[49]``, and
in the line packers of both builds.

The pulse compressor has +2.81 ns (large) and +2.16 ns (small) at the slow
corner, on the uncoded bypass from ``beam_data_i`` to
``comp_data_o``. The bypass has no register, so this path too carries both
port delays.

Full-size synthesis times ``alb_top`` at 64 MHz before any buffering or
sizing, with ideal clocks. The figures of ``make synth`` are listed below.

.. table:: Full-size synthesis

   ====== ======== ====== ======== ============================================================
   Build  Cells    Area   Setup    Worst path
                   mm2    ns
   ====== ======== ====== ======== ============================================================
   large  986,221  17.20  +0.38    ``u_zone_blend.s3_weight_q[35]`` to ``s4_product_q[115]``
   small  453,897  9.82   +0.77    ``u_iq_demod.u_decim.u_q_fir.pre_q[79]`` to ``product_q[170]``
   ====== ======== ====== ======== ============================================================

Both builds meet with no negative setup slack. The first full-size run of
the large build missed by 0.39 ns on five paths of the transmit generator,
where each lane stepped the chip and phase counters of the lane before it.
Each lane now takes its chip and phase from the registered state of the word
in parallel, and the generator's worst path in the full-size netlist has
+5.42 ns. The tightest path of the large build is now the crossfade product
of the zone blender, whose slack moved by a few tenths of a nanosecond
between runs of unchanged RTL. The worst path
inside the pulse compressor has +1.98 ns (large, from ``filter_q[2]`` to
``u_filter.low_q[2][0][25]``) and +2.26 ns (small, from ``filter_q[34]`` to
``u_filter.low_q[0][2][25]``).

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
   Layout of ``alb_top`` whole                986,221 cells (large) and 453,897 (small) in
                                              ``make synth``, far past the size of one run
   Paths between units                        each unit port carries the block's 6 ns external
                                              delays, not the delays of the neighbouring unit
   FIR bank at 8 rings (large)                360,070 cells, laid out at one ring
   GDS merge, kit DRC and LVS                 the flow stops at its final report, and the
                                              router's DRC is the check of ``make pnr``
   Gate-level test and start from X           run by ``make gls`` and ``make gls-reset``
                                              instead (Alaotra-BF Verification, section 4)
   ========================================== =====================================================

The cell count of the FIR bank at 8 rings comes from the same unit synthesis
as ``make pnr``, run once with the ring count of the build.
