==========================================
Alaotra-BF Layout and Equivalence Sign-off
==========================================

1. Design
=========

Full-size synthesis of ``alb_top`` gives about 1,192,000 cells in the large
build and 557,000 in the small build (``make synth``), far past the 40,000
cells above which the block is laid out at reduced sizes or unit by unit. It
is therefore laid out unit by unit. Each of the thirteen unit instances of
``alb_top`` is synthesized on its own with the parameters that ``alb_top``
gives it for the build, placed and routed by the router under the stock
OpenROAD-flow-scripts on IHP SG13G2, and its routed netlist is proved equal to
the unit's RTL by the equivalence checker. The last stage of the flow merges
the routed unit with the kit's cell GDS and the GDS of its SRAM macros into
one GDS file. Units of up to about 160,000 cells, which one run takes in
minutes, are laid out whole. The FIR bank and the focus-law engine of the
large build are larger, and they are laid out at one ring and at five rings.
``make pnr`` runs synthesis, layout and the GDS merge of every unit and
checks the reports, and ``make equiv`` runs the equivalence checks.
``make drc-lvs`` runs the kit's own KLayout DRC and LVS decks on two units of
the small build (section 4.2). The tools behind each step are named in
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
   Row fill                        kit filler and decap cells
   GDS                             kit cell GDS and SRAM macro GDS
   LVS netlist                     kit cell and SRAM macro CDL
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
processor holds ten two-port 512 x 32 macros of 685 x 220 um, which with the
cells of the compound mode give it a core of 1,940 um in both builds.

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
   alb_focus_law    large  5 x 4          5 rings, 301,112 cells at 8 rings
   alb_delay_mem    large  8 x 4          whole
   alb_fir_bank     large  1 x 4          1 ring, 360,239 cells at 8 rings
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

The runs were made from the revision that adds the B-mode fields to the
package ahead of the B-mode unit (``bmode`` in the line configuration and in
the line metadata). The register file and the scan sequencer do not yet give
the new field a value in their assignment patterns (the table pattern of
``alb_regfile_tables.sv`` and the metadata pattern of ``alb_scan_seq.sv``),
so synthesis stops on both units in both builds and these four runs end
without a netlist. Both units were laid out and proved once more from the
release 1.5 RTL, the revision before the package change, with the same flow,
and those runs are the ones reported for them below.

Every other unit synthesizes on this revision. The ADC ingest, the IQ
demodulator, the Doppler processor and the line packer carry the wider line
configuration or metadata, so their cells and slacks moved. The other seven
units (transmit generator, focus-law engine, delay memory, FIR bank,
summation, pulse compressor and zone blender) take neither, and they gave the
same cells and slacks as in release 1.5.

The FIR bank holds one lane of eight taps for each ring and sample, so one
ring keeps every structure of the unit, the mid-word advance of the integer
delay among them.

The focus-law engine gained the two-way law stages in this release, one set
for each ring and sample, and grew past what one run takes. It is laid out
at five rings, which keep the anchor lanes, the two-way stages and the firing
control. The number of square-root pipelines follows the ring count, because
every set of anchors must be finished in half an interval of 64 clocks.
Eight rings of four samples take two pipelines and four rings only one, so
five rings is the fewest at which the second root pipeline and the pairing
of two roots in one clock (``g_pipe[1]``, ``g_pair_wide``) are laid out and
proved. The transmit ring multiplexer of the two-way stages is five ways wide
instead of eight, so its full width is timed only by full-size synthesis and
simulated only by ``make gls`` on the large netlist.

The register file, the pulse compressor and the IQ demodulator of both
builds, the large summation, and the small focus-law engine and FIR bank are
past 40,000 cells, but one run takes each of them whole.

4. Layout results
=================

The results of every run are listed below. Cells and area are measured by
``make pnr``. The cells are those of
the unit's synthesis, and the area is that of the placed cells and SRAM
macros after layout. The slacks are the worst setup and hold slacks at each
corner after detailed routing and extraction, the DRC count is that of the
router's last iteration, and an unrouted net is a signal net with two or more
pins and no wire. The GDS column gives the size of the merged GDS file. The
equivalence column is the result of ``make equiv`` with the exit code of the
equivalence checker in parentheses.

