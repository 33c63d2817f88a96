==========================================
Alaotra-BF Layout and Equivalence Sign-off
==========================================

1. Design
=========

Full-size synthesis of ``alb_top`` gives about 1,020,000 cells in the large
build and 490,000 in the small build (``make synth``), far past the 40,000
cells above which the block is laid out at reduced sizes or unit by unit. It
is therefore laid out unit by unit. Each of the thirteen unit instances of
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
flow's macro placer. The macro names are read from the unit's netlist, and
the LEF, Liberty and GDS views of each are taken from the kit. The Doppler
processor holds ten two-port 512 x 32 macros of 685 x 220 um, which give it
a core of 1,760 um in both builds.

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
   alb_fir_bank     large  1 x 4          1 ring, 360,065 cells at 8 rings
   alb_apod_sum     large  8 x 4          whole
   alb_pulse_comp   large  8 x 4          whole
   alb_zone_blend   large  8 x 4          whole
   alb_iq_demod     large  8 x 4          whole
   alb_doppler      large  8 x 4          whole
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
   alb_doppler      small  5 x 2          whole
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
   alb_regfile      large  99,460   2.78   +2.68   +6.76   +0.31   +0.17   0    0    equal (0)
   alb_scan_seq     large  4,616    0.11   +1.20   +2.43   +0.41   +0.17   0    0    equal (0)
   alb_tx_gen       large  18,626   0.32   +6.68   +8.18   +0.39   +0.16   0    0    equal (0)
   alb_adc_ingest   large  25,159   0.67   +5.62   +7.80   +0.31   +0.15   0    0    equal (0)
   alb_focus_law    large  159,893  2.20   +6.54   +8.11   +0.36   +0.13   0    0    equal (0)
   alb_delay_mem    large  11,014   1.86   +6.24   +7.98   +0.21   +0.08   0    0    equal (0)
   alb_fir_bank     large  49,803   0.70   +5.99   +7.95   +0.39   +0.15   0    0    equal (0)
   alb_apod_sum     large  60,374   0.84   +4.48   +7.33   +0.35   +0.14   0    0    equal (0)
   alb_pulse_comp   large  141,865  2.26   +2.16   +2.80   +0.41   +0.15   0    0    equal (0)
   alb_zone_blend   large  12,080   0.97   +5.79   +7.91   +0.42   +0.12   0    0    equal (0)
   alb_iq_demod     large  67,440   1.07   +5.91   +7.89   +0.38   +0.14   0    0    equal (0)
   alb_doppler      large  31,555   2.15   +2.00   +2.74   +0.35   +0.13   0    0    equal (0)
   alb_line_packer  large  3,407    1.64   +5.26   +7.63   +0.35   +0.12   0    0    equal (0)
   alb_regfile      small  96,519   2.70   +2.89   +6.83   +0.43   +0.09   0    0    equal (0)
   alb_scan_seq     small  4,615    0.11   +1.04   +2.35   +0.39   +0.18   0    0    equal (0)
   alb_tx_gen       small  8,262    0.18   +6.33   +8.05   +0.47   +0.16   0    0    equal (0)
   alb_adc_ingest   small  9,377    0.31   +5.84   +7.88   +0.28   +0.19   0    0    equal (0)
   alb_focus_law    small  52,731   0.75   +6.87   +8.24   +0.35   +0.14   0    0    equal (0)
   alb_delay_mem    small  4,983    0.67   +6.46   +8.09   +0.14   +0.09   0    0    equal (0)
   alb_fir_bank     small  113,726  1.56   +4.19   +7.22   +0.44   +0.13   0    0    equal (0)
   alb_apod_sum     small  19,136   0.28   +4.82   +7.46   +0.28   +0.16   0    0    equal (0)
   alb_pulse_comp   small  74,427   1.42   +2.20   +2.83   +0.28   +0.15   0    0    equal (0)
   alb_zone_blend   small  6,505    1.03   +6.30   +8.03   +0.26   +0.13   0    0    equal (0)
   alb_iq_demod     small  58,331   0.93   +5.88   +7.87   +0.38   +0.13   0    0    equal (0)
   alb_doppler      small  31,493   2.15   +1.39   +2.48   +0.43   +0.12   0    0    equal (0)
   alb_line_packer  small  2,926    1.63   +5.26   +7.67   +0.34   +0.07   0    0    equal (0)
   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ==============

Every run ends with every net routed and no DRC violation of the router, and
meets setup and hold at both corners. Setup slack is large at both corners
because the unit ports carry the block's external delays of 6 ns, which leave
most of the period inside the unit, and the synthesis target of 12 ns.

The Doppler ensemble added fields to the firing descriptor, the line
configuration and the word tag, which every unit takes or gives at its ports.
It also changed the logic of the register file, the scan sequencer, the ADC
ingest, the zone blender, the IQ demodulator and the line packer, and added
the Doppler processor between the IQ demodulator and the line packer. Every
unit of both builds was therefore laid out and proved again for this revision
from its final RTL, and no result is kept from an earlier release. With one
to three runs of two threads at a time on a shared machine, synthesis and
layout of one unit took from 1.2 to 19 minutes, and its equivalence check
from 4 s to 17 minutes (the large IQ demodulator).

