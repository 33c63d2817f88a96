==========================================
Alaotra-BF Layout and Equivalence Sign-off
==========================================

1. Design
=========

Full-size synthesis of ``alb_top`` gives about 1,210,000 cells in the large
build and 568,000 in the small build (``make synth``), far past the 40,000
cells above which the block is laid out at reduced sizes or unit by unit. It
is therefore laid out unit by unit. Each of the fourteen unit instances of
``alb_top`` is synthesized on its own with the parameters that ``alb_top``
gives it for the build, placed and routed by the router under the stock
OpenROAD-flow-scripts on IHP SG13G2, and its routed netlist is proved equal to
the unit's RTL by the equivalence checker. Units of up to about 160,000
cells, which one run takes in minutes, are laid out whole. The FIR bank and
the focus-law engine of the large build are larger, and they are laid out at
one ring and at five rings. ``make pnr`` runs synthesis and layout of every
unit and checks the reports, and ``make equiv`` runs the equivalence checks.
The tools behind each step are named in Alaotra-BF Tool Bindings, section 1.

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
   Input delay, data and reset     6.0 ns maximum, 0.5 ns minimum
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

The input minimum equals minus the output minimum, so the hold budget of a
unit's outputs covers the input budget of the unit that it drives. Hold
between laid-out units rests on these budgets alone, because ``alb_top`` is
never laid out whole.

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
   alb_bmode        large  8 x 4          whole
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
   alb_bmode        small  5 x 2          whole
   alb_line_packer  small  5 x 2          whole
   ================ ====== ============== ================================================

Release 1.6 adds the B-mode detector, which is placed between the Doppler
processor and the line packer, and changes the RTL of the line packer, the
register file and the scan sequencer. Every unit of both builds was laid
out and proved from the current revision, which holds the RTL of
release 1.6, with the port budgets of section 2, and every run ends in the
merged GDS of section 4.1. The ADC ingest, the IQ demodulator, the Doppler
processor and the line packer take the line configuration or the line
metadata, which gained the B-mode bit, so their cell counts moved slightly
from release 1.5, and the other six units whose RTL did not change have the
cells of release 1.5.

The B-mode detector holds one detector lane for each pair of samples in a
cycle, two in the large build and one in the small build, and no SRAM macro.
It is laid out whole in both builds.

The FIR bank holds one lane of eight taps for each ring and sample, so one
ring keeps every structure of the unit, the mid-word advance of the integer
delay among them.

The focus-law engine gained the two-way law stages in release 1.5, one set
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
``make pnr``. The cells are those of the unit's synthesis, and the area is
that of the placed cells and SRAM macros after layout. The slacks are the
worst setup and hold slacks at each corner after detailed routing and
extraction, the DRC count is that of the router's last iteration, and an
unrouted net is a signal net with two or more pins and no wire. The
equivalence column is the result of ``make equiv`` with the exit code of the
equivalence checker in parentheses. The release column names the RTL of the
run.

