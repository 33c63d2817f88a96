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

Every unit of both builds was laid out and proved again from the final RTL
of release 1.5. The Doppler processor gained the compound mode, and the
register file, the scan sequencer with its encoder, the line packer, the
transmit generator and the IQ demodulator changed in their RTL. The ADC
ingest changed only in the line configuration at its port, which gained the
compound bit that the unit does not read. The other six units (focus-law
engine, delay memory, FIR bank, summation, pulse compressor and zone blender)
take neither the line configuration nor the line metadata, and no line of
their RTL changed. Their runs gave the same cells and slacks as in
release 1.4.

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
pins and no wire. The equivalence column is the result of ``make equiv`` with
the exit code of the equivalence checker in parentheses.

.. table:: Layout and equivalence results

   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ==============
   Unit             Build  Cells    Area   Setup   Setup   Hold    Hold    DRC  Open Equivalence
                                    mm2    slow ns fast ns slow ns fast ns
   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ==============
   alb_regfile      large  99,911   2.77   +2.97   +6.84   +0.17   +0.18   0    0    equal (0)
   alb_scan_seq     large  4,730    0.11   +1.29   +2.46   +0.38   +0.18   0    0    equal (0)
   alb_tx_gen       large  18,766   0.32   +5.78   +7.86   +0.44   +0.17   0    0    equal (0)
   alb_adc_ingest   large  25,175   0.67   +5.92   +7.91   +0.38   +0.17   0    0    equal (0)
   alb_focus_law    large  191,260  2.71   +5.43   +7.76   +0.48   +0.08   0    0    equal (0)
   alb_delay_mem    large  17,941   1.92   +4.17   +7.23   +0.18   +0.12   0    0    equal (0)
   alb_fir_bank     large  49,775   0.70   +6.38   +8.10   +0.41   +0.15   0    0    equal (0)
   alb_apod_sum     large  60,951   0.84   +4.35   +7.28   +0.21   +0.16   0    0    equal (0)
   alb_pulse_comp   large  141,675  2.27   +2.22   +2.83   +0.42   +0.12   0    0    equal (0)
   alb_zone_blend   large  13,582   1.03   +6.05   +7.93   +0.37   +0.15   0    0    equal (0)
   alb_iq_demod     large  67,561   1.07   +5.55   +7.82   +0.37   +0.12   0    0    equal (0)
   alb_doppler      large  52,262   2.49   +1.35   +2.47   +0.40   +0.06   0    0    equal (0)
   alb_line_packer  large  3,546    1.65   +4.22   +7.22   +0.38   +0.08   0    0    equal (0)
   alb_regfile      small  96,919   2.67   +3.02   +6.89   +0.21   +0.15   0    0    equal (0)
   alb_scan_seq     small  4,671    0.11   +0.95   +2.32   +0.47   +0.18   0    0    equal (0)
   alb_tx_gen       small  8,335    0.18   +6.48   +8.10   +0.44   +0.18   0    0    equal (0)
   alb_adc_ingest   small  9,353    0.31   +5.82   +7.89   +0.28   +0.18   0    0    equal (0)
   alb_focus_law    small  96,946   1.38   +5.78   +7.91   +0.45   +0.14   0    0    equal (0)
   alb_delay_mem    small  6,621    0.69   +4.91   +7.56   +0.15   +0.16   0    0    equal (0)
   alb_fir_bank     small  113,750  1.57   +4.69   +7.54   +0.40   +0.06   0    0    equal (0)
   alb_apod_sum     small  19,198   0.28   +4.59   +7.37   +0.29   +0.18   0    0    equal (0)
   alb_pulse_comp   small  74,570   1.41   +1.96   +2.72   +0.37   +0.15   0    0    equal (0)
   alb_zone_blend   small  7,179    1.07   +5.68   +7.79   +0.32   +0.11   0    0    equal (0)
   alb_iq_demod     small  58,302   0.93   +5.83   +7.91   +0.39   +0.13   0    0    equal (0)
   alb_doppler      small  52,487   2.49   +1.32   +2.45   +0.38   +0.05   0    0    equal (0)
   alb_line_packer  small  3,079    1.64   +5.43   +7.73   +0.30   +0.11   0    0    equal (0)
   ================ ====== ======== ====== ======= ======= ======= ======= ==== ==== ==============

Every run ends with every net routed and no DRC violation of the router, and
meets setup and hold at both corners. Setup slack is large at both corners
because the unit ports carry the block's external delays of 6 ns, which leave
most of the period inside the unit, and the synthesis target of 12 ns.

Each run was made from one revision of the RTL, taken after the last change
of its unit. The Doppler processor was laid out and proved once more after
its CORDIC's angle table was given a result variable, with the same cells,
slacks and result in both builds. With two runs of two threads at a time on a shared machine,
synthesis and layout of one unit took from 1 to 4 minutes, and its
equivalence check from 1 s to 10 minutes (the IQ demodulator).

5. Equivalence results
======================

The equivalence checker compares the routed netlist of each unit with a
reference written from the same copy of the RTL that synthesis read, with
the SRAM macros compared at their pins. Registers are free, not paired one to
one, and every power-up state of the netlist must act as one of the RTL. A
run passes only on exit code 0.

Where the reference holds an x, the job lets it take any value. No
reference of release 1.5 holds an x, so every run is proved with every x kept
free. In release 1.4 the references of the register file (both builds) and
of the large transmit generator held x. The commit state machine of the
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
cell and SRAM models, from unknown values and without timing. Their results
are listed below.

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

No check of this release fails, and no unit layout fails a timing check. The
smallest setup slack, +0.95 ns at the slow corner in the small scan sequencer
and +1.29 ns in the large one, is on the combinational paths from
``commit_scan_cfg_i`` and ``scan_cfg_i`` to ``scan_rd_addr_o``, which carry
the 6 ns input and output delays at both ends. The Doppler processor follows
with +1.32 ns (small, ``line_cfg_i[0]`` to ``out_tag_o[3]``) and +1.35 ns
(large, ``line_cfg_i[78]`` to ``out_data_o[16]``). These run from the
compound and Doppler flags of the line configuration through the output
select to the ports, on the unregistered pass of lines without either flag,
which carries both port delays too.

The smallest hold slack is in the Doppler processor at the fast corner, on
the compound writes to the SRAM macros of its state memory. It is +0.05 ns
in the small build, from ``u_compound.even_cell_q[39]``, and +0.06 ns in the
large build, from ``u_compound.pair_q[7][33]``. The small FIR bank follows
with +0.06 ns, from
``g_ring[1].g_lane[0].u_lane.coef_q[32]`` to ``low_q[2][0]`` of the same
lane. In the large build the line packer follows with +0.08 ns, from
``u_out_fifo.wr_ptr_q[0]`` to an SRAM macro of its output FIFO, and the
focus-law engine at five rings is as close, with +0.083 ns.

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
   GDS merge, kit DRC and LVS                 the flow stops at its final report, and the
                                              router's DRC is the check of ``make pnr``
   Gate-level test of the routed units        the full-size netlists of ``make synth`` are
                                              simulated instead (section 7)
   ========================================== =====================================================

The cell counts of the FIR bank and the focus-law engine at 8 rings come
from the same unit synthesis as ``make pnr``, run once on release 1.4 with
the ring count of the build. The RTL of both units is unchanged in
release 1.5.