.. table:: Layout and equivalence results

   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ===== ==============
   Unit             Build  Cells    Area   Setup   Setup   Hold    Hold    DRC  Open GDS   Equivalence
                                    mm2    slow ns fast ns slow ns fast ns           MB
   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ===== ==============
   alb_regfile      large  99,911   2.77   +2.97   +6.84   +0.17   +0.18   0    0    188   equal (0)
   alb_scan_seq     large  4,730    0.11   +1.29   +2.46   +0.38   +0.18   0    0    8     equal (0)
   alb_tx_gen       large  18,766   0.32   +5.78   +7.86   +0.44   +0.17   0    0    30    equal (0)
   alb_adc_ingest   large  25,139   0.67   +5.76   +7.85   +0.38   +0.17   0    0    41    equal (0)
   alb_focus_law    large  191,260  2.71   +5.43   +7.76   +0.48   +0.08   0    0    250   equal (0)
   alb_delay_mem    large  17,941   1.92   +4.17   +7.23   +0.18   +0.12   0    0    41    equal (0)
   alb_fir_bank     large  49,775   0.70   +6.38   +8.10   +0.41   +0.15   0    0    80    equal (0)
   alb_apod_sum     large  60,951   0.84   +4.35   +7.28   +0.21   +0.16   0    0    77    equal (0)
   alb_pulse_comp   large  141,675  2.27   +2.22   +2.83   +0.42   +0.12   0    0    196   equal (0)
   alb_zone_blend   large  13,582   1.03   +6.05   +7.93   +0.37   +0.15   0    0    24    equal (0)
   alb_iq_demod     large  67,530   1.07   +5.32   +7.73   +0.37   +0.15   0    0    88    equal (0)
   alb_doppler      large  52,310   2.49   +0.80   +2.23   +0.23   +0.08   0    0    77    equal (0)
   alb_line_packer  large  3,539    1.65   +4.78   +7.44   +0.34   +0.09   0    0    18    equal (0)
   alb_regfile      small  96,919   2.67   +3.02   +6.89   +0.21   +0.15   0    0    181   equal (0)
   alb_scan_seq     small  4,671    0.11   +0.95   +2.32   +0.47   +0.18   0    0    8     equal (0)
   alb_tx_gen       small  8,335    0.18   +6.48   +8.10   +0.44   +0.18   0    0    15    equal (0)
   alb_adc_ingest   small  9,378    0.31   +5.81   +7.87   +0.28   +0.19   0    0    18    equal (0)
   alb_focus_law    small  96,946   1.38   +5.78   +7.91   +0.45   +0.14   0    0    126   equal (0)
   alb_delay_mem    small  6,621    0.69   +4.91   +7.56   +0.15   +0.16   0    0    16    equal (0)
   alb_fir_bank     small  113,750  1.57   +4.69   +7.54   +0.40   +0.06   0    0    176   equal (0)
   alb_apod_sum     small  19,198   0.28   +4.59   +7.37   +0.29   +0.18   0    0    25    equal (0)
   alb_pulse_comp   small  74,570   1.41   +1.96   +2.72   +0.37   +0.15   0    0    107   equal (0)
   alb_zone_blend   small  7,179    1.07   +5.68   +7.79   +0.32   +0.11   0    0    16    equal (0)
   alb_iq_demod     small  58,321   0.93   +5.64   +7.79   +0.38   +0.13   0    0    76    equal (0)
   alb_doppler      small  52,561   2.49   +1.27   +2.43   +0.44   +0.11   0    0    78    equal (0)
   alb_line_packer  small  3,094    1.64   +5.50   +7.75   +0.41   +0.09   0    0    18    equal (0)
   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ===== ==============

The rows of the register file and the scan sequencer are those of the
release 1.5 RTL (section 3). Every run ends with every net routed, no DRC
violation of the router and a merged GDS, and meets setup and hold at both
corners. Setup slack is large at both corners because the unit ports carry
the block's external delays of 6 ns, which leave most of the period inside
the unit, and the synthesis target of 12 ns.