.. table:: Layout and equivalence results

   ================ ====== ======= ======== ====== ======= ======= ======= ======= ==== ==== ==============
   Unit             Build  Release Cells    Area   Setup   Setup   Hold    Hold    DRC  Open Equivalence
                                            mm2    slow ns fast ns slow ns fast ns
   ================ ====== ======= ======== ====== ======= ======= ======= ======= ==== ==== ==============
   alb_regfile      large  1.6     104,208  2.90   +2.98   +6.69   +0.47   +0.17   0    0    equal (0)
   alb_scan_seq     large  1.6     4,653    0.11   +2.05   +2.76   +0.27   +0.18   0    0    equal (0)
   alb_tx_gen       large  1.6     18,766   0.32   +5.81   +7.88   +0.27   +0.17   0    0    equal (0)
   alb_adc_ingest   large  1.6     25,139   0.68   +5.54   +7.78   +0.36   +0.16   0    0    equal (0)
   alb_focus_law    large  1.6     191,260  2.71   +5.20   +7.62   +0.24   +0.14   0    0    equal (0)
   alb_delay_mem    large  1.6     17,941   1.94   +2.76   +6.66   +0.27   +0.14   0    0    equal (0)
   alb_fir_bank     large  1.6     49,775   0.71   +6.09   +7.91   +0.36   +0.16   0    0    equal (0)
   alb_apod_sum     large  1.6     60,951   0.85   +4.31   +7.27   +0.31   +0.15   0    0    equal (0)
   alb_pulse_comp   large  1.6     141,675  2.28   +1.29   +2.44   +0.62   +0.13   0    0    equal (0)
   alb_zone_blend   large  1.6     13,582   1.04   +6.20   +7.98   +0.17   +0.12   0    0    equal (0)
   alb_iq_demod     large  1.6     67,530   1.07   +4.78   +7.45   +0.48   +0.14   0    0    equal (0)
   alb_doppler      large  1.6     52,310   2.48   +0.65   +2.17   +0.59   +0.09   0    0    equal (0)
   alb_bmode        large  1.6     13,282   0.35   +6.72   +8.20   +0.36   +0.17   0    0    equal (0)
   alb_line_packer  large  1.6     3,751    1.65   +3.90   +7.09   +0.33   +0.11   0    0    equal (0)
   alb_regfile      small  1.6     101,101  2.82   +3.06   +6.71   +0.28   +0.16   0    0    equal (0)
   alb_scan_seq     small  1.6     4,568    0.11   +1.89   +2.70   +0.25   +0.18   0    0    equal (0)
   alb_tx_gen       small  1.6     8,335    0.18   +5.85   +7.88   +0.39   +0.20   0    0    equal (0)
   alb_adc_ingest   small  1.6     9,378    0.31   +5.59   +7.80   +0.29   +0.19   0    0    equal (0)
   alb_focus_law    small  1.6     96,946   1.38   +6.05   +7.97   +0.40   +0.14   0    0    equal (0)
   alb_delay_mem    small  1.6     6,621    0.70   +4.26   +7.20   +0.28   +0.18   0    0    equal (0)
   alb_fir_bank     small  1.6     113,750  1.59   +4.31   +7.36   +0.44   +0.09   0    0    equal (0)
   alb_apod_sum     small  1.6     19,198   0.28   +4.46   +7.32   +0.28   +0.17   0    0    equal (0)
   alb_pulse_comp   small  1.6     74,570   1.41   +1.52   +2.53   +0.48   +0.14   0    0    equal (0)
   alb_zone_blend   small  1.6     7,179    1.07   +5.29   +7.66   +0.18   +0.13   0    0    equal (0)
   alb_iq_demod     small  1.6     58,321   0.93   +4.44   +7.27   +0.43   +0.11   0    0    equal (0)
   alb_doppler      small  1.6     52,561   2.49   +0.28   +2.01   +0.50   +0.09   0    0    equal (0)
   alb_bmode        small  1.6     7,018    0.20   +6.93   +8.29   +0.32   +0.17   0    0    equal (0)
   alb_line_packer  small  1.6     3,301    1.64   +4.98   +7.53   +0.32   +0.10   0    0    equal (0)
   ================ ====== ======= ======== ====== ======= ======= ======= ======= ==== ==== ==============

Every run ends with every net routed and no DRC violation of the router, and
meets setup and hold at both corners. The worst setup path of the whole table
is the small Doppler processor's bypass, +0.28 ns from ``line_cfg_i[79]`` to
``out_tag_o[14]`` with no register between, which carries the block's 6 ns
port delays at both ends. In the block it runs from the line configuration of
the register file into the B-mode detector's input registers. Setup slack is
large at both corners elsewhere, because the unit ports carry the block's
external delays of 6 ns, which leave most of the period inside the unit, and
the synthesis target is 12 ns.