5. Equivalence Results
======================

The equivalence checker compares the routed netlist of each unit with a
reference written from the same copy of the RTL that synthesis read, with
the SRAM macros compared at their pins. Registers are free, not paired one to
one, and the mode is ``replace``, in which every power-up of the netlist must
act as one of the RTL. A run passes only on exit code 0.

The reference of the register file holds x in both builds, because the
commit logic leaves the next scan index and the refusal cause open for
selects that never occur. Its job therefore sets ``golden_x: dont_care``,
under which an x may take any value, and both builds pass with it. The
reference of the transmit generator holds x in the large build too. There the
chip code of the third sample of a word is read from the three chips that the
sample can reach, by an index of two bits whose fourth value never occurs,
and that value is written as x. Its job sets ``dont_care`` as well, and the
same routed netlist was also proved with ``golden_x: free`` in a job of its
own, with exit code 0, so the x hides no difference. Every other run is
proved with ``golden_x: free``.

6. Failing Paths
================

No check of this revision fails. The first full-size synthesis of the large
build missed 64 MHz on the crossfade product of the zone blender, which was
fixed in the RTL as described at the end of this section.

No unit layout fails a timing check. The smallest setup slack, +1.20 ns at
the slow corner in the large scan sequencer and +1.04 ns in the small one, is
on the combinational paths from ``commit_scan_cfg_i`` to ``scan_rd_addr_o``,
which carry the 6 ns input and output delays at both ends. The Doppler
processor follows with +2.00 ns (large, ``line_cfg_i[66]`` to
``out_tag_o[19]``) and +1.39 ns (small, ``in_data_i[34]`` to
``out_data_o[34]``), on the unregistered pass of lines without the Doppler
flag, which carries both port delays too. The smallest hold slack is +0.07 ns
at the fast corner in the small line packer, from ``u_out_fifo.wr_ptr_q[1]``
to an SRAM macro of the output FIFO, and +0.08 ns in the large delay memory,
from ``last_q[4][97]`` to an SRAM macro of ring 7.

Full-size synthesis times ``alb_top`` at 64 MHz before any buffering or
sizing, with ideal clocks. The figures of ``make synth`` are listed below.

.. table:: Full-size synthesis

   ====== ========== ====== ======== ============================================================
   Build  Cells      Area   Setup    Worst path
                     mm2    ns
   ====== ========== ====== ======== ============================================================
   large  1,019,225  19.25  +0.45    ``u_zone_blend.s4_part_high_q`` to ``sat_q`` (blender rounding and saturation)
   small  492,602    11.93  +1.33    ``u_iq_demod.u_decim.u_q_fir.level_2_q`` to ``level_4_q`` (IQ filter adder tree)
   ====== ========== ====== ======== ============================================================

The first run of this revision missed 64 MHz in the large build by 0.20 ns
on the crossfade product of the zone blender (total negative slack
-0.40 ns), one multiply of the 22-bit difference by the 17-bit weight in a
single stage. The product is now taken as two partial products, of the
signed high and the unsigned low half of the weight, in that stage, and
their sum is folded into the rounding addition of the next stage, so the
blender keeps its latency. The large build then meets with +0.45 ns on the
blender's rounding and saturation stage, and the small build with +1.33 ns.
The IQ mixer product, the worst path of release 1.2 at +0.02 ns, is no longer
among the worst paths of either build, because its product also takes two
stages now. The zone blender was laid out and proved again in both builds
after the change (the table of section 4 gives those runs), and
``make gls`` and ``make gls-reset`` were run again on the new netlists.

The first runs of the pulse compressor on this revision inferred a latch on
the ``member`` and ``last_member`` fields of ``comp_tag_o``, which the coded
branch of its output block left unassigned. The equivalence checker counted
the latch enable as a second clock and stopped with no answer (exit code 2)
in both builds. The branch now drives both fields to zero, and the results
above are those of the fixed RTL. The fix did not change the full-size
netlist of either build.

The first layout of the large delay memory, in release 1.2, missed hold by
0.051 ns at the fast corner, because hold repair stopped at the flow's buffer
cap with 4,383 paths short of the margin. The second hold repair of section
2 removed it, and no RTL change was needed.

7. Not Run
==========

The steps below were not run, for the reasons given.

.. table:: Steps not run

   ========================================== =====================================================
   Step                                       Reason
   ========================================== =====================================================
   Layout of ``alb_top`` whole                1,019,225 cells (large) and 492,602 (small) in
                                              ``make synth``, far past the size of one run
   Paths between units                        each unit port carries the block's 6 ns external
                                              delays, not the delays of the neighbouring unit
   FIR bank at 8 rings (large)                360,065 cells, laid out at one ring
   GDS merge, kit DRC and LVS                 the flow stops at its final report, and the
                                              router's DRC is the check of ``make pnr``
   Gate-level test and start from X           run by ``make gls`` and ``make gls-reset``
                                              instead (Alaotra-BF Verification, section 4)
   ========================================== =====================================================

The cell count of the FIR bank at 8 rings comes from the same unit synthesis
as ``make pnr``, run once with the ring count of the build.
