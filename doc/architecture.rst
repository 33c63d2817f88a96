===================================
Alaotra-BF Microarchitecture
===================================

1. Units
========

The block is built from the units below. Each is one module named in the
table, split into submodules past about 600 lines of logic, and each takes
the parameters ``NUM_RINGS`` and ``SPC`` of the build.

.. table:: Units

   ==================== ===================== ====================================================================
   Unit                 Module                Function
   ==================== ===================== ====================================================================
   Register file        alb_regfile           APB4 slave, shadow and active tables, commit, counters, irq
   Scan sequencer       alb_scan_seq          encoder, scan table walk, firing, refusal, zone and ring sequence
   Transmit generator   alb_tx_gen            pattern playback per ring with transmit delays or from one ring
   ADC ingest           alb_adc_ingest        deskew, acquisition alignment, blanking, overrange, ramp check
   Focus-law engine     alb_focus_law         SPC delays per ring and clock, square-root recurrence, two-way law
   Delay memory         alb_delay_mem         512-sample ring buffer per ring, read window, running maximum, clamp
   FIR bank             alb_fir_bank          8 taps by 16 phases, SPC lanes per ring
   Apodization and sum  alb_apod_sum          ramp weights, weighting, ring adder tree, rounding
   Pulse compressor     alb_pulse_comp        chip filter, code correlator, uncoded bypass
   Zone blender         alb_zone_blend        4,096-sample line buffer, crossfades, STA sums, line streaming
   IQ demodulator       alb_iq_demod          NCO mixer, decimation by 2, 4 or 8, RF bypass
   Doppler processor    alb_doppler           wall filter, lag-0 and lag-1 sums, range gate, exponent, compound looks
   B-mode detector      alb_bmode             power, logarithm, depth gain, byte mapping, fixed-latency bypass
   Line packer          alb_line_packer       records, dense packing, output FIFO, drops, AXI4-Stream
   ==================== ===================== ====================================================================

RAMs sit behind ``alb_ram_1p`` and ``alb_ram_2p`` and the encoder inputs
behind ``alb_sync``. The RAM wrappers read with one cycle of latency, and the
two-port wrapper must never see a read and a write of one address in a cycle.

2. Shared definitions
=====================

``alb_pkg`` holds the widths, the configuration structs, the firing
descriptor, the line metadata, the datapath word tag and the timing counts.
``alb_reg_pkg`` holds the register map. Units import both and define no
widths of their own that cross a unit boundary.

3. Firing descriptor
====================

The scan sequencer starts every firing with a one-cycle strobe on ``fire_o``
(``fire_t``). Every unit latches what it needs from it. The fields are below.