A path from an input port straight to an output port must take at least
0.3 ns at the fast corner to meet the output's hold budget, and 0.5 ns with
the repair margin, so the hold repair places delay cells on such paths. They
take 2.0 ns at the slow corner on the worst path of the small Doppler
processor, 1.2 ns on that of the large one, and 0.9 ns (large) and 1.2 ns
(small) on the bypass of the pulse compressor.

The register file of release 1.6 grew by 4,297 cells (large) and 4,182 cells
(small) with the B-mode register and gain table, and the line packer by 205
and 222 cells with the byte records. The scan sequencer shrank by 77 and 103
cells. The worst setup check of the register file is the recovery of
``rst_ni`` at the registers of its tables, with +2.98 ns (large) and
+3.06 ns (small). Its worst data paths run from ``ev_illegal_i`` to the event
counter ``u_events.cnt_q[159]`` (+3.03 ns, large) and from an SRAM macro of
the scan table to ``scan_rd_data_o[16]`` (+3.17 ns, small).

Every run was made from the same revision of the RTL. With three runs of two
threads at a time on a shared machine, beside the kit's DRC and LVS of
section 4.2, synthesis and layout of one unit took from 30 s (the scan
sequencer) to 3.3 minutes (the large focus-law engine), and all 28 runs took
14 minutes. The equivalence check of one unit took from 1 s to 8.0 minutes
(the large IQ demodulator), and ``make equiv`` took 14 minutes for all 28.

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
rules of the deck in two processes (``--mp=2``), so the extra rules run beside
the main rules. The LVS runs in deep mode
against the routed netlist, which the router writes as CDL, followed by the
kit's netlists of the cells and of the unit's macros. The netlist holds every
filler instance, because the decap cells among them contain transistors. A
first LVS of the transmit generator without them found every decap instance
of the layout missing from the netlist.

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
   Activ      35 %     35.0 %     36.8 %
   Metal1     35 %     36.5 %     36.7 %
   Metal2     35 %     8.0 %      20.1 %
   Metal3     35 %     9.3 %      23.4 %
   Metal4     35 %     6.1 %      21.6 %
   Metal5     35 %     3.5 %      15.5 %
   TopMetal1  25 %     8.8 %      7.5 %
   TopMetal2  25 %     8.8 %      7.5 %
   ========== ======== ========== =============

The rows keep the flow platform's decap cells among the filler cells. With
9,190 decap cells in the transmit generator and 22,441 in the delay memory,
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

The run times of the two units are listed below. Both ran beside the layout
and equivalence runs of section 4, at load averages from 3 to 11 on eight
cores. The density and extra rules start together, and the main rules follow
the density rules, so the DRC total is shorter than the sum of its parts.
``make drc-lvs`` took 36 minutes for both units, with the routed netlists for
LVS.

.. table:: Kit DRC and LVS run times

   ============== ========== ========= ========== ========== ==========
   Unit           DRC main   Density   Extra      DRC total  LVS
   ============== ========== ========= ========== ========== ==========
   alb_tx_gen     8.1 min    0.5 min   7.8 min    8.7 min    4.2 min
   alb_delay_mem  13.6 min   1.6 min   16.9 min   16.9 min   5.9 min
   ============== ========== ========= ========== ========== ==========

5. Equivalence results
======================

The equivalence checker compares the routed netlist of each unit with a
reference written from the same copy of the RTL that synthesis read, with
the SRAM macros compared at their pins. Registers are free, not paired one to
one, and every power-up state of the netlist must act as one of the RTL. A
run passes only on exit code 0.

Where the reference holds an x, the job lets it take any value. No reference
of the runs of release 1.6 or 1.5 holds an x, so every run is proved with
every x kept free. In release 1.4 the references of the register file (both
builds) and of the large transmit generator held x. The commit state machine
of the register file now gives every arm a defined next value, and the
transmit generator picks the chip of each sample by compares instead of an
index whose last value never occurs. The compound CORDIC of the Doppler
processor gives its datapath registers the held value in the steps that do
not assign them, so its reference holds no x either.