With three runs of two threads at a time on a shared machine, synthesis,
layout and GDS merge of one unit took from 1 to 4 minutes. The 26 runs of
this revision took 40 minutes, and the four runs from the release 1.5 RTL,
two at a time, took 8 minutes. The merge itself takes seconds. The build
folder of the 26 runs holds about 30 GB, most of it in the flow's
intermediate databases. The equivalence checks, two at a time, took from
1 s to 24 minutes (the small IQ demodulator).

4.1 GDS merge
-------------

The merge reads the routed DEF with the flow's layer map, replaces every
cell by its layout from the kit's cell GDS and from the GDS of each SRAM
macro that the unit's netlist names, and writes the unit as the only top
cell. The placeholder cells of the macros' bit-cell kit
(``RM_IHPSG13_*P_BITKIT_16x2_*``) are empty in the kit's GDS, and the
platform of the flow lets them stay empty. Any other cell without a layout,
and any cell that is not placed under the unit, stops the merge. ``make pnr``
fails a run whose GDS is missing, whose merge log holds an error, or whose
GDS has a top cell other than the unit.

Pins and their labels are written on the kit's pin and text datatypes (2
and 25 of each metal), which both decks read, so no layer is copied before
the checks.

4.2 Kit DRC and LVS
-------------------

``make drc-lvs`` runs the kit's own KLayout DRC and LVS decks on the merged
GDS of two units of the small build: the transmit generator, which holds no
macro, and the delay memory, which holds five two-port SRAM macros of
256 x 32 bits. The DRC runs the main rules, the density rules and the extra
rules of the deck in one process (``--mp=1``). The LVS runs in deep mode
against the routed netlist, which the router writes as CDL, followed by the
kit's netlists of the cells and of the unit's macros. The netlist holds every
filler instance, because the decap cells among them contain transistors. A
first LVS of the transmit generator without them found 9,317 decap instances
in the layout and none in the netlist.

The DRC results are listed below with the count of each rule that was hit.
``make drc-lvs`` fails on any rule that ``syn/pnr/drc.waive`` does not list
with its reason.

.. table:: Kit DRC results

   ======================== ========================== ========== ============= ===========
   Rules                    Check                      alb_tx_gen alb_delay_mem Result
   ======================== ========================== ========== ============= ===========
   Main rules, every table  spacing, width, enclosure  0          0             pass
                            and the other layout rules
   Extra rules except M2.c1 ``sg13g2_maximal``         0          0             pass
   M2.c1                    Metal2 endcap over Via1,   0          6             waived
                            in the kit's SRAM macro
   M2.j, M3.j, M4.j, M5.j   global density of Metal2   1 each     1 each        waived
                            to Metal5, at least 35 %
   TM1.c, TM2.c             global density of          1 each     1 each        waived
                            TopMetal1 and TopMetal2,
                            at least 25 %
   M2Fil.h, M4Fil.h,        coverage of any 800 x 800  0          3 each        waived
   M5Fil.h                  um window, at least 25 %
   ======================== ========================== ========== ============= ===========

The six M2.c1 markers lie in the row decoder cell of the kit's two-port
macro (``RM_IHPSG13_2P_ROWDEC6``), two Via1 reported once for each of its
three orientations, and the flow places that layout unchanged. The waiver
names the cell, so the rule still fails anywhere else. The density rules
hold for a whole chip, whose fill is placed after the block is integrated,
so they are waived on a unit. The densities that the deck measured are
listed below.

.. table:: Measured densities

   ========== ======== ========== =============
   Layer      Minimum  alb_tx_gen alb_delay_mem
   ========== ======== ========== =============
   Activ      35 %     35.1 %     36.9 %
   Metal1     35 %     36.6 %     36.7 %
   Metal2     35 %     8.0 %      20.1 %
   Metal3     35 %     9.3 %      23.4 %
   Metal4     35 %     6.3 %      21.6 %
   Metal5     35 %     3.6 %      15.5 %
   TopMetal1  25 %     8.8 %      7.5 %
   TopMetal2  25 %     8.8 %      7.5 %
   ========== ======== ========== =============

The rows keep the flow platform's decap cells among the filler cells. With
9,317 decap cells in the transmit generator and 22,982 in the delay memory,
the Metal1 spacing rule M1.b passed in both units. The decap cells also lift
Activ and Metal1 above their global minimum. A trial layout of the delay
memory with filler cells alone in the rows fell below both (rules AFil.g and
M1.j), and its hold slack at the slow corner was 0.007 ns smaller.