.. table:: Firing descriptor

   ============ ==================================================================
   Field        Meaning
   ============ ==================================================================
   valid        one-cycle strobe at the start of the firing (cycle F)
   zone         zone index z of the firing
   line_first   first firing of the line (of member 0 of a Doppler or compound line)
   first        first firing of a member, equal to line_first outside a Doppler or compound line
   last         last firing of a member
   member       member index m of a Doppler line or look m of a compound line, 0 otherwise
   last_member  the firing belongs to the last member (set on every firing of a line with neither flag)
   shot         SHOT_A, or SHOT_B for the second firing of a pair or an inverted pair
   coded        the zone is coded
   paired       the zone is coded and paired
   invert       the firing is shot B of an inverted zone and transmits inverted
   first_zone   the firing belongs to the first zone of the line
   end_sample   E, output samples produced by the firing (the zone's end)
   prev_end     E of the zone fired before, 0 for the first firing, E for a shot B
   out_words    O = ceil(E / SPC)
   beam_words   W, O + 256 / SPC for a coded firing and O otherwise
   sta          the firing belongs to an STA line
   tx_ring      transmitting ring t of an STA firing, 0 otherwise
   sta_shift    output shift h of an STA line, 0 otherwise
   ============ ==================================================================

An STA line fires one firing for each bit t of its transmit mask, in
ascending order, all with the line's one zone. Each has zone z, E = N,
O = W = N / SPC, shot A, coded, paired and invert clear, first_zone set,
member 0 and last_member set. line_first and first mark the first firing and
last the last, and prev_end is N on every firing after the first, as the rule
above gives.

The line metadata (``line_meta_t``) is valid with the strobe of the first
firing and is held until the next first firing. On an STA line it carries the
sta flag and the transmit mask of the build's rings for the header. A Doppler line fires the
firing sequence of the line once per member, and each member's first firing
restarts the datapath as a line's first firing does. A compound line fires its
looks in the same way, look m as member m, and its metadata carries the
compound flag and M (``ensemble``), which are 0 on every other line. Only line_first clears
the per-line flags of the ingest and the blender and opens the line in the
packer, so the flags of every member reach the trailer. Lines never overlap, and a
later firing of a line starts only after the previous firing's last word has
left the blender, so every unit may hold its descriptor from the strobe until
its own last word.

4. Receive timeline
===================

The counts below define the receive chain. F is the cycle of the fire
strobe, C\ :sub:`T0` = F + ``FIRE_TO_T0`` and
R = C\ :sub:`T0` + floor(rx_origin / SPC) + ``acq_latency(SPC)``.

.. table:: Unit timing

   ======================= ============================== ================================================
   Signal                  Producer                       Valid in cycle
   ======================= ============================== ================================================
   ``tx_pulse_o`` T0 word  alb_tx_gen                     C\ :sub:`T0`
   ``acq_tag`` word a      alb_adc_ingest                 R + a, for a = 0 .. W + acq_extra_words - 1
   ``rx_start``            alb_adc_ingest                 R, one cycle
   ``delay_tag`` word w    alb_focus_law                  R + delay_lead(SPC) + w, for w = 0 .. W - 1
   ``win_tag`` word w      alb_delay_mem                  delay_tag + ``DM_LATENCY``
   ``fir_tag`` word w      alb_fir_bank                   win_tag + ``FIR_LATENCY``
   ``beam_tag`` word w     alb_apod_sum                   fir_tag + ``APOD_LATENCY``
   ``comp_tag`` word w     alb_pulse_comp                 beam_tag word w in the same cycle when uncoded,
                                                          beam_tag word w + 256 / SPC + ``COMP_LATENCY``
                                                          when coded, for w = 0 .. O - 1
   ``line_tag`` word w     alb_zone_blend                 comp_tag + ``BLEND_LATENCY``, last firing only
   ``firing_done``         alb_zone_blend                 the cycle of the last word at the blender output
   ``out_tag``             alb_iq_demod                   line_tag + ``IQ_RF_LATENCY`` in RF mode
   ``out_tag`` (IQ)        alb_iq_demod                   line_tag + 13 for the pairs a word completes,
                                                          last word 13 + floor((3 D - 1) / SPC) + 1
                                                          after the last line word
   ``dop_tag``             alb_doppler                    ``out_tag`` in the same cycle without the Doppler
                                                          flag, ``DOPPLER_LATENCY`` after the pair of the
                                                          last cell of an output cell on a Doppler line
   ``line_done``           alb_line_packer                ``LINE_DONE_LATENCY`` after the last out word,
                                                          with the trailer or drop record in the FIFO
   ======================= ============================== ================================================

Acquisition word a holds acquisition indices SPC a - 8 to SPC a - 8 + SPC - 1
in lanes 0 to SPC - 1. The delay memory writes it at address a modulo
512 / SPC. Output word w needs acquisition indices up to SPC w + SPC - 1 + 256,
which are in acquisition word w + 264 / SPC, written in cycle
R + w + 264 / SPC. The delays arrive two cycles before that, so the delay
memory can start its read of the window's oldest word in time.

Every tag (``word_tag_t``) carries valid, first and last flags and the word
index. From the blender on it also carries the member index and the
last-member flag of the firing that made the word, because the last IQ pairs
of a member can leave the demodulator after the next member's fire strobe. Up to the beam tag the first and last flags mark word 0 and word W - 1
of the firing, and from the compressor on word 0 and word O - 1. The package
widths of the depth and the word index hold the beam indices of a coded firing
(k up to 4,351, word up to 2,175 in the small build), and the top checks this
at elaboration. A unit passes the tag through its pipeline with its data, so each
stage knows which samples it holds. The data of cycles without a valid tag
are don't-care.

5. Unit boundaries
==================

5.1 Register file
-----------------

``alb_regfile`` drives the active set (``line_cfg_o``, ``ring_cfg_o``,
``zone_cfg_o``, ``code_cfg_o``, ``pattern_o``, ``fir_coef_o``, ``deskew_o``, ``scan_cfg_o``,
``doppler_cfg_o``, ``compound_cfg_o``, ``bmode_cfg_o``)
and the immediate controls (``enc_cfg_o``, ``scan_enable_o``,
``tp_enable_o``, and the one-cycle strobe ``enc_preset_o`` for
``CMD.ENC_PRESET``). The derived fields ``ring_cfg_o[r].ramp_inc`` and
``zone_cfg_o[z].blend_inc`` hold floor(32768 / L), and 0 for L = 0.
``line_cfg_o.sta_mask`` is 0 in the bits of rings the build does not have,
because the shadow register never stores them. The STA check is computed from
the frozen shadow and registered with the other register checks, and it adds
no cycle to the commit check. The COMPOUND check is built the same way. It
shares the cell count C = N / D of the Doppler check and compares the window
end with it only for a defined decimation code. The BMODE check reads only
the mode and the Doppler flag of ``LINE_MODE`` and is registered with the
other register checks. The ``BMODE`` register and the 33 ``GAIN`` words are a
table like the others, and ``bmode_cfg_o`` carries their active copy.

The commit state machine computes its next state, cause, ready and refused
values in one combinational block in which every arm and the default assign
each of them, and the scan index of the check has a next value of its own. The
reference written for equivalence therefore holds no x.

The scan sequencer reads the active scan half through ``scan_rd_en_i`` and
``scan_rd_addr_i``. The entry is on ``scan_rd_data_o`` in the next cycle,
every time, because the sequencer has priority over the refill. On the shadow
half the refill comes first, then APB accesses, then the reads of the commit
check, and the check never runs during a refill.

``commit_ready_o`` is high while an armed commit has passed its check and
holds its derived values. With it, ``commit_line_o``, ``commit_zone_o`` and
``commit_scan_cfg_o`` carry the committed set (the frozen shadow), and
``commit_swap_o`` is high if the apply will swap the scan halves. The
sequencer evaluates the apply condition in every cycle. Its decision in cycle
D (section 6.6 of the interface specification) raises ``commit_apply_i`` from
a register in D + 1 for one cycle, only while ``commit_ready_o`` is high, and
the decision is blocked in D + 1. The active values change, the commit
disarms and ``commit_ready_o`` falls at the edge that ends D + 1. The refill
of a swap starts in D + 2, and ``commit_done_o`` pulses in D + 2 with
``commit_scan_o`` high if the scan halves swapped.

Every signal of the handshake leaves its unit from a register, so no
combinational path runs from the register file through the sequencer and
back. The sequencer registers the line state and the credit of a step in its
decision cycle D and evaluates the step's crossing in D + 1. Because the
active set turns one cycle after the decision, it takes what that crossing
needs (the minimum period, the zone depths, the scan count and the direction
flag) from the commit port in the cycle of ``commit_apply_i``. The reads of
the end entries are addressed from the count of the cycle before, so that
count reaches no RAM address. It differs from the count in use only in the
cycle of ``commit_apply_i`` of a new count, and a read of that cycle is
dropped because the table changed. A swap offered on ``commit_swap_o`` or a
new count, seen at the decision, disarms the scan before that crossing. The
crossing of the deciding step therefore uses the new set, as section 6.6 of
the interface specification requires, and a line fired by it starts in D + 3
with the new active set.

The APB slave registers each transfer in its setup phase and decodes it in
the first access cycle, so the APB inputs drive flip-flops only. The write
data and strobes are registered with the address.

The event inputs are one-cycle strobes: ``ev_fired_i``, ``ev_refused_i``,
``ev_illegal_i``, ``ev_focus_i``, ``ev_tp_error_i[r]``, and ``line_done_i``
with ``line_dropped_i`` and ``line_flags_i`` valid in the same cycle. Status
inputs are levels.

5.2 Scan sequencer
------------------

``alb_scan_seq`` synchronizes and filters the encoder inputs, walks the scan
table, decides every crossing and starts firings. ``credit_i`` from the packer
is high while the output FIFO has room for a drop record. ``firing_done_i``
from the blender marks the last word of a firing, and the next firing of the
line starts ``LINE_DEAD_TIME`` + 1 cycles later. ``line_done_i`` ends the
line. ``line_in_flight_o`` is high from the cycle after the first fire strobe
through the cycle of ``line_done_i``. The zone sequence is a shot sequence:
each zone of the mask in ascending order, with shot A and then shot B for every
zone of the second-shot set, each with the zone's end. The second-shot set holds
the paired coded zones and the inverted zones, and it is kept apart from the
paired mask, which holds only paired coded zones. The sequencer fills the shot,
coded, invert, first_zone and beam_words fields of the descriptor and the coded,
paired and inverted masks of the line metadata from the active code set. For its own decisions the sequencer
counts a line in flight from the cycle after the decision of its firing step,
so steps decided in the two cycles before the fire strobe already see it.
``ev_fired_o`` pulses with the first fire strobe of each line.

An STA line runs a ring sequence in place of the zone sequence. At the line's
first firing the sequencer takes the transmit mask, limited to the build's
``NUM_RINGS`` rings, and each firing takes the lowest ring left, found by a
priority pick over the eight mask bits. Every firing repeats the line's one
zone with E = N, and a later firing starts by the dead-time rule as in any
line, so the line stays one line in flight for refusals, the commit wait and
the record credit. A line without the STA flag has sta, tx_ring and sta_shift
at 0 in every descriptor and sta_mask at 0 in its metadata. The sequencer
relies on the commit check for the single zone, the non-empty mask, the zone's
clear code flags and the absent Doppler flag, and asserts them at the start of
every STA line.

A compound line runs the member loop of a Doppler line with its looks. The
last member is M - 1 with M from ``doppler_cfg_i.ensemble``, look m is due
m T cycles after the first strobe, and a late look raises ``ev_pri_late_o``
and holds ``pri_late_o`` to the trailer as a late member does. The line stays
in flight until ``line_done_i``, which the packer gives after the flush of the
Doppler processor, so the sequencer makes no assumption on the delay from the
last look to the line done. At the start of every compound line it asserts
what the commit check guarantees, no Doppler or STA flag and M from 2 to 16.

The metadata of every line carries ``LINE_MODE.BMODE`` of the active set in
``bmode``, latched with its other fields. Nothing else in the sequencer
depends on the flag.

5.3 Transmit generator
----------------------

``alb_tx_gen`` latches the zone's pattern and delays at the fire strobe and
drives ``tx_pulse_o`` from C\ :sub:`T0` on. For a coded zone it plays n chips
of L samples with chip and phase counters, chip j carrying c\ :sub:`j` times
the first L samples of the pattern. Code B is taken only for shot B of a paired
zone. The invert flag of the descriptor is latched with the pattern and swaps
the positive and negative codes of the cleaned pattern, so it belongs to its
own firing and never reaches the cut-off tail of an earlier one. It has no other output, because
the ingest computes the blanking window from the same configuration.

An STA firing latches a transmit delay of 0 for every ring and a ring enable
that is set for ``tx_ring`` alone. At the load every other ring takes an empty
pattern and no chips, so it is off from C\ :sub:`T0` on, and a pattern that it
still plays from the previous firing is cut at the same word as on the
transmitting ring. A zoned firing enables every ring and is unchanged.

5.4 ADC ingest
--------------

``alb_adc_ingest`` registers the ADC pins, keeps a history of each ring's
samples, and from R on presents acquisition words (``acq_tag_o``,
``acq_data_o``) with blanking applied. ``line_overrange_o`` holds the
overrange mask of the current line from its line-first fire strobe until the
next one, so it gathers every member of a Doppler line. The ramp checker raises ``tp_error_o[r]`` for one cycle for
each word of ring r with a mismatch. It is driven from the edge after the one that samples the word.

On an STA firing the ingest latches a transmit delay of 0 for every ring in
place of the zone's delays, because the pulse of the transmitting ring reaches
every receiver. Every ring then blanks the window of section 4.18 of the
interface specification with the same comparators as a zoned firing.

5.5 Focus-law engine
--------------------

``alb_focus_law`` computes the k = 0 anchors of every ring and lane after the
fire strobe, waits for ``rx_start_i`` and then delivers one word of delays
per clock (``delay_tag_o``, ``delay_o[r][lane]``). The anchors of the next
256-sample interval are computed one interval ahead. ``focus_error_o`` pulses
when a lane leaves its correction window.

Each lane keeps its predicted root, its margin and its drift term in
carry-save form, so the only carry chains inside the one-clock loop are the
signs of the five candidate compares, and the correction selects one of four
next states that are built from rows of full adders. The root is resolved
once per word in the output register. The square-root pipelines retire one
digit per stage, which keeps each stage to one subtraction.

Besides the delay, each lane registers its leg of the law for the sample it
outputs (``leg_o``), the rounded root s and the exact residual
e = Q - s\ :sup:`2`. The lane forms
e = m + 1 - d + 128 SPC\ :sup:`2` - 2 step\ :sup:`2` + G from its state, where
m is the margin, d the drift and G the current root. The terms are summed in
rows of full adders beside the loop and resolved in the output register, so
the loop gains no carry chain.

``alb_focus_twoway`` follows the lanes and applies the two-way law of section
4.18 of the interface specification. It latches the sta flag and the
transmitting ring t at the fire strobe. The receive delay 8 k + s\ :sub:`r`
passes the same stages, and a firing without the sta flag takes it, so its
delays are those of the receive law bit for bit. The stages are given below.

.. table:: Two-way stages

   ======= ====================================================================
   Stage   Work
   ======= ====================================================================
   1       leg of ring t for each lane through a NUM_RINGS-way multiplexer, and
           for each ring and lane the operand e\ :sub:`r` - s\ :sub:`r` when
           e\ :sub:`r` > 0 and e\ :sub:`r` + s\ :sub:`r` otherwise
   2       partial products of e\ :sub:`t` s\ :sub:`r` and of s\ :sub:`t` times
           the operand, split on the low 9 and high 8 bits of the root, and the
           sum s\ :sub:`t` + s\ :sub:`r`
   3       sum of the four partial products in 36 bits, its sign and zero,
           and c
   4       final add s\ :sub:`t` + s\ :sub:`r` + c and the law select into
           ``delay_o``
   ======= ====================================================================

Every ring and lane has two multipliers of 18 by 17 bits, which makes 64 in
the large build and 20 in the small build. Stage 3 holds the longest path
of the stages, the sum of the four partial products and its compare with
zero.

The four stages are taken out of the delay lead. Word 0 enters the lanes
delay_lead(SPC) - 6 cycles after ``rx_start_i``, and the lane state, the lane
output register and the four stages make up the rest, so ``delay_tag_o`` and
``delay_o`` reach the delay memory at the delay lead of section 9 of the
interface specification. ``focus_error_o`` is delayed by four cycles to stay
aligned with the words. The slack of the anchors, the number of cycles
between a complete set and its load into the lanes, is given below for the
earliest ``rx_start_i`` (rx_origin = 0). A later set is issued at the load of
the set before it, so its slack does not depend on the lead and holds for
coded firings up to beam sample 4,351.

.. table:: Anchor slack

   ============ ======= =======
   Anchor set   LARGE   SMALL
   ============ ======= =======
   Set 0        16      99
   Later sets   8       84
   ============ ======= =======

5.6 Delay memory
----------------

``alb_delay_mem`` writes every acquisition word, and for each word of delays
delivers, ``DM_LATENCY`` cycles later, each ring's read window of
``win_samples(SPC)`` = 8 + 2 SPC consecutive acquisition samples
(``win_data_o[r][i]``, oldest first), and for each lane the position of tap 0
inside the window (``win_offset_o``), the phase (``win_phase_o``) and whether
the index was clamped (``win_clamp_o``). The window starts on a word
boundary and advances by at most one word per clock. Window samples that hold no tap of any lane are don't-care.

The index of each ring is held at its running maximum within the firing
before the clamp, as section 4.6 of the interface specification requires. The
maximum over the lanes of a word is formed from the delay ports in a prefix
tree of log2 SPC compare levels, and each lane then takes the larger of that
value and the top lane of the previous word, which the input register still
holds. The loop from word to word is therefore one compare and one
multiplexer, and it restarts at the first word of every firing. The maximum
adds no stage, so ``DM_LATENCY`` is unchanged. A held sample is flagged as
clamped unless its own index lies exactly on the upper limit, where the
clamp returns that index. Two bits per lane of the input register (held,
and on the upper limit) carry these conditions to the clamp stage in place of
the incoming index.
The receive law never decreases, and a line without the sta flag gives the
same windows and flags as before.

5.7 FIR bank
------------

``alb_fir_bank`` selects bank z at the fire strobe and computes
``fir_data_o[r][lane]`` as section 4.7 of the interface specification gives,
``FIR_LATENCY`` cycles after the window. ``fir_clamp_o`` passes the clamp
flags along. ``fir_sat_o`` is high with a word in which any lane saturated.

5.8 Apodization and summation
-----------------------------

``alb_apod_sum`` computes each ring's weight for sample k = SPC w + lane,
weights, sums and rounds as section 4.8 of the interface specification gives.
``beam_range_o`` is high with a word in which a clamped lane had a non-zero
weight, and ``beam_sat_o`` with a word in which the FIR or the sum saturated.

The sta and tx_ring fields of the descriptor are latched at the fire strobe.
On an STA firing a clamped lane raises ``beam_range_o`` only where the weight
of ring tx_ring for the same sample is non-zero as well. That weight is
selected from the ring weights the unit already computes, in the stage that
forms the flag, so the latency is unchanged.

5.9 Pulse compressor
--------------------

``alb_pulse_comp`` sits between ``alb_apod_sum`` and ``alb_zone_blend``. It
latches the zone's code set and the shot at the fire strobe, and takes code B
only for shot B of a paired zone. For an uncoded
firing it passes the beam tag, data and flags to its outputs with no register,
so uncoded timing is that of release 1.0. For a coded firing it computes
section 4.13 of the interface specification and delivers the O output words
on ``comp_tag_o`` and ``comp_data_o``, word w exactly ``COMP_LATENCY`` cycles
after beam word w + 256 / SPC. Output word w carries in ``comp_range_o`` and ``comp_sat_o`` the flags of
beam words 0 to w + 256 / SPC and the saturation of output words 0 to w, so
the last word carries every flag of the firing.

The chip filter has SPC x 16 multipliers of 18 by 16 bits, pipelined as in the
FIR bank, and rounds to 23 bits before the history. The history holds about
256 + SPC chip-filter outputs in flops. Each correlator tap selects
f[k + j L] through a 16-way multiplexer on L, and the multiplexer and the sign
of c\ :sub:`j` take a stage of their own. The correlator sums SPC x 16 terms in
a registered adder tree with one wide addition per stage, followed by the
shift, rounding and saturation.

5.10 Zone blender
-----------------

``alb_zone_blend`` blends as section 4.9 of the interface specification
gives, with the shot B rule for the second firing of a pair or an inverted
pair. The line buffer holds 23-bit values, enough for the sum of eight STA
firings, and the final rounding saturates and raises ``line_sat_o``. A buffer
word is 92 bits in the large build and 46 bits in the small build, which the
wrapper maps to three 1024 x 32 macros and to six 1024 x 16 macros. On the
last firing it delivers the line words on ``line_tag_o`` and
``line_data_o``. ``line_range_o`` and ``line_sat_o`` are high with a line word
if any word of any firing of the line so far had the flag, counted from the
line-first strobe, so the last word carries the flags of every member.
``line_tag_o`` carries the member index and last-member flag latched with the
firing. The crossfade product is taken as two partial products of the halves
of the weight, which the rounding stage adds, so no stage holds a whole
24 by 17-bit multiply. ``firing_done_o`` pulses with the last word of every
firing.

An STA firing takes its ramp from entry tx_ring of ``ring_cfg_i`` (join_depth,
ramp_len and the committed ramp_inc) instead of the zone's start, blend and
blend_inc, selected at the fire strobe. It runs through the shot B path with
that ramp as its weight, so the same multiplier forms v a\ :sub:`t`, and
lanes that read nothing take b = 0 at the ramp weight rather than at full
weight. The first firing therefore stores u, and every later firing reads the
whole line and stores b + u (section 4.18 of the interface specification).
The line rounding adds 2\ :sup:`h+1` and shifts by h + 2, with h latched from
sta_shift at the strobe and forced to 0 on other lines. The shift is a
four-way select after the rounding sum, in the same stage. A single-firing
STA line neither reads nor writes the buffer.

5.11 IQ demodulator
-------------------

``alb_iq_demod`` passes RF words through with ``IQ_RF_LATENCY`` cycles. In IQ
mode it mixes, filters and decimates as section 4.10 of the interface
specification gives and delivers I and Q in stream order. ``out_count_o`` gives
the number of valid payload words in ``out_data_o``, which is SPC in RF mode
and an even number up to SPC in IQ mode. A line must not start before the last
output word of the line before it. The member fields of the word tag travel
with the words through the decimation filter, and the saturation flag is
cleared only at the first word of member 0. The mixer's products take two
stages, partial products of the halves of the table value and then their
sum.

5.12 Line packer
----------------

``alb_line_packer`` latches ``meta_i`` at the line-first fire strobe, admits or
drops the line at its first payload word, packs the payload, writes header,
payload and trailer beats into the output FIFO and drives the stream. It reads
``line_overrange_i`` and the last word's flags for the trailer.
``line_done_o`` pulses once per line with ``line_dropped_o`` and
``line_flags_o``. The payload word count and the admission size are N in RF
mode, 2 N / D in IQ mode, 4 C / G on a Doppler line and 2 C + M - 1 on a
compound line. The trailer takes the coded, paired and inverted masks from
``meta_i`` and the PRI-late flag from ``pri_late_i`` with the last word, on
Doppler and compound lines alike.

Header beat 0 bit 6 is ``meta_i.sta``. On an STA line header beat 1 bits 31:24
hold ``meta_i.sta_mask`` in place of the sign of the position, in line and drop
records alike. The mask is placed as it arrives, since the sequencer clears
the bits of rings the build does not have.

Header beat 0 bit 7 is ``meta_i.compound``, and on a compound line header
beat 1 bits 31:24 hold M (``meta_i.ensemble``), in line and drop records
alike. The payload of a compound line comes from the Doppler processor two
words a cycle, the I and Q of a cell and then the phase words, with one word in
the last cycle when M is even. The packer asserts the word counts, the total at
the word with tag.last and last_member on every compound word.

5.13 Doppler processor
----------------------

``alb_doppler`` sits between ``alb_iq_demod`` and ``alb_line_packer``. A line
with neither the Doppler nor the compound flag passes through it with no
register. A compound line takes the path of section 5.14, and the Doppler flag
wins if both are set. On a Doppler line
it counts the cells of each member from the word tag's first flag and computes
section 4.17 of the interface specification in a fixed pipeline, so the first
word of an output cell leaves exactly ``DOPPLER_LATENCY`` cycles after the
pair of its last cell. Only the last member produces output, four words of one
output cell in one cycle in the large build and two in each of two cycles in
the small build. The stages of the pipeline are given below, counted from the
input pair in cycle t.

.. table:: Doppler pipeline

   ============ ================================================================
   Cycles       Step
   ============ ================================================================
   t .. t + 9   input pad, where the data is narrowest
   t + 10       state-memory read of the cell
   t + 11       state word, field masks of the member, wall-filter partial products
   .. t + 15    partial-product sums, y rounded to 22 bits
   .. t + 18    lag products from 12-bit halves, cell sums split at bit 23 with a
                registered carry, state write-back
   .. t + 24    range gate split at bit 24, leading-one search, shift, rounding
                carry check, rounding, output word
   ============ ================================================================

The state memory is one ``alb_ram_2p`` of 512 words of 290 bits: three raw
samples of 36 bits, the previous y of 44 bits and the three cell sums of 46
bits. It maps to ten 512 x 32 two-port macros. Each member reads a cell's word
once and writes it 8 cycles later, and the next member reads it about a member
duration later, so a read never meets a write of the same cell. An assertion
checks this per cell. The field rule masks what a member reads before any
arithmetic. A member below K takes no history slot that no earlier member of
the line wrote, and member K ignores the sums and y it reads. The memory is
never cleared.

The wall taps and K are registered inside the unit, one cycle behind the
configuration, which keeps the configuration ports off the multipliers. The
widest adder of the unit is 28 bits.

5.14 Compound mode
------------------

A compound line (section 4.19 of the interface specification) runs through
three modules inside ``alb_doppler``, which share the Doppler state memory,
the input pairs and the output select with the Doppler path. The modules are
listed below.

.. table:: Compound modules

   ===================== ================================================================
   Module                Function
   ===================== ================================================================
   alb_compound          cell and look control, state words, estimate sums, rotation and
                         sum, flush cell sequence
   alb_compound_cordic   magnitudes, normalisation, vectoring and rotation CORDIC,
                         applied phase, phasor
   alb_compound_flush    output shift, rounding and saturation, phase words, output beats
   ===================== ================================================================

**State memory.** The cell state is 86 bits, the sum S of 2 x 25 bits and the
look's pair of 2 x 18 bits. Word w of the 512 x 290-bit memory holds cell 2 w
in bits 85:0 and cell 2 w + 1 in bits 171:86, and the upper bits are written as
zero. ``alb_doppler_state`` gives both ports to the compound path while the
line's compound flag is set. A look reads a word when its even cell arrives,
the odd cell takes its half from the memory output, which holds until the
next read, and the word is written once, after the odd cell. Look 0 reads
nothing and look 1 ignores the sum it reads. A look writes a word 7 or more
cycles after reading it, and the next look reads it at least 109 cycles later
in the large build and 194 in the small build, so no read meets a write of the
same word. An assertion checks per word that the look before wrote it.

**Cell pipeline.** The pipeline takes one cell a cycle and serves the looks
and the flush alike. A flush cell rotates the last look's pair by its phasor
and adds the sum it reads, exactly as a look does, but writes nothing and adds
no estimate term. Every 18 x 18 product is formed as two partial products of
the full first factor and a 9-bit part of the second. The stages are given
below, counted from the input pair in cycle t.

.. table:: Compound cell pipeline

   ============ ================================================================
   Cycles       Step
   ============ ================================================================
   t            cell index, window compare
   t + 1        state-memory read at the even cell
   t + 2        memory output
   t + 3        half of the word, field rule of the look
   t + 4        16 partial products, eight for the rotation and eight for the
                estimate
   t + 5        partial-product sums
   t + 6        full products of 38 bits
   t + 7        rounded rotation added to the sum, estimate low half, state write
                after the odd cell
   t + 8        estimate high half takes the last carry
   ============ ================================================================

The estimate P\ :sub:`m` is summed in halves of 24 and 23 bits with the low
half's carry registered. The widest adder of the pipeline is 29 bits, with
the low 9 bits of the full product passing through.

**Angle and phasor.** ``alb_compound_cordic`` starts 8 cycles after the last
pair P of every look m >= 1, whatever the window, and keeps one iteration
datapath for both passes. Its steps are given below.

.. table:: Angle and phasor steps

   ============= ================================================================
   Cycles        Step
   ============= ================================================================
   P + 8         estimate taken
   P + 9, P + 10 magnitudes, negation split at bit 24
   P + 11        bit length of the OR of both magnitudes
   P + 12        shift to 19 bits
   P + 13        start vector, half turn for a negative real part
   P + 14 .. 29  16 vectoring iterations
   P + 30, 31    theta\ :sub:`m` rounded, Theta\ :sub:`m` summed
   P + 32 .. 48  rotation start and 16 rotation iterations
   P + 49, 50    c and s rounded, quadrant and conjugate
   ============= ================================================================

The phasor is in use from P + 51, and a look's first cell needs it 3 cycles
after it arrives. The next look therefore needs a gap of at least 48 cycles
after the last pair, against the 102 (large build) and 174 (small build) that
the member timing gives. An assertion checks at every rotation that the
phasor is that of the look before and that no CORDIC pass is running. The
applied phase and the phasor are control state, set to 0 and (65,536, 0) by
the first pair of look 0. With ``COMPOUND.ROTATE_OFF`` the phasor stays
(65,536, 0) and the phase is still computed.

**Flush.** The flush cells enter the cell pipeline from cycle P + 54, one a
cycle, P being the last pair of the last look. ``alb_compound_flush`` shifts
each sum by h + 1, rounds, saturates to 18 bits and registers the beat, so cell
c leaves in cycle P + 64 + c. The phase words wait in 15 registers of 16 bits
and follow the last cell two a beat. The compound beats are listed below.

.. table:: Compound output beats

   ============= ========= ============================================ ======================
   Beat          Count     Lanes 0 and 1                                Tag
   ============= ========= ============================================ ======================
   c < C         2         I and Q of out(c)                            first on cell 0
   C + j         2 or 1    Theta\ :sub:`2j+1` and Theta\ :sub:`2j+2`     last on the last beat
   ============= ========= ============================================ ======================

Every beat carries member M - 1, last_member and the beat index as its word
index. The delay-range and saturation flags of the input pairs are held from
look 0 on, and the flush adds its own saturation, so the last beat carries the
OR over every look and the flush.

5.15 B-mode detector
--------------------

``alb_bmode`` sits between ``alb_doppler`` and ``alb_line_packer``, and every
word of every record passes it in exactly ``BMODE_LATENCY`` (16) cycles. A line
without the B-mode flag runs through a word delay line of 15 registers and the
output register, so its words are unchanged. On a B-mode line the unit counts
the pairs of the record from the word tag's first flag, gives each pair its
depth k = c D, and turns it into a byte in one of ``SPC / 2`` lanes
(``alb_bmode_lane``), so the large build has two lanes and the small build one.
On a compound B-mode line every word after the first C pairs is a phase word,
and its two bytes are taken from the delay line at the output. On a B-mode line
the word lanes and every byte lane at or above the byte count are 0, and on
other lines every byte lane is 0. The tag and the
range and saturation flags take the delay line on every line. The lane
pipeline is given below, counted from the input pair in cycle t.

.. table:: B-mode lane pipeline

   ========== ======================================= =====================================
   Cycle      Power and logarithm                     Depth gain
   ========== ======================================= =====================================
   t + 1      input pair, pair index                  depth k, segment j and offset r
   t + 2      partial squares of 10 x 10 bits, p = 0  j and r registered
   t + 3      I\ :sup:`2` and Q\ :sup:`2`             g\ :sub:`j` and g\ :sub:`j+1`
   t + 4      p in halves of 18 bits                  g\ :sub:`j+1` - g\ :sub:`j`
   t + 5      p with the low half's carry             partial products with r
   t + 6      leading one, e and 35 - e               rounded step, >> 7
   t + 7      normalising shift, s and t              G
   t + 8      T[s] and T[s + 1] - T[s]                G - F
   t + 9      interpolation partial products          held
   t + 10     rounded interpolation step              held
   t + 11     lambda                                  held
   t + 12     v = lambda + G - F
   t + 13     partial products of A v
   t + 14     A v + 2\ :sup:`15` cut at bit 16
   t + 15     carry added, clamp, 0 for p = 0
   t + 16     output byte or passed word
   ========== ======================================= =====================================

The two gain points are read from two 32-entry slices of the table, shifted by
one, so the segment index never passes the end of the table. The slope, floor
and gain table are read at the stage that needs them, not at the input. This is
safe because a commit is applied only after line done, which follows the last
byte of a record. An assertion checks that they stay stable while a pair is in
the pipeline.