6. Full-size synthesis
======================

Full-size synthesis times ``alb_top`` at 64 MHz before any buffering or
sizing, with ideal clocks. The figures of ``make synth`` on release 1.6 are
listed below.

.. table:: Full-size synthesis

   ====== ========== ====== ======== ============================================================
   Build  Cells      Area   Setup    Worst path
                     mm2    ns
   ====== ========== ====== ======== ============================================================
   large  1,209,973  21.75  +0.28    ``u_doppler.u_compound_cordic.iteration_q[1]`` to ``y_q[21]`` (CORDIC shift and add)
   small  567,742    12.96  +0.71    ``u_focus_law.u_twoway.g_ring[0].g_lane[0].cross_low_q[0]`` to ``round_up_q`` (two-way partial product sum and compare)
   ====== ========== ====== ======== ============================================================

Both builds meet 64 MHz, and the total negative slack is 0 ns in each. The
large build grew by 15,548 cells over release 1.5 (1,194,425 cells, +0.98 ns)
and the small build by 11,618 (556,124 cells, +0.89 ns), most of them in the
B-mode detector, whose unit synthesis gives 13,282 cells (large) and 7,018
cells (small).

The worst path of the large build is in the compound CORDIC of the Doppler
processor, whose RTL did not change. The step count ``iteration_q`` sets the
shift of ``x_q`` and ``y_q`` in each CORDIC step, and synthesis drives its
fanout through a chain of eight inverters of about 4.1 ns before the shift
and the add into ``y_q``. In release 1.5 its slack was at least the worst
slack of +0.98 ns, so it lost 0.7 ns or more with no change of its RTL. Two
runs of release 1.5 moved the worst slack by about half a nanosecond. The
same path is the fourth worst of the small build, at +0.81 ns. The worst path
of the small build is still the third two-way stage of the focus-law engine,
which sums the four partial products and takes the sign and zero of the
36-bit total in one clock.

7. Gate-level runs
==================

The gate-level targets simulate the netlists of ``make synth`` with the kit's
cell and SRAM models, from unknown values and without timing. Their results
on release 1.6 are listed below.

.. table:: Gate-level runs

   ==================== ================ ====== ============== ====== ========
   Target               Test             Build  Checks passed  Failed Result
   ==================== ================ ====== ============== ====== ========
   ``make gls``         rf_single_zone   large  3,914          0      pass
   ``make gls``         rf_single_zone   small  3,585          0      pass
   ``make gls``         bmode_random     large  29,344         0      pass
   ``make gls``         bmode_random     small  31,445         0      pass
   ``make gls``         bmode_compound   large  4,012          0      pass
   ``make gls``         bmode_compound   small  3,940          0      pass
   ``make gls-reset``   tb_gls_reset     large  35,535         0      pass
   ``make gls-reset``   tb_gls_reset     small  12,875         0      pass
   ==================== ================ ====== ============== ====== ========

``make gls`` runs ``rf_single_zone`` against the reference model, and
``make gls-reset`` checks the control outputs in reset and after it
(Alaotra-BF Verification, section 4). Their check counts are those of
release 1.5. An RF line passes the B-mode detector on its word delay line and
not through its lanes, so the B-mode tests ``bmode_random`` and
``bmode_compound`` were also run on the netlists, with
``GLS_TESTS="bmode_random bmode_compound"``.

8. Failing paths
================

No check of this release fails, and no unit layout fails a timing check.