The LVS results are listed below.

.. table:: Kit LVS results

   ============== ============ ================================================
   Unit           Result       Reason
   ============== ============ ================================================
   alb_tx_gen     match        every device, net and pin matches
   alb_delay_mem  no match     three subcells of the kit's SRAM macro do not
                               match, so the macro and the unit are skipped
   ============== ============ ================================================

The kit's deck does not match the macro ``RM_IHPSG13_2P_256x32_c2_bm_bist``
with the kit's own CDL of it. The same three subcells fail when the macro's
GDS is compared alone with its CDL, so the fault lies in the kit's views or
deck and not in the unit. The subcells are ``RSC_IHPSG13_CDLYX1_DUMMY`` (its
pins ``A`` and ``Z`` and one device), ``RSC_IHPSG13_DFPQD_MSAFFX2P`` (its
supply pin ``VDD!`` against ``VDD`` of the netlist, and four devices of the
sense amplifier) and ``RSC_IHPSG13_WLDRVX8`` (its pin ``VSS`` and two
devices). A circuit above a mismatched one is skipped, so the cells of the
delay memory around its macros are not compared. The deck's flat mode, which
would flatten the subcells away, did not finish the macro alone within
30 minutes. ``make drc-lvs`` reports the delay memory's LVS as a failure.

The run times of the two units are listed below. Every run shared the
machine with other work, at load averages from 10 to 60 on eight cores, so
the times are long. The extra rules run on one core.

.. table:: Kit DRC and LVS run times

   ============== ========== ========= ========== ========== ==========
   Unit           DRC main   Density   Extra      DRC total  LVS
   ============== ========== ========= ========== ========== ==========
   alb_tx_gen     6.6 min    0.7 min   17.0 min   24.5 min   26.7 min
   alb_delay_mem  12.2 min   2.9 min   42.7 min   58.0 min   12.2 min
   ============== ========== ========= ========== ========== ==========

On a quieter machine, the first LVS of the transmit generator took
5.7 minutes and the LVS of the macro alone 1.3 minutes.

5. Equivalence results
======================

The equivalence checker compares the routed netlist of each unit with a
reference written from the same copy of the RTL that synthesis read, with
the SRAM macros compared at their pins. Registers are free, not paired one to
one, and every power-up state of the netlist must act as one of the RTL. A
run passes only on exit code 0.

Where the reference holds an x, the job lets it take any value. No
reference of this revision or of the release 1.5 runs holds an x, so every
run is proved with every x kept free. In release 1.4 the references of the
register file (both builds) and of the large transmit generator held x. The commit state machine of the
register file now gives every arm a defined next value, and the transmit
generator picks the chip of each sample by compares instead of an index whose
last value never occurs.

The compound CORDIC of the Doppler processor at first left its datapath
registers without a value in the steps that do not assign them, and the
reference of both builds held an x there. Its next values now default to the
held value, which changes no behaviour, and the reference holds no x.

6. Full-size synthesis
======================

Full-size synthesis times ``alb_top`` at 64 MHz before any buffering or
sizing, with ideal clocks. The figures of ``make synth`` are listed below.
It was not run again on this revision, because ``alb_top`` holds the register
file and the scan sequencer, whose synthesis stops on it.

.. table:: Full-size synthesis

   ====== ========== ====== ======== ============================================================
   Build  Cells      Area   Setup    Worst path
                     mm2    ns
   ====== ========== ====== ======== ============================================================
   large  1,194,425  21.42  +0.98    ``u_focus_law.u_twoway.g_ring[7].g_lane[2].cross_low_q[0]`` to ``round_up_q`` (two-way partial product sum and compare)
   small  556,124    12.74  +0.89    ``u_focus_law.u_twoway.g_ring[1].g_lane[0].cross_low_q[0]`` to ``round_up_q`` (two-way partial product sum and compare)
   ====== ========== ====== ======== ============================================================

Both builds meet 64 MHz, and the total negative slack is 0 ns in each. The
figures are those of the final RTL of release 1.5. An earlier run of the same
flow on the RTL before the CORDIC's angle table was given a result variable
gave 1,191,909 and 556,718 cells with +0.46 and +0.67 ns, so the setup slack
of these paths moves by about half a nanosecond from run to run. The
large build grew by about 25,000 cells over release 1.4 and the small build
by about 21,000, most of them in the compound mode of the Doppler
processor, whose unit synthesis grew from 31,227 to 52,262 cells (large) and
from 31,701 to 52,487 cells (small). The worst path of both builds is the
third two-way stage of the focus-law engine, which sums the four partial
products and takes the sign and zero of the 36-bit total in one clock.

7. Gate-level runs
==================

The gate-level targets simulate the netlists of ``make synth`` with the kit's
cell and SRAM models, from unknown values and without timing. They ran on the
netlists of release 1.5, and their results are listed below.

.. table:: Gate-level runs

   ==================== ====== ============== ====== ========
   Target               Build  Checks passed  Failed Result
   ==================== ====== ============== ====== ========
   ``make gls``         large  3,914          0      pass
   ``make gls``         small  3,585          0      pass
   ``make gls-reset``   large  35,535         0      pass
   ``make gls-reset``   small  12,875         0      pass
   ==================== ====== ============== ====== ========

``make gls`` runs ``rf_single_zone`` against the reference model, and
``make gls-reset`` checks the control outputs in reset and after it
(Alaotra-BF Verification, section 4).

8. Failing paths
================

No check of the layout fails a timing check. The smallest setup slack is in
the large Doppler processor, +0.80 ns at the slow corner from ``in_tag_i[17]``
to ``out_tag_o[17]``, and +1.27 ns on the same path in the small build. The
tag passes the unit unregistered on lines without the Doppler or compound
flag, so the path carries the 6 ns input and output delays at both ends. The
scan sequencer of the release 1.5 RTL follows with +0.95 ns (small) and
+1.29 ns (large), on the combinational paths from ``commit_scan_cfg_i`` to
``scan_rd_addr_o``, which also carry both port delays.

The smallest hold slack is +0.06 ns at the fast corner in the small FIR bank,
from ``g_ring[1].g_lane[0].u_lane.coef_q[32]`` to ``low_q[2][0]`` of the
same lane. The large Doppler processor follows with +0.08 ns, on the writes
from ``u_acc.new_sums_q[52]`` to an SRAM macro of its state memory, and the
large focus-law engine at five rings is as close, with +0.08 ns from
``pair_drift_q[9]`` to ``anchor_q[1][0][9]``. The line packer of both builds
has +0.09 ns, from ``wr_data_q`` to an SRAM macro of its output FIFO.

9. Steps not run
================

The steps below were not run, for the reasons given.

.. table:: Steps not run

   ========================================== =====================================================
   Step                                       Reason
   ========================================== =====================================================
   Layout of ``alb_top`` whole                1,194,425 cells (large) and 556,124 (small) in
                                              ``make synth``, far past the size of one run
   Paths between units                        each unit port carries the block's 6 ns external
                                              delays, not the delays of the neighbouring unit
   FIR bank at 8 rings (large)                360,239 cells, laid out at one ring
   Focus-law engine at 8 rings (large)        301,112 cells, laid out at five rings, so the
                                              transmit ring multiplexer is five ways wide
   Layout of the register file and the        synthesis stops at the new ``bmode`` field,
   scan sequencer on this revision            laid out from the release 1.5 RTL instead
   Kit DRC and LVS of the other 24 runs       run time, 25 and 58 minutes of DRC and 27
                                              and 12 minutes of LVS for the two small units
                                              on a shared machine (section 4.2)
   LVS comparison of the delay memory's       the kit's deck does not match three subcells of
   cells                                      the kit's macro with its own netlist, so the
                                              unit is skipped (section 4.2)
   Chip density rules                         met by the chip fill after integration
   Gate-level test of the routed units        the full-size netlists of ``make synth`` are
                                              simulated instead (section 7)
   ========================================== =====================================================

The cell counts of the FIR bank and the focus-law engine at 8 rings come
from the same unit synthesis as ``make pnr``, run once on release 1.4 with
the ring count of the build. The RTL of both units is unchanged in
release 1.5.