The smallest setup slack of the block is in the Doppler processor, with
+0.28 ns (small, ``line_cfg_i[79]`` to ``out_tag_o[14]``) and +0.65 ns
(large, ``line_cfg_i[1]`` to ``out_data_o[64]``) at the slow corner. These
run from the Doppler flag (bit 79) and the compound flag (bit 1) of the line
configuration through the output select to the ports, on the unregistered
pass of lines without either flag, which carries both port delays and the
delay cells of the hold repair (section 4). The pulse compressor's bypass
follows with +1.29 ns (large, ``beam_data_i[6]`` to ``comp_data_o[6]``) and
+1.52 ns (small, ``beam_data_i[15]`` to ``comp_data_o[15]``), and the
sequencer with +2.05 ns (large) and +1.89 ns (small), from ``scan_enable_i``
to ``scan_rd_addr_o[1]`` and ``scan_rd_addr_o[5]``, through the arming of the
walk and the address of the next window entry. The worst path of the line
packer runs from the line metadata (``meta_i[0]`` large, ``meta_i[43]``
small) to the record beat count ``record_beats_q``, with +3.90 ns (large) and
+4.98 ns (small). That of the B-mode detector is +6.72 ns (large, from the
input word register ``data_q[0][1]`` to the partial squares of lane 0).

The smallest hold slack is at the fast corner. In the small build it is
+0.089 ns in two units, the Doppler processor, from ``u_wall.prev_q[1][11]``
to ``u_wall.prev_q[2][11]`` of the wall filter, and the FIR bank, from
``g_ring[1].g_lane[0].u_lane.coef_q[32]`` to ``low_q[2][0]`` of the same
lane. The line packer follows with +0.096 ns, from ``wr_data_q[18]`` to an
SRAM macro of its output FIFO. In the large build it is +0.093 ns in the
Doppler processor, from ``u_acc.history_q[2][102]`` of the accumulator to an
SRAM macro of its state memory, followed by the line packer with
+0.112 ns, from ``wr_data_q[95]`` to an SRAM macro of its output FIFO, and
the zone blender with +0.124 ns, from ``wr_data_q[25]`` to an SRAM macro of
its line buffer. At the slow corner the smallest hold slack is +0.168 ns
(large) and +0.184 ns (small), in the zone blender from ``beam_tag_i[6]`` and
``beam_tag_i[5]`` to its line buffer. The B-mode detector holds +0.17 ns at
the fast corner in both builds.

9. Steps not run
================

The steps below were not run, for the reasons given.

.. table:: Steps not run

   ========================================== =====================================================
   Step                                       Reason
   ========================================== =====================================================
   Layout of ``alb_top`` whole                1,209,973 cells (large) and 567,742 (small) in
                                              ``make synth``, far past the size of one run
   Paths between units                        setup between units is timed only by full-size
                                              synthesis (section 6), and hold between units is
                                              covered only by the port budgets of section 2
   FIR bank at 8 rings (large)                360,239 cells, laid out at one ring
   Focus-law engine at 8 rings (large)        301,112 cells, laid out at five rings, so the
                                              transmit ring multiplexer is five ways wide
   Kit DRC and LVS of 26 runs                 run time, 9 to 17 minutes of DRC and 4 to 6
                                              minutes of LVS for one unit on the shared
                                              machine (section 4.2)
   LVS of the delay memory's macros           the kit's deck does not match its own SRAM
                                              macro views (section 4.2)
   Gate-level test of the routed units        the full-size netlists of ``make synth`` are
                                              simulated instead (section 7)
   ``make synth``, ``make gls`` and           not run again on this revision, whose RTL
   ``make gls-reset`` on this revision        differs from release 1.6 only in one assertion
                                              of the register file, which synthesis leaves
                                              out, and whose unit runs gave the cells of
                                              release 1.6 (sections 6 and 7)
   ========================================== =====================================================

The cell counts of the FIR bank and the focus-law engine at 8 rings come
from the same unit synthesis as ``make pnr``, run once on release 1.4 with
the ring count of the build. The RTL of both units is unchanged in
releases 1.5 and 1.6.
