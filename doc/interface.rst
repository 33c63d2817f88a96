=====================================
Alaotra-BF Interface Specification
=====================================

1. Design
=========

Alaotra-BF is the transmit and receive beamformer of an annular-array
skin-imaging probe. A line is fired at an encoder position and is made of one
to four firings, one per transmit zone. Each firing sends a tri-level pulse
pattern on every ring with the zone's own transmit delays, acquires the echoes
of every ring, focuses them with a delay recomputed for every output sample,
weights and sums the rings and blends the result into the line. The finished
line leaves on a 64-bit AXI4-Stream as a record. A Doppler line repeats its
firings as an ensemble and carries autocorrelations per depth cell instead
(section 4.17). A synthetic transmit aperture line fires once from each ring
of a transmit mask and focuses every firing with its two-way law
(section 4.18). A compound line fires several looks, estimates
the phase drift between them and sums them coherently after rotating each
onto the first (section 4.19). A B-mode line detects each IQ pair, applies a
depth gain and log compression and carries one byte per pair (section 4.20).

Two builds share one RTL and are selected by the top-level parameter
``BUILD``. No other build exists, and an elaboration check refuses any other
combination of ring count and samples per clock (SPC). The builds are given
below.

.. table:: Builds

   ========== ======= ===== =========== ============
   ``BUILD``  Rings   SPC   Sample rate Sample unit
   ========== ======= ===== =========== ============
   LARGE      8       4     256 MS/s    3.9 ns
   SMALL      5       2     128 MS/s    7.8 ns
   ========== ======= ===== =========== ============

All geometry and depth values are in samples of the build's own rate. Output
sample k is depth k in round-trip samples.

2. Ports
========

The block has one clock and one reset. Every input is sampled and every output
is driven on the rising edge of ``clk_i``, except the encoder inputs, which are
asynchronous. The ports are listed below.

.. table:: Ports

   ==================== ===== ================================ ==============================================
   Port                 Dir   Width                            Function
   ==================== ===== ================================ ==============================================
   clk_i                in    1                                clock, 64 MHz
   rst_ni               in    1                                asynchronous reset, active low
   paddr_i              in    16                               APB4 address (byte address, bits 1:0 ignored)
   psel_i               in    1                                APB4 select
   penable_i            in    1                                APB4 enable
   pwrite_i             in    1                                APB4 write
   pwdata_i             in    32                               APB4 write data
   pstrb_i              in    4                                APB4 byte strobes
   pprot_i              in    3                                APB4 protection, ignored
   pready_o             out   1                                APB4 ready
   prdata_o             out   32                               APB4 read data
   pslverr_o            out   1                                APB4 error
   enc_a_i              in    1                                encoder channel A, asynchronous
   enc_b_i              in    1                                encoder channel B, asynchronous
   enc_index_i          in    1                                encoder index, asynchronous
   adc_data_i           in    rings x SPC x 12                 ADC samples, two's complement
   adc_ovr_i            in    rings x SPC                      ADC overrange flag of each sample
   tx_pulse_o           out   rings x SPC x 2                  tri-level pulser code of each sample
   m_axis_tdata_o       out   64                               stream data
   m_axis_tvalid_o      out   1                                stream valid
   m_axis_tready_i      in    1                                stream ready
   m_axis_tlast_o       out   1                                last beat of a record
   irq_o                out   1                                level interrupt
   ==================== ===== ================================ ==============================================

The sample arrays are packed as ``[ring][lane][bit]``. Lane 0 of a word is the
earliest sample. An ADC word sampled at rising edge c, and a pulser word driven
from rising edge c, carry the samples of absolute sample times SPC c + lane. The front end's own latencies are absorbed by the zone's
receive origin and the per-ring deskew.

The pulser codes are given below.

.. table:: Pulser codes

   ====== =============
   Code   Output
   ====== =============
   00     off
   01     positive
   11     negative
   10     off
   ====== =============

3. Clock and reset
==================

The block has one clock domain. ``rst_ni`` is asserted asynchronously and must
be released synchronously to ``clk_i``. A reset returns every register and
table to the value of section 10, empties the output FIFO, ends any line in
flight without a record and clears every counter and flag. The RAM contents are
not reset, and no result depends on them.

While ``rst_ni`` is low no port accepts a transfer. ``pready_o``,
``pslverr_o``, ``m_axis_tvalid_o`` and ``irq_o`` are low, ``tx_pulse_o`` is
all off, and the encoder and ADC inputs are ignored. The first APB access may
start in the first cycle after reset is released and completes normally. A
record cut by a reset is never resumed, so a stream consumer must discard a
partial record when the block is reset.

4. Line and firing sequence
===========================

4.1 Zones of a line
-------------------

A line fires the zones set in ``LINE_ZONE_MASK`` in ascending order
z\ :sub:`0` < z\ :sub:`1` < ... < z\ :sub:`m-1`, with m from 1 to 4. Let N be
``LINE_SAMPLES``, S\ :sub:`j` the ``start_depth`` and B\ :sub:`j` the
``blend_len`` of zone z\ :sub:`j`. The first zone covers depth from 0, and
zone z\ :sub:`j` (j >= 1) takes over from the zone before it at S\ :sub:`j`
with a crossfade over B\ :sub:`j` samples.

Zone z\ :sub:`j` ends at E\ :sub:`j`, which is N for the last zone and
min(S\ :sub:`j+1` + B\ :sub:`j+1`, N) otherwise. A zone is fired once, or
twice when it fires a complementary pair (section 4.14) or an inverted pair
(section 4.16), so a line has one to eight firings. An STA line fires its one
zone once for each transmitting ring instead (section 4.18). Every firing of
zone z\ :sub:`j` produces output samples 0 to
E\ :sub:`j` - 1. It is processed in O\ :sub:`j` = ceil(E\ :sub:`j` / SPC)
output words of SPC samples, and output word w holds samples SPC w to
SPC w + SPC - 1. Samples of the last word at or beyond E\ :sub:`j` are
computed and discarded.

An uncoded firing computes exactly its output words. A coded firing
(section 4.12) computes W\ :sub:`j` = O\ :sub:`j` + 256 / SPC beam words,
from which the pulse compressor makes its O\ :sub:`j` output words
(section 4.13). For an uncoded firing W\ :sub:`j` = O\ :sub:`j`. Beam word w
holds beam samples SPC w to SPC w + SPC - 1, so a coded firing reaches beam
sample N + 255 (4,351 for a 4,096-sample line).

4.2 Firing times
----------------

The first firing starts when a crossing fires the line (section 6). A later
firing starts ``LINE_DEAD_TIME`` + 1 cycles after the previous firing has
produced its last output word. Every unit times itself from the start of the
firing, with the fixed counts of section 9. A line is in flight from the
cycle after the decision of the step that fires it (section 6.6) through the
cycle of its line done, in which its record or drop record is complete in the
output FIFO. ``STATUS.IN_FLIGHT`` is set from the cycle after the first firing
starts through the cycle of line done. Lines never overlap.

4.3 Transmit
------------

T0 is the time origin of a firing, the first sample of the pulser word driven
from rising edge C\ :sub:`T0` (section 9). Ring r of zone z plays the pattern
``ZONE[z].PATTERN`` starting at sample T0 + ``tx_delay[r]``, one code per
sample at the full sample rate. Pattern sample i (0 <= i < ``LENGTH``) is
driven at absolute sample time SPC C\ :sub:`T0` + ``tx_delay[r]`` + i, and
every other sample is off. A pattern of length 0 transmits nothing. A firing
that starts while a pattern of the previous firing is still playing cuts that
pattern short. From sample SPC C\ :sub:`T0` of the new firing on, every ring
drives only what the new firing gives it. A coded zone transmits a chip
sequence instead, as section 4.12 gives. A firing of an STA line transmits on
one ring only, with no delay (section 4.18).

4.4 Acquisition
---------------

Acquisition index a of ring r in a firing of zone z is the ADC sample of ring r
at absolute sample time

   SPC C\ :sub:`T0` + ``rx_origin`` + a + ``DESKEW[r]``.

The acquisition of a firing covers indices -8 (the pre-roll) to
SPC W\ :sub:`j` + 255, that is W\ :sub:`j` + (264 / SPC) acquisition words,
where W\ :sub:`j` is the firing's number of beam words (section 4.1). The
delays, windows, FIR outputs, weights and beam samples of section 4.5 to 4.8
are computed for every beam sample k = 0 .. SPC W\ :sub:`j` - 1, and their
flags count for all of them.

A sample is blanked, and acquired as 0, when

   ``tx_delay[r]`` <= ``rx_origin`` + a < ``tx_delay[r]`` + ``LENGTH`` + ``LINE_BLANK_GUARD``

with the firing zone's values for ring r and its pattern's ``LENGTH``, limited
to 64 as in section 8.2. For a coded zone ``LENGTH`` is replaced by the code
length n L of section 4.12, at most 256, and on an STA line every
``tx_delay[r]`` is taken as 0 (section 4.18). The overrange flag of an
acquired sample that is not blanked sets the ring's bit in the line's
overrange mask. A line whose mask is non-zero counts once in
``CNT_OVERRANGE`` and sets ``ERROR.OVERRANGE``.

4.5 Focus law
-------------

Each ring r has ``rho_sq`` (R, in units of 1/256 sample squared) and ``sag``
(S, signed, in units of 1/16 sample). For output sample k the delay, in units
of 1/16 sample, is

   N\ :sub:`r`\ (k) = 8 k + round( sqrt( R + (8 k - S)\ :sup:`2` ) ),

with the square root taken exactly. It has no ties, because the square root of
an integer is never half-way between integers. The integer index is
n = N >> 4 and the FIR phase is p = N mod 16. The law is defined on the
programmed values, not on the geometry they approximate, and it is the same for
every zone.

The legal geometry of a ring is -4096 <= S <= 4095 together with either
R = 0 and S <= 0, or R >= 2\ :sup:`20`. A commit with an illegal geometry on
any ring of the build is refused (section 7.3). Inside the legal range the
applied delay equals the law on every sample. The engine has an internal
window of step corrections, and a lane that leaves it holds its value until
the next anchor and sets ``ERROR.FOCUS``. Only an illegal geometry can cause
that.

4.6 Coarse delay window
-----------------------

The taps of output sample k are the acquisition samples n - 3 to n + 4. They
are in range when

   n - 3 >= k - 224   and   n + 4 <= k + 256.

The window only moves forward through the acquisition, so within a firing the
index of a ring never decreases. Ring r uses

   m(k) = max(n(k), m(k - 1)) for k >= 1,   m(0) = n(0),

which equals n on every sample of the receive law, because its delay never
decreases. Only the two-way law of an STA line can decrease, in the near field
of a ring with positive sag (section 4.18). Out of range, the index is clamped
to n' = max(min(m, k + 252), k - 221). The phase is unchanged by either step,
and the taps n' - 3 to n' + 4 are used. A sample with n' different from n is
clamped. A clamp on a ring whose apodization weight (section 4.8) is non-zero
for that sample sets the line's delay-range flag and ``ERROR.DELAY_RANGE``, on
an STA line only where the transmitting ring's weight is non-zero as well
(section 4.18). Because n >= 0, indices below -8 are never read.

4.7 Fractional-delay FIR
------------------------

Ring r's focused sample for output sample k of a firing of zone z is

   acc = sum over t = 0..7 of c[z][p][t] x[n' + t - 3]

   y = sat16( (acc + 2\ :sup:`10`) >> 11 )

where x are the acquired 12-bit samples, c[b][p][t] is the Q1.15 coefficient
of bank b, phase p and tap t, the shift is arithmetic and sat16 limits to
-32768 .. 32767. A saturation sets the line's saturation flag. Every computed
sample raises the flags, including those of the last word at or beyond
E\ :sub:`j`.

4.8 Apodization and ring summation
----------------------------------

The ramp weight with start A and length L, for sample k, is

   ramp(k; A, L) = 0 for k < A, 32768 for k >= A + L, and (k - A) floor(32768 / L) otherwise.

Ring r's weight is a\ :sub:`r`\ (k) = ramp(k; ``join_depth``, ``ramp_len``).
The beam sample is

   beam = sat18( (sum over rings of y\ :sub:`r` a\ :sub:`r` + 2\ :sup:`15`) >> 16 )

where sat18 limits to -131072 .. 131071. With at most eight rings the
weighted sum lies between -2\ :sup:`33` and 2\ :sup:`33` - 2\ :sup:`18`, so
the sum itself cannot saturate, and the line's saturation flag is then set only
by the FIR.

4.9 Zone blending
-----------------

The line is built in a buffer of 23-bit values with two fractional bits. Let x
be the firing's sample at output sample k (the beam sample of an uncoded
firing, the compressed sample of a coded one) and v = 4 x. A firing of zone
z\ :sub:`j` writes or sends only k < E\ :sub:`j`. The first firing of the line
stores v. A later firing that is not a shot B (sections 4.14 and 4.16) uses its weight
w = ramp(k; S\ :sub:`j`, B\ :sub:`j`) and the stored value b, and stores

   b' = b + ( (v - b) w + 2\ :sup:`14` ) >> 15        for k < E\ :sub:`j-1`,

   b' = v                                              for k >= E\ :sub:`j-1`,

where E\ :sub:`j-1` is the end of the zone fired before z\ :sub:`j`. The value
at or beyond E\ :sub:`j-1` never reads the buffer, because it holds data of an
earlier line there. A shot B stores

   b' = b + ( v w + 2\ :sup:`14` ) >> 15              for k < E\ :sub:`j`,

with w = 32768 when z\ :sub:`j` is the first zone of the line and
w = ramp(k; S\ :sub:`j`, B\ :sub:`j`) otherwise, the weight its shot A applied.
After the last firing the line sample is

   out = sat18( (b + 2) >> 2 ),

and a saturation sets the line's saturation flag. A single-zone line without a
shot B therefore carries its samples unchanged. Without a shot B the stored
value always lies between b and v, so on a zoned line only the sum of two
shots can saturate here. An STA line sums its firings by the rule of
section 4.18.
Crossfades never overlap, because the commit checks of section 7.3 refuse
such a set, and one that runs past the line ends at N (section 4.1).

4.10 IQ mode
------------

In IQ mode the line samples x\ :sub:`k` (k = 0 .. N - 1) are mixed down and
decimated by D = 2, 4 or 8. Each member of a Doppler line is demodulated as a
line of its own. The NCO phase of sample k is
phi\ :sub:`k` = (k ``LINE_NCO``) mod 2\ :sup:`16`, so it starts at 0 for each
line, and u\ :sub:`k` = phi\ :sub:`k` >> 6 indexes the tables

   cos_tab[u] = round(32767 cos(2 pi u / 1024)),   sin_tab[u] = round(32767 sin(2 pi u / 1024)).

The mixed samples are

   i\ :sub:`k` = (x\ :sub:`k` cos_tab[u\ :sub:`k`] + 2\ :sup:`14`) >> 15,

   q\ :sub:`k` = (-x\ :sub:`k` sin_tab[u\ :sub:`k`] + 2\ :sup:`14`) >> 15,

which always fit 18 bits. Each factor has its own symmetric low-pass filter
h\ :sub:`D` of odd length L = 8 D - 1, with Q1.15 coefficients
h\ :sub:`D`\ [t] for t = -(L - 1) / 2 .. (L - 1) / 2, given in
section 4.11. Pair m (m = 0 .. N / D - 1) is centred on depth m D:

   I\ :sub:`m` = sat18( (sum over t of h\ :sub:`D`\ [t] i\ :sub:`mD+t` + 2\ :sup:`14`) >> 15 ),

and Q\ :sub:`m` likewise from q, where samples before 0 and at or after N are
taken as 0, so no line sees another line's samples. A saturation sets the
line's saturation flag. A line gives N / D pairs, and the payload carries
I\ :sub:`0`, Q\ :sub:`0`, I\ :sub:`1`, Q\ :sub:`1` and so on, 2 N / D
words in all.

4.11 IQ filter and NCO tables
-----------------------------

The NCO tables and the three filters are constants of the design, generated
by ``dv/model/iq_tables.py`` into ``rtl/iq/alb_iq_table_pkg.sv``. The filters
are Kaiser-windowed sinc low-pass filters with their cut-off at 0.5 / D of the
sample rate. With g(t) = sinc(t / D) w(t) for the L = 8 D - 1 taps
t = -(L - 1) / 2 .. (L - 1) / 2,

   h\ :sub:`D`\ [t] = round( 32768 g(t) / (sum over the L taps of g) ),

where sinc(x) = sin(pi x) / (pi x), sinc(0) = 1, and w is the Kaiser window of
beta = 6 centred on t = 0,

   w(t) = I\ :sub:`0`\ ( 6 sqrt(1 - (2 t / (L - 1))\ :sup:`2`) ) / I\ :sub:`0`\ (6).

No tap lies within 0.005 of a rounding tie. The taps sum to 32768, 32770 and
32773 for D = 2, 4 and 8.

4.12 Coded transmit
-------------------

A zone with ``ZONE[z].CODE.CODED`` set transmits a phase-coded sequence of n
chips of L samples (``CHIPS`` and ``CHIP_LEN``, each 1 to 16). Chip j carries
the chip code c\ :sub:`j`, which is chip j of ``CODE_A``, or of ``CODE_B`` for
shot B of a zone with ``CODE.PAIR`` set, in the pulser code of section 2 (01 for +1, 11 for -1, 00 for 0). The
chip waveform is the first L samples of the zone's pattern, where a sample at
or beyond the pattern's ``LENGTH`` (limited to 64) is off. Ring r drives code
sample s = j L + i (0 <= i < L) at absolute sample time

   SPC C\ :sub:`T0` + ``tx_delay[r]`` + s,   for s = 0 .. n L - 1,

with the pattern sample i multiplied by c\ :sub:`j`, and every other sample
off. The product of +1 and a pattern sample is that sample, the product of -1
swaps positive (01) and negative (11), and the product of 0 is off. As for an
uncoded zone, a pattern sample with the reserved code 10 is off, and the pulser
never sees 10. A firing that starts while a code of the previous firing is
still playing cuts that code short.

4.13 Pulse compression
----------------------

The beam samples of a coded firing are compressed before zone blending. Let
x[k] be the firing's beam sample k (section 4.8) for k = 0 .. SPC W - 1, and
x[k] = 0 for k < 0. With the zone's chip filter h[t] (``CHIP[z][t]``, Q1.15),
the shot's chip codes c\ :sub:`j` (section 4.12) as signed values and s = ``CODE.SHIFT``,

   f[k] = ( sum over t = 0..15 of h[t] x[k + t - 7]  +  2\ :sup:`14` ) >> 15

   y[k] = sum over j = 0..n-1 of c\ :sub:`j` f[k + j L]

   out[k] = sat18( (y[k] + r) >> s ),   r = 2\ :sup:`s-1` for s > 0 and r = 0 for s = 0

for k = 0 .. SPC O - 1. The shifts are arithmetic, f is exact in 23 bits and y
in 27 bits, and sat18 limits to -131072 .. 131071. A saturation of any computed
out[k], those at or beyond E included, sets the line's saturation flag. The
largest beam index that an output sample reads is k + 15 x 16 + 8 =
SPC O + 247, inside the W beam words.

The chip filter is firmware's choice, usually matched to one chip as received
(its samples reversed in time), and is centred so that the correlation peak of
an echo falls on its depth when ``RX_ORIGIN`` puts the acoustic centre of the
first chip at depth 0, as it does for an uncoded pulse. The delay-range and
saturation flags of all W beam words of the firing count in the line's flags.

4.14 Complementary pairs
------------------------

A zone with ``CODE.CODED`` and ``CODE.PAIR`` set fires twice in succession,
shot A with ``CODE_A`` and then shot B with ``CODE_B``, with the same delays,
pattern, geometry and chip filter. ``CODE.PAIR`` has no effect without
``CODE.CODED``. Both shots have the zone's end E and its O output words. Shot A
blends as any firing does, and shot B adds its samples to the stored values
with the weight that shot A applied (section 4.9). For a Golay pair the range
sidelobes of the two shots cancel in the sum and the main lobe doubles, so
firmware usually gives a paired zone one more bit of ``CODE.SHIFT`` than the
same code fired alone.

4.15 Code stretch
-----------------

The compression runs on the beam after dynamic focus, where the echo of ring r
arrives with the receive law's slope (1 + cos theta\ :sub:`r`) / 2, theta\ :sub:`r`
being the angle of the ring seen from the focus. A code that spans T = (n - 1) L
samples is therefore stretched on ring r, and its last chip lands

   T tan\ :sup:`2`\ (theta\ :sub:`r` / 2) samples

later than the compressor expects. For example, a ring 256 samples off axis at
depth 3,000 (theta = 9.7 degrees) stretches a 240-sample span by 1.7 samples.
To keep the slip below one eighth of a carrier period, the span must satisfy

   T < f\ :sub:`s` / (8 f\ :sub:`c` tan\ :sup:`2`\ (theta\ :sub:`max` / 2)),

where f\ :sub:`s` is the build's sample rate, f\ :sub:`c` the carrier and
theta\ :sub:`max` the widest ring angle over the zone. At 256 MS/s and 40 MHz
this allows 104 samples at 10 degrees and 26 samples at 20 degrees. Firmware
keeps the aperture of a coded zone narrow through ``join_depth`` to meet it.

4.16 Pulse inversion
--------------------

A zone with ``ZONE[z].CODE.INVERT`` set fires an inverted pair: shot A with
the zone's normal transmit, then shot B with the polarity of every transmitted
sample of every ring inverted. Shot B plays the same samples at the same times
as shot A (section 4.3), with the positive code 01 driven as 11 and the
negative code 11 driven as 01. An off sample stays off, and a pattern sample
with the reserved code 10 stays off as in shot A. The inversion belongs to the
firing, so a pattern of an earlier firing that is cut short is never inverted.
``INVERT`` is for uncoded zones, and a fired zone with ``INVERT`` and
``CODED`` both set is refused at commit (section 7.3). ``CODE.PAIR`` has no
effect on an uncoded zone, and an inverted zone uses neither code.

Both shots have the zone's delays, pattern, blanking window, geometry, weights
and FIR bank, the zone's end E and its O output words, and the timing counts
of an uncoded firing (section 9). Shot A blends as any firing does, and shot B
adds its samples to the stored values with the weight that shot A applied,
exactly as shot B of a complementary pair (section 4.9). The line therefore
carries the sum of the two shots. The linear part of an echo changes sign with
the transmit and cancels in the sum, and the even harmonics that tissue
generates by nonlinear propagation keep their sign and add. A line whose
zones are all inverted is the second-harmonic image, with the axial
resolution of the fundamental pulse.

The rounding of sections 4.7 to 4.9 is round-half-up, so a beam sample and
the beam sample of the exactly negated acquisition differ in magnitude only
where a rounding meets a tie. Where the acquired samples of shot B are exactly
the negated samples of shot A, none of them is -2048 and nothing saturates,
the sum of the two beam samples lies between 0 and 1 + floor(R / 2) LSB for R
rings, and every line sample of a line built from such zones lies between 0
and 6 LSB in the large build and between 0 and 4 LSB in the small build (near
-87 dBFS).

An 8-tap fractional-delay bank interpolates a band reliably only up to about
0.39 of the sample rate. The harmonic band near 2 f\ :sub:`0` must therefore
end below 0.39 f\ :sub:`s`, which limits harmonic imaging to probes with
f\ :sub:`0` up to about 40 MHz in the large build and 20 MHz in the small
build. Firmware loads the FIR bank of an inverted zone with coefficients
designed for the harmonic band. Above 0.39 f\ :sub:`s` no 8-tap bank with
Q1.15 coefficients reaches an interpolation error much better than -10 dB.

An IQ line is mixed at its one ``LINE_NCO`` frequency after the zones are
blended (section 4.10). In a line that mixes inverted and plain zones with the
NCO near 2 f\ :sub:`0`, the plain zones are demodulated at 2 f\ :sub:`0` as
well, and their fundamental is suppressed only as far as the stop band of the
decimation filter reaches. With D = 2 it passes. Such lines are run in RF mode,
or the plain zones are also given a harmonic-band bank.

The probe moves between the two shots, and the fundamental cancels only as far
as the two beams overlap. The time between the two shots' C\ :sub:`T0` is

   T\ :sub:`AB` = floor(``rx_origin`` / SPC) + O + ``LINE_DEAD_TIME`` + 101 cycles (large build),

   T\ :sub:`AB` = floor(``rx_origin`` / SPC) + O + ``LINE_DEAD_TIME`` + 172 cycles (small build),

about 18 us for a 4,096-sample line in the large build. To keep the residual
fundamental 20 dB below a still target, the lateral shift between the shots
must stay below about 1/18 of the receive beam width W, so the sweep speed
must satisfy

   v < W / (18 T\ :sub:`AB`).

For example, with W = 100 um and T\ :sub:`AB` = 18 us the sweep must stay
below 0.31 m/s. The bound is set by a target half a beam width off the
axis, where the two beams overlap least. With the two-way echo of every ring,
``make harmonic`` measures 20 dB of cancellation there at a shift of W / 18.0
in both builds, and on the axis at about W / 5.2. A plain inverted line of 4,096 samples is in flight for about
2 T\ :sub:`AB` and runs at about 28 kHz at most in the large build.

4.17 Doppler ensemble
---------------------

A line with ``LINE_MODE.DOPPLER`` set is a Doppler line. It fires an
ensemble of M members at one encoder position, and its one record carries the
lag-0 and lag-1 autocorrelations of a wall-filtered slow-time signal at each
depth cell, from which the host derives the flow velocity, power and
variance. A Doppler line is always an IQ line with D = 4 or 8 (section 7.3).
Lines without the flag are unchanged, so B-mode and Doppler frames can
alternate, switched by a commit at a frame boundary.

The ensemble is set by ``DOPPLER_CONFIG`` and ``DOPPLER_PRI`` (section 8.2),
whose fields are given below.

.. table:: Ensemble parameters

   ============= ================================ =====================================
   Symbol        Field                            Range
   ============= ================================ =====================================
   M             ``DOPPLER_CONFIG.ENSEMBLE``      2 .. 16 members
   G             1 << ``DOPPLER_CONFIG.GATE``     1, 2, 4 or 8 cells
   K             ``DOPPLER_CONFIG.WALL``          0 .. 3, a wall filter of K + 1 taps
   h\ :sub:`j`   ``DOPPLER_TAP[j]``               Q2.14, two's complement, j = 0 .. K
   T             ``DOPPLER_PRI``                  0 .. 2\ :sup:`20` - 1 cycles
   ============= ================================ =====================================

**Members.** Every member is a complete line of sections 4.1 to 4.10: it
fires every zone and shot of the line in order, and its IQ pairs are
computed exactly as those of a line of its own. The first firing of each
member stores its samples in the line buffer, the NCO phase starts at 0 and
the decimation filter takes the samples outside the member as 0, so no member
sees the samples of another. A still target therefore gives the same IQ pairs
in every member, bit for bit. Let x\ :sub:`m`\ (c) = (I\ :sub:`c`,
Q\ :sub:`c`) be pair c of member m, for c = 0 .. C - 1 with C = N / D.

**Member times.** Let F\ :sub:`m` be the cycle in which the first firing of
member m starts, and R\ :sub:`m` (m >= 1) the cycle in which it would start by
the next-firing rule of section 4.2, that is ``LINE_DEAD_TIME`` + 1 cycles
after member m - 1 has produced its last output word. Member m starts at

   F\ :sub:`m` = max(F\ :sub:`0` + m T, R\ :sub:`m`).

A member with R\ :sub:`m` > F\ :sub:`0` + m T is late. It starts as soon as
it can, the line's PRI-late flag is set in the trailer (section 5.1) and
``ERROR.PRI_LATE`` is set. Later members stay due at F\ :sub:`0` + m T, and
the record is produced as for any other line. A member lasts

   sum over its firings of ( O + floor(``rx_origin`` / SPC) + 101 + ``LINE_DEAD_TIME`` + 80 c ) cycles (large build),

   sum over its firings of ( O + floor(``rx_origin`` / SPC) + 172 + ``LINE_DEAD_TIME`` + 144 c ) cycles (small build),

where O and ``rx_origin`` are those of each firing and c is 1 for a coded
firing and 0 otherwise (section 9). With T at least that duration no member
is late, and with T one cycle shorter every member after the first is late.
A single uncoded 4,096-sample firing in the large build lasts
1,125 + floor(``rx_origin`` / 4) + ``LINE_DEAD_TIME`` cycles.

The whole ensemble is one line in flight (section 4.2). Crossings during it
are refused, an armed commit waits for its line done, ``CNT_FIRED`` counts it
once, and its line number, position and timestamp are those of member 0. The
line's overrange mask, delay-range flag and saturation flag are the OR over
every member.

**Wall filter and autocorrelation.** For every cell c the processor computes,
for members m = K .. M - 1,

   y\ :sub:`m` = ( sum over j = 0..K of h\ :sub:`j` x\ :sub:`m-j` + 2\ :sup:`13` ) >> 14

with I and Q filtered alike by the real taps and the shift arithmetic. y is
kept in 22 bits, which no legal input and taps can overflow. Then

   R0(c) = sum over m = K .. M - 1 of ( yI\ :sub:`m`\ :sup:`2` + yQ\ :sub:`m`\ :sup:`2` ),

   Re R1(c) = sum over m = K + 1 .. M - 1 of ( yI\ :sub:`m` yI\ :sub:`m-1` + yQ\ :sub:`m` yQ\ :sub:`m-1` ),

   Im R1(c) = sum over m = K + 1 .. M - 1 of ( yQ\ :sub:`m` yI\ :sub:`m-1` - yI\ :sub:`m` yQ\ :sub:`m-1` ),

that is R1 = sum of y\ :sub:`m` conj(y\ :sub:`m-1`). These sums are exact, so
abs(R1) <= R0 holds for every cell. A wall filter whose taps sum to zero
removes a still target exactly, and R0 is then 0.

**Range gate.** Output cell q, for q = 0 .. C / G - 1, sums R0, Re R1 and
Im R1 of cells q G to q G + G - 1, exactly. It is centred at depth
(q G + (G - 1) / 2) D in output samples.

**Block floating point.** With rnd(v, s) = (v + 2\ :sup:`s-1`) >> s for
s > 0 (arithmetic shift) and rnd(v, 0) = v, the exponent e of an output cell
is the smallest s >= 0 for which rnd(R0, s) < 2\ :sup:`17`. Note that this is
one more than the position of the leading one of R0 where every bit below the
leading one is set, because the rounding then carries R0 to
2\ :sup:`17`. Each output cell gives four 18-bit two's-complement payload
words, in this order:

   e, rnd(R0, e), rnd(Re R1, e), rnd(Im R1, e).

Because abs(R1) <= R0, the last two always fit. The payload is 4 C / G words
(section 5.1).

**State memory.** The processor keeps one state word per cell in a memory that
is never cleared. Members 0 to M - 2 read and write it, and the last member
reads it and completes the sums. A member only ever uses state that earlier
members of the same line wrote, so nothing left by an earlier line or before a
reset can reach an output.

**Velocity.** The pulse repetition frequency is PRF = 64 MHz / T. An
axial velocity v (positive away from the probe) at an echo centre frequency
f\ :sub:`0` turns the phase of R1 by -4 pi f\ :sub:`0` v / (c PRF), where c is
the speed of sound, so

   v = -(c PRF / (4 f\ :sub:`0`)) arg(R1) / pi,

and the velocity range without aliasing is plus or minus
c PRF / (4 f\ :sub:`0`). At f\ :sub:`0` = 30 MHz and T = 64,000 cycles
(1 kHz) it is 12.8 mm/s. Both legs of an off-axis ring see only the share
cos theta of the axial motion, so over a wide aperture the estimate reads low
by the mean cosine of the ring angles (``make doppler`` measures about 6 %
for rings up to 250 samples off axis). The power is the R0 word times
2\ :sup:`e`, and the normalised variance is 1 - abs(R1) / R0.

**Probe motion.** The swept probe moves during the ensemble, and the clutter
of successive members then no longer matches, so it leaks through the wall
filter. As for pulse inversion (section 4.16), the lateral shift between two
members, v\ :sub:`sweep` T / 64 MHz, must stay small against the receive
beam width W for the clutter to fall 20 dB below a still target. ``make
doppler`` measures that bound at W / 22 (large build) and W / 27 (small
build) for a two-tap filter, W / 7 for three taps and W / 5 for four taps, so
firmware slows the sweep during Doppler frames. A still target is removed
exactly by every zero-sum filter.

**Limits.** A record of 2,048 payload words is 576 beats and fits the output
FIFO. With N = 4,096, D = 8, M = 8 and T = 1,300 cycles a Doppler line takes
about 10,400 cycles and runs at 6.2 kHz at most.

4.18 Synthetic transmit aperture
--------------------------------

A line with ``LINE_MODE.STA`` set is a synthetic transmit aperture (STA) line.
It fires once for every ring t set in the transmit mask ``LINE_STA.MASK``,
each time from ring t alone, and receives every firing on every ring. Each
firing is focused with the two-way law of its transmitting ring and of each
receiving ring at every output sample, weighted by the transmitting ring's own
apodization and summed in the line buffer. The line is therefore focused in
transmit as well as in receive at every depth, with no zones and no
crossfades, at the cost of one firing per transmitting ring. Lines without the
flag are unchanged, and STA and zoned lines can alternate, switched by a
commit at a frame boundary.

**Zone and mask.** An STA line has exactly one zone z in ``LINE_ZONE_MASK``
(section 7.3). Every firing uses that zone's ``PATTERN``, ``RX_ORIGIN`` and
FIR bank z. The zone's ``TX_DELAY``, ``START`` and ``BLEND`` fields are not
used, and the zone may not be coded, paired or inverted. The mask has one bit
per ring of the build. Bits of rings the build does not have read as 0 and
ignore writes, so a line has one to eight firings.

**Firings.** The line fires ring t for every mask bit t in ascending order of
t. The first firing starts when a crossing fires the line, and each later
firing follows the next-firing rule of section 4.2. Every firing has E = N,
O = N / SPC output words, and the timing counts of an uncoded firing
(section 9). Let F be the number of mask bits.

**Transmit.** The firing of ring t plays the zone's pattern on ring t alone,
with no transmit delay. Pattern sample i (0 <= i < ``LENGTH``) is driven on
ring t at absolute sample time SPC C\ :sub:`T0` + i, and every sample of every
other ring is off. The cut rule of section 4.3 applies.

**Blanking.** The pulse of ring t couples into every receiver, so every ring r
blanks the samples with

   0 <= ``rx_origin`` + a < ``LENGTH`` + ``LINE_BLANK_GUARD``,

with ``LENGTH`` limited to 64 as in section 4.4. Overrange flags follow
section 4.4.

**Two-way law.** For ring r let R\ :sub:`r` be ``rho_sq`` and S\ :sub:`r`
``sag`` (section 4.5), and for output sample k

   Q\ :sub:`r`\ (k) = R\ :sub:`r` + (8 k - S\ :sub:`r`)\ :sup:`2`,   s\ :sub:`r` = round( sqrt( Q\ :sub:`r`\ (k) ) ),   e\ :sub:`r` = Q\ :sub:`r`\ (k) - s\ :sub:`r`\ :sup:`2`,

with the square root taken exactly, so e\ :sub:`r` lies in -s\ :sub:`r` + 1 .. s\ :sub:`r`
(e\ :sub:`r` = 0 when Q\ :sub:`r`\ (k) = 0).
For the firing of ring t the delay of receiving ring r, in units of 1/16
sample, is

   N\ :sub:`tr`\ (k) = s\ :sub:`t` + s\ :sub:`r` + c,

where all values are taken at the same k and

   c = +1 when e\ :sub:`r` > 0 and e\ :sub:`t` s\ :sub:`r` + s\ :sub:`t` (e\ :sub:`r` - s\ :sub:`r`) > 0,

   c = -1 when e\ :sub:`r` < 0 and e\ :sub:`t` s\ :sub:`r` + s\ :sub:`t` (e\ :sub:`r` + s\ :sub:`r`) < 0,

   c = 0 otherwise.

The products and sums are exact, and this rule is the law bit for bit. It
rounds the two-way delay once, taking sqrt(Q) - s as e / (2 s). For every
legal geometry e / (2 s) is never below sqrt(Q) - s and exceeds it by less
than 1.3 x 10\ :sup:`-4` of a step. N\ :sub:`tr`\ (k) is therefore never below
the exact two-way delay rounded once, round( sqrt(Q\ :sub:`t`\ (k)) +
sqrt(Q\ :sub:`r`\ (k)) ), and exceeds it by one step only where that sum lies
less than 2.6 x 10\ :sup:`-4` of a step below a rounding boundary. The two
agree on all but a few samples in 10\ :sup:`4` at most, and ``make
delay-accuracy`` measures the share against the exact delay. The index
n = N\ :sub:`tr` >> 4 and the phase p = N\ :sub:`tr` mod 16 are then used as
in sections 4.6 and 4.7.

**Window.** The window and clamp of section 4.6 apply unchanged. Each leg of
the law changes by 8 (8 k - S) / sqrt(Q) per output sample, which is negative
while 8 k < S, so at depths shallower than the sags of the two rings the
two-way delay can fall with k. The rule of section 4.6 then holds the index at
its earlier maximum until the delay has risen past it again, which can take
about as many samples again as the fall did. For example, with
R\ :sub:`t` = R\ :sub:`r` = 2\ :sup:`20` and S\ :sub:`t` = S\ :sub:`r` = 1,768,
n falls from 255 at k = 0 to 128 near k = 210 and is held at 255 up to
k = 441. A sample whose index the rule changes counts as clamped, so firmware
sets the join depths of the rings of positive sag past that depth.

In the far field each leg of the law falls behind k by about its ring's sag,
so the taps of a weighted sample stay inside the window only while

   S\ :sub:`t` + S\ :sub:`r` <= 3,536

for every transmitting ring t and every ring r whose ``join_depth`` is below
N. The commit does not check this condition. Outside it the samples whose
taps leave the window are clamped as section 4.6 gives. A clamp of ring r on
an STA line sets the delay-range flag only where both a\ :sub:`r`\ (k) and
a\ :sub:`t`\ (k) are non-zero, because the sample adds nothing otherwise.

**Summation.** The beam sample of each firing is that of section 4.8, with the
receive weights a\ :sub:`r`. Let x be the firing's beam sample at output
sample k, v = 4 x and a\ :sub:`t`\ (k) = ramp(k; ``join_depth``\ :sub:`t`,
``ramp_len``\ :sub:`t`) the transmit weight, from ring t's entry of the ring
table. With

   u = ( v a\ :sub:`t` + 2\ :sup:`14` ) >> 15,

the first firing of the line stores b' = u and every later firing stores
b' = b + u, with b the stored value. After the last firing the line sample is

   out = sat18( (b' + 2\ :sup:`h+1`) >> (h + 2) ),

where h is ``LINE_STA.SHIFT`` (0 to 3), the shifts are arithmetic and a
saturation sets the line's saturation flag. A single-firing STA line gives the
same result without storing. The buffer holds 23-bit values, which F firings
of at most 2\ :sup:`19` each never overflow. A coherent echo that is full
scale in every firing sums to F times its value, so firmware sets h near
log2 F. With h = 3 no mask can saturate, and with h = 0 a full-scale echo in
more than one firing saturates.

**Records.** The record has the STA bit of header beat 0 set, and header beat
1 bits 31:24 carry the transmit mask instead of the position's sign, in line
and drop records alike (section 5.1). The zone mask field holds zone z. The
line's overrange mask, delay-range flag and saturation flag are the OR over
every firing. IQ mode and every decimation apply to the summed line as to any
line.

**Line time.** Each firing lasts

   T\ :sub:`F` = O + floor(``rx_origin`` / SPC) + 101 + ``LINE_DEAD_TIME`` cycles (large build),

   T\ :sub:`F` = O + floor(``rx_origin`` / SPC) + 172 + ``LINE_DEAD_TIME`` cycles (small build),

from its start to the start of the next, as a member of section 4.17 does.
For a line fired by a decision in cycle D (section 6.6), C\ :sub:`T0` of
firing i (i = 0 .. F - 1) falls in cycle D + 7 + i T\ :sub:`F`, and the line
done follows the last output word of the last firing by the counts of
section 9. The whole line is one line in flight (section 4.2), so crossings
during it are refused and counted. For example, an RF line of 4,096 samples
with every ring transmitting, ``rx_origin`` 0 and no dead time has its line
done in cycle D + 9,024 in the large build and D + 11,124 in the small build,
so such lines run at 7.1 kHz and 5.8 kHz at most. ``make line-rate`` measures
the best rate of this line.

**Probe motion.** The probe moves during the line, so each firing sees the
target from a slightly different place. The lateral shift between the first
and the last firing is v\ :sub:`sweep` (F - 1) T\ :sub:`F` / 64 MHz, where
T\ :sub:`F` is the firing time above. With every ring transmitting, ``make sta``
measures a loss of the point-target peak of 1 dB at a shift of W / 1.83 (large
build) and W / 1.94 (small build), where W is the STA line's own -6 dB width,
and of 3 dB at a shift of about W. To keep the loss below 1 dB the sweep must
therefore satisfy

   v\ :sub:`sweep` < 64 MHz x W / (2 (F - 1) T\ :sub:`F`).

For example, with W = 100 um, eight firings and 4,096-sample lines in the
large build ((F - 1) T\ :sub:`F` = 123 us) the sweep must stay below
0.4 m/s.

**Errors and reset.** An STA line adds no error bit, and a commit that breaks
its rules is refused under the STA cause (section 7.3). A clamp sets the
delay-range flag by the rule above, a saturation of the FIR or of the final
rounding sets the saturation flag, and both set their ``ERROR`` bits as on any
line. ``LINE_MODE.STA`` and ``LINE_STA`` reset to 0, so the reset set fires no
STA line. A reset in the middle of an STA line ends it without a record
(section 3).

4.19 Compound line
------------------

A line with ``LINE_MODE.COMPOUND`` set is a compound line. It fires M looks
at one encoder position and sums them coherently into one IQ line. The probe
and the tissue move between looks, and an axial shift of a quarter wavelength
turns the echo phase by pi, so a plain sum of looks loses gain and can cancel.
The processor therefore estimates the phase drift between consecutive looks
over a window of depth cells, from the line's own data, rotates every look
back onto look 0 and sums. A still or compensated target gains M in
amplitude, while uncorrelated noise gains the square root of M. Lines
without the flag are unchanged, and compound, Doppler, STA and zoned lines can
alternate, switched by a commit at a frame boundary.

The compound line is set by the fields below. M and T are those of the
Doppler ensemble (section 4.17), whose ``GATE``, ``WALL`` and ``DOPPLER_TAP``
fields a compound line does not use.

.. table:: Compound parameters

   ============== ================================ ==================================
   Symbol         Field                            Range
   ============== ================================ ==================================
   M              ``DOPPLER_CONFIG.ENSEMBLE``      2 .. 16 looks
   T              ``DOPPLER_PRI``                  0 .. 2\ :sup:`20` - 1 cycles
   W\ :sub:`0`    ``COMPOUND.W0``                  0 .. C - 1, first cell of the window
   W\ :sub:`1`    ``COMPOUND.W1``                  W\ :sub:`0` + 1 .. C, end of the window
   h              ``COMPOUND.SHIFT``               0 .. 5
   \              ``COMPOUND.ROTATE_OFF``          1 applies no rotation
   ============== ================================ ==================================

A compound line is an IQ line with D = 4 or 8, so it has C = N / D cells, at
most 1,024, and C is even (section 7.3).

**Looks.** Every look is a member of section 4.17: a complete line that fires
every zone and shot of the line, with the member times, the late rule and the
PRI-late flag given there. Look m is member m, and x\ :sub:`m`\ (c) =
(I, Q) is its IQ pair c, for c = 0 .. C - 1. A still target gives the same
pairs in every look, bit for bit. The line is one line in flight from its
first firing through the line done of its record, which follows the flush
below. Crossings during it are refused and counted, an armed commit waits for
its line done, ``CNT_FIRED`` counts it once, and its line number, position
and timestamp are those of look 0. The overrange mask, delay-range flag and saturation flag of the record
are the OR over every look and the flush, and the PRI-late flag is set when a
look started late.

**Estimate.** For every look m >= 1 the processor sums, exactly,

   P\ :sub:`m` = sum over c = W\ :sub:`0` .. W\ :sub:`1` - 1 of x\ :sub:`m`\ (c) conj(x\ :sub:`m-1`\ (c)),

that is Re P\ :sub:`m` = sum of (I\ :sub:`m` I\ :sub:`m-1` + Q\ :sub:`m` Q\ :sub:`m-1`)
and Im P\ :sub:`m` = sum of (Q\ :sub:`m` I\ :sub:`m-1` - I\ :sub:`m` Q\ :sub:`m-1`).
Both parts are two's complement and never exceed 2\ :sup:`45` in magnitude.

**Angle.** The angle theta\ :sub:`m` of P\ :sub:`m`, in units of
2 pi / 65,536, is given by the integer steps below, in which >> is an
arithmetic shift to the right (rounding toward minus infinity) and A\ :sub:`i`
is the table that follows.

1. Let u = max(abs(Re P), abs(Im P)). If u = 0, theta = 0 and the steps end.
2. Let L be the bit length of u (the position of its leading one plus 1) and
   s = L - 18. If s > 0, a = Re P >> s and b = Im P >> s. Otherwise
   a = Re P x 2\ :sup:`-s` and b = Im P x 2\ :sup:`-s`.
3. If a < 0, then x = -a, y = -b and z = 2\ :sup:`19`. Otherwise x = a, y = b
   and z = 0.
4. For i = 0 .. 15, in order: if y > 0, then x, y, z become x + (y >> i),
   y - (x >> i), z + A\ :sub:`i`. If y < 0, they become x - (y >> i),
   y + (x >> i), z - A\ :sub:`i`. If y = 0 they are kept. The right-hand
   sides use the values before the step.
5. theta = ((z mod 2\ :sup:`20`) + 8) >> 4, taken modulo 2\ :sup:`16`.

A P\ :sub:`m` with zero imaginary part and non-negative real part, P = 0
included, therefore gives theta = 0, and one with zero imaginary part and a
negative real part gives 32,768. The table holds
A\ :sub:`i` = round(2\ :sup:`20` atan(2\ :sup:`-i`) / (2 pi)).

.. table:: Angle table

   ====== ======== ====== ======== ====== ======== ====== ========
   i      A        i      A        i      A        i      A
   ====== ======== ====== ======== ====== ======== ====== ========
   0      131072   4      10417    8      652      12     41
   1      77376    5      5213     9      326      13     20
   2      40884    6      2607     10     163      14     10
   3      20753    7      1304     11     81       15     5
   ====== ======== ====== ======== ====== ======== ====== ========

The applied phase is Theta\ :sub:`0` = 0 and
Theta\ :sub:`m` = (Theta\ :sub:`m-1` + theta\ :sub:`m`) mod 2\ :sup:`16`.

**Phasor.** The phasor of look m is w\ :sub:`m` = (wc, ws), which stands for
wc + j ws in units of 2\ :sup:`-16` and approximates exp(-j 2 pi
Theta\ :sub:`m` / 65,536). With ``COMPOUND.ROTATE_OFF`` set every phasor is
(65,536, 0). Otherwise it is given by the steps below, with q = Theta >> 14
and r = Theta mod 2\ :sup:`14`.

1. If r = 0, then c = 65,536 and s = 0.
2. Otherwise x = 636,751, y = 0 and z = 16 r. For i = 0 .. 15, in order: if
   z >= 0, then x, y, z become x - (y >> i), y + (x >> i), z - A\ :sub:`i`,
   and otherwise x + (y >> i), y - (x >> i), z + A\ :sub:`i`. Then
   c = (x + 8) >> 4 and s = (y + 8) >> 4.
3. By q = 0, 1, 2, 3 the pair (C, S) is (c, s), (-s, c), (-c, -s) or (s, -c),
   and w = (C, -S).

w\ :sub:`0` is therefore (65,536, 0), and every part of a phasor lies within
plus or minus 65,540.

**Rotation and sum.** A look x = (I, Q) is rotated by w = (wc, ws) and rounded
once, half up, to two fraction bits:

   rot(x, w) = ( (I wc - Q ws + 2\ :sup:`13`) >> 14, (I ws + Q wc + 2\ :sup:`13`) >> 14 ),

so rot(x, w\ :sub:`0`) = (4 I, 4 Q) exactly. For every cell the processor
forms the sum

   S(c) = sum over m = 0 .. M - 1 of rot(x\ :sub:`m`\ (c), w\ :sub:`m`),

exactly, in 25-bit parts, and the output pair of cell c is

   out(c) = sat18( (S(c) + 2\ :sup:`h+1`) >> (h + 2) ),

for I and Q alike, where sat18 limits a value to -131,072 .. 131,071 and sets
the line's saturation flag where it acts. With h = log2 M and a still target,
out(c) equals x\ :sub:`0`\ (c) bit for bit. The output of M looks can reach
M sqrt(2) / 2\ :sup:`h` of full scale, so with 16 looks only h = 5 can never
saturate.

**Order of work.** The estimate of a look is complete only after the look has
passed, so each look is rotated and added one look late. Each cell has a
state word with the previous look's pair and the sum so far. Look 0 writes its
pair. Look m (m >= 1) reads the word, adds rot(x\ :sub:`m-1`, w\ :sub:`m-1`)
to the sum (look 1 ignores the sum that it reads), accumulates P\ :sub:`m` and
writes the sum and its own pair. After the last look, its angle and its
phasor, a flush pass reads every cell once more in depth order, adds
rot(x\ :sub:`M-1`, w\ :sub:`M-1`) and streams out(c). The state memory is never
cleared, and nothing left by an earlier line or before a reset can reach an
output.

**Record.** The record has the compound bit of header beat 0 set, and header
beat 1 bits 31:24 carry M instead of the position's sign, in line and drop
records alike (section 5.1). The payload is 2 C + M - 1 words: the pairs
I\ :sub:`c`, Q\ :sub:`c` of out(c) for c = 0 .. C - 1, then the phase words
Theta\ :sub:`1` .. Theta\ :sub:`M-1`, each in bits 15:0 of its word with bits
17:16 zero. The phase words are the estimates even when the rotation is off.
A record of 2,063 words is 581 beats and fits the output FIFO.

**Timing.** Let P be the cycle in which the last IQ pair of the last look
reaches the processor. Cell c of the flush reaches the line packer in cycle
P + 80 + c, both of its words in the one cycle, and the phase words follow two
a cycle, Theta\ :sub:`2j+1` and Theta\ :sub:`2j+2` in cycle P + 80 + C + j
(Theta\ :sub:`M-1` alone in the last cycle when M is even). Line done follows
by the count of section 9, in cycle P + 83 + C + ceil((M - 1) / 2). A compound
line of N = 4,096 samples, D = 4 and M = 4 in the large build, with a PRI of
1,125 cycles that is never late, lasts about 5,600 cycles and runs at about
11 kHz at most.
``make line-rate`` measures the best rate of a compound line of 4 and of 16
looks.

**Velocity.** An axial velocity v moves the echo by 2 v T / (c 64 MHz)
seconds between looks, which turns its phase by
4 pi f\ :sub:`0` v T / (c 64 MHz). The estimate aliases beyond a quarter
wavelength per look, so v must stay below c PRF / (4 f\ :sub:`0`), with
PRF = 64 MHz / T. The rotation corrects the phase only, and the envelope of
the echo still walks by (M - 1) 2 v T / (c 64 MHz) seconds over the line.
That walk, not the aliasing velocity, is the tighter limit.

``make compound`` measures both bounds on a point target on the axis whose
echo is a pulse at f\ :sub:`0` = 0.15 of the sample rate under the Gaussian
window exp(-(t / 4)\ :sup:`2`), t in samples.
The walk is given for two measures of the loss. The peak limit is the walk at
which the peak magnitude of the target in the output falls 1 dB below M times
the peak of look 0, with both peaks taken from a parabola through the logs of
the largest cell and its two neighbours. The energy limit is the walk at which
the energy of all output cells falls 1 dB below that of the still line of the
same M. The walk spreads the sum over more cells, so the peak falls faster
than the energy, and an envelope-detected image of a point target shows the
peak loss. The limits below hold for both builds, with the walk in periods of
f\ :sub:`0` and the smaller figure of the two builds rounded down.

.. table:: Axial motion limits for a loss of 1 dB

   ====== ================ =================================== ================
   M      Walk, peak       Velocity, share of c PRF / (4 f0)   Walk, energy
   ====== ================ =================================== ================
   2      0.43 periods     0.86                                not reached
   4      0.56 periods     0.37                                0.91 periods
   8      0.62 periods     0.17                                1.04 periods
   16     0.65 periods     0.086                               1.10 periods
   ====== ================ =================================== ================

The velocity share is that of the peak limit, 2 w / (M - 1) for a walk of
w periods. With two looks the energy loses 0.6 dB at the aliasing velocity.
Off-axis rings see only part of the axial motion (section 4.17), so the
estimate reads about 0.93 of the phase turn of a target seen from the axis
alone.

**Probe motion.** The swept probe moves the target across the receive beam
during the line, so later looks see it off their axis and the sum loses
gain. ``make compound`` measures a loss of 1 dB at a lateral shift over the
line of W / 1.9 for M = 4 and W / 1.5 for M = 16, where W is the receive beam
width, and 3 dB at W / 1.0 and W / 0.8. The sweep speed must therefore stay
below W / (1.5 (M - 1) T / 64 MHz) for 16 looks, which is 0.70 m/s for
W = 100 um and T = 397 cycles in the large build.

**Errors and reset.** A compound line adds no error bit. A commit that breaks
its rules is refused under the COMPOUND cause (section 7.3). ``LINE_MODE``
bit 16 and ``COMPOUND`` reset to 0, so the reset set fires no compound line.
A reset during a compound line, its flush included, ends it without a record
(section 3).

4.20 B-mode line
----------------

A line with ``LINE_MODE.BMODE`` set is a B-mode line. It is an IQ line whose
pairs are detected on chip: the B-mode detector takes the power of each pair,
its logarithm, adds a gain that depends on depth and maps the result to one
byte. The record then carries one byte per pair instead of two 18-bit words,
so an IQ line of 4,096 samples at D = 2 shrinks from 1,152 to 256 payload
beats and the probe's link to its host can carry full-rate lines. BMODE
combines with zones, coded, paired and inverted zones, STA lines and compound
lines, but not with Doppler lines. Lines without the flag keep their samples,
and every line, with or without the flag, passes the detector's stages with
the same latency (section 9).

The detector is set by the fields below.

.. table:: B-mode parameters

   ============== ======================== ================================================
   Symbol         Field                    Range
   ============== ======================== ================================================
   A              ``BMODE.SLOPE``          0 .. 4,095, unsigned
   F              ``BMODE.FLOOR``          0 .. 65,535, unsigned
   g\ :sub:`j`    ``GAIN[j]``              -32,768 .. 32,767, j = 0 .. 32
   ============== ======================== ================================================

**Pairs and depth.** Let (I\ :sub:`c`, Q\ :sub:`c`) be pair c of the line,
c = 0 .. C - 1 with C = N / D, as section 4.10 gives it, or out(c) of
section 4.19 on a compound line. Pair c lies at depth k = c D samples.

**Power.** p = I\ :sub:`c`\ :sup:`2` + Q\ :sub:`c`\ :sup:`2`, exactly. p lies
in 0 .. 2\ :sup:`35`, and 2\ :sup:`35` is reached only at
I = Q = -131,072.

**Logarithm.** For p >= 1 the detector computes lambda, an approximation of
1024 log2 p in integer units, by the steps below. Section 4.21 gives the
table T.

1. e is the position of the leading one of p, 0 .. 35.
2. x = p << (35 - e), a 36-bit value with bit 35 set.
3. s = x[34:30] and t = x[29:20], so s selects one of 32 segments of the
   mantissa and t is the position inside it.
4. lambda = 1024 e + T[s] + (((T[s + 1] - T[s]) t + 512) >> 10).

lambda lies in 0 .. 35,840, is never more than one unit from
round(1024 log2 p) for any p from 1 to 2\ :sup:`35`, and never more than
1.11 units from 1024 log2 p. One decibel of power is 340.2 units.

**Depth gain.** With j = k >> 7 and r = k mod 128,

   G = g\ :sub:`j` + (((g\ :sub:`j+1` - g\ :sub:`j`) r + 64) >> 7),

where >> is an arithmetic shift to the right. Since k < 4,096, j lies in
0 .. 31, and the gain is interpolated linearly between the table points at
depths 128 j and 128 (j + 1). The last pair of a line of more than 3,968
samples has j = 31 and uses g\ :sub:`32`, and no pair reads past it. G lies between g\ :sub:`j` and g\ :sub:`j+1`, and the table
spans about plus and minus 96 dB.

**Byte.** With v = lambda + G - F, which lies in -98,303 .. 68,607,

   byte = clamp( (A v + 2\ :sup:`15`) >> 16, 0, 255 ),

and byte = 0 when p = 0. The product A v is exact and fits 30 bits signed. A
clamp at 0 or at 255 is normal operation and sets no flag. The displayed
range is 255 x 2\ :sup:`16` / A units, 60 dB at A = 818 and 12 dB at
A = 4,095, and F sets the level that maps to byte 0. Against the real
mapping clamp((A (1024 log2 p + G\ :sub:`real` - F)) / 2\ :sup:`16`), with
G\ :sub:`real` the exact linear interpolation of the gain table, a byte is off
by at most 0.5 + 1.61 A / 2\ :sup:`16`, which is below one LSB for every legal
setting.

**Record.** Header beat 0 bit 13 marks a B-mode line, in line and drop records
alike, and the payload word count field gives the payload size in bytes. The
payload is a byte stream: byte i occupies stream bits 8 i to 8 i + 7, so
payload beat b carries bytes 8 b to 8 b + 7, and the last payload beat is
padded with zeros. Byte c is the byte of pair c, for c = 0 .. C - 1. A
compound B-mode record follows its C bytes with the M - 1 phase words
Theta\ :sub:`1` .. Theta\ :sub:`M-1` of section 4.19, each as two bytes, low
byte first, so it carries C + 2 (M - 1) bytes. The header fields of a
compound or STA line (section 5.1) and the trailer are those of the same line
without the flag, and the trailer's saturation flag still reports a
saturation of the 18-bit chain before the detector. A B-mode record of
N = 4,096 samples at D = 2 is 2,048 bytes, 256 payload beats.

**Timing.** The bytes of a line leave the detector in the cycles in which the
words of the same line without the flag would leave it, one byte per pair,
and the two bytes of each phase word in the cycle of that word. Every count of
section 9 therefore holds for B-mode lines as it does for IQ lines.

**Errors and reset.** A B-mode line adds no error bit. A commit that breaks
its rules is refused under the BMODE cause (section 7.3). ``LINE_MODE`` bit 20,
``BMODE`` and every ``GAIN`` entry reset to 0, so the reset set fires no
B-mode line. A reset during a B-mode line ends it without a record
(section 3).

4.21 Logarithm table
--------------------

The table holds T[i] = round(1024 log2(1 + i / 32)) for i = 0 .. 32. It is a
constant of the design and is listed below.

.. table:: Logarithm table

   ==== ====== ==== ====== ==== ====== ==== ====== ==== ======
   i    T      i    T      i    T      i    T      i    T
   ==== ====== ==== ====== ==== ====== ==== ====== ==== ======
   0    0      7    292    14   536    21   745    28   929
   1    45     8    330    15   568    22   773    29   953
   2    90     9    366    16   599    23   800    30   977
   3    132    10   402    17   629    24   827    31   1001
   4    174    11   436    18   659    25   853    32   1024
   5    214    12   470    19   689    26   879
   6    254    13   504    20   717    27   904
   ==== ====== ==== ====== ==== ====== ==== ====== ==== ======

5. Records
==========

5.1 Format
----------

Every fired line yields exactly one record on the stream, a line record or a
drop record, in firing order. Beats carry 64 bits, and ``m_axis_tlast_o`` marks
the last beat of a record. A line record is two header beats, the payload and
one trailer beat. A drop record is the two header beats with the drop type and
a payload word count of 0.

The header and trailer fields are listed below. Unlisted bits are 0.

.. table:: Header and trailer

   ====== ======= ==========================================================
   Beat   Bits    Field
   ====== ======= ==========================================================
   0      3:0     record type, 1 line, 2 drop
   0      4       mode, 0 RF, 1 IQ
   0      5       Doppler line (section 4.17)
   0      6       STA line (section 4.18)
   0      7       compound line (section 4.19)
   0      11:8    zone mask of the line
   0      12      direction of the crossing, 1 reverse
   0      13      B-mode line (section 4.20)
   0      31:16   payload word count (N in RF mode, 2 N / D in IQ mode, 4 C / G for a Doppler line, 2 C + M - 1 for a compound line), or payload byte count of a B-mode line (C, or C + 2 (M - 1) for a compound B-mode line)
   0      63:32   line number
   1      23:0    encoder position of the crossing (the scan entry value)
   1      31:24   sign extension of the position, the transmit mask of an STA line, or M of a compound line
   1      63:32   timestamp
   last   7:0     overrange ring mask, bit r for ring r
   last   8       delay-range flag
   last   9       saturation flag
   last   10      PRI-late flag, a member of a Doppler line or a look of a compound line started late
   last   19:16   coded mask, bit z for a fired zone with ``CODE.CODED``
   last   23:20   paired mask, bit z for a fired zone with ``CODE.CODED`` and ``CODE.PAIR``
   last   27:24   inverted mask, bit z for a fired zone with ``CODE.INVERT``
   last   63:32   line number
   ====== ======= ==========================================================

The payload is a dense little-endian bit stream of 18-bit two's-complement
words. Word i occupies stream bits 18 i to 18 i + 17, and payload beat b
carries stream bits 64 b to 64 b + 63, so 32 words fill 9 beats. The last
payload beat is padded with zeros. In RF mode word i is output sample i, and in
IQ mode words 2 m and 2 m + 1 are I\ :sub:`m` and Q\ :sub:`m`. In a Doppler
record words 4 q to 4 q + 3 are e, R0, Re R1 and Im R1 of output cell q. In a
compound record words 2 c and 2 c + 1 are I and Q of out(c), and word
2 C + m - 1 is Theta\ :sub:`m` for m = 1 .. M - 1.

The line number counts fired lines from 0 after reset and is used by line and
drop records alike. Refused crossings take no number. The timestamp is the
value of the ``TIMESTAMP`` counter at the start of the line's first firing.

5.2 Output FIFO and drops
-------------------------

Records pass through an output FIFO of 2,048 beats. A beat occupies the FIFO
from its write until the consumer accepts it. A line is admitted when its
first payload word reaches the FIFO, and only if the FIFO then has room for the
whole record. Otherwise its drop record is written instead, the line is counted
in ``CNT_DROPPED`` and ``ERROR.DROPPED`` is set. A line is never truncated.
The scan sequencer fires a line only while the FIFO has room for a drop record,
and refuses the crossing otherwise. ``m_axis_tvalid_o`` stays high and the data
stay stable until ``m_axis_tready_i`` is seen high.

6. Scan sequencing
==================

6.1 Encoder
-----------

The encoder inputs pass through a two-stage synchronizer and a glitch filter.
With ``ENC_FILTER`` = F, a new level is accepted only after it has been
sampled on F + 1 consecutive clocks, and a shorter pulse is ignored. An
accepted level reaches the decoder exactly 16 clocks after its first sampling
edge, whatever F is, so F never changes the transmit latency.

The decoder counts in x4 mode. With the state written as {A, B}, the forward
order is 00, 10, 11, 01, 00, and each forward step adds 1 to the count and each
reverse step subtracts 1. A change of A and B in the same cycle is an illegal
transition, which leaves the count unchanged and counts in ``CNT_ILLEGAL``.
The count is a 24-bit two's-complement value.

A rising edge of the filtered index input copies the count into
``ENC_INDEX_POSITION``. With ``CTRL.INDEX_PRESET`` set, it also loads the count
from ``ENC_PRESET``. ``CMD.ENC_PRESET`` loads the count from ``ENC_PRESET`` as
well. A load disarms the scan (section 6.4). The index copy takes the count
before a step of the same cycle.

After reset the decoder adopts the filtered A, B and index levels that reach
it in cycles 1 to 32, cycle 1 being the first rising edge of ``clk_i`` with
``rst_ni`` high. An adopted level is not counted as a step or as an illegal
transition, and an adopted index edge neither copies nor loads the count. A
level first sampled at edge 16 or earlier is therefore adopted, and one first
sampled at edge 17 or later is decoded, whatever F is. Only a reset starts this
adoption. A scan enable, a load and a commit leave the decoder counting.

6.2 Crossings
-------------

The active scan table holds n = ``SCAN_CONFIG.COUNT`` strictly ascending
entries e\ :sub:`0` .. e\ :sub:`n-1`. Entry i is crossed at the step between
counts e\ :sub:`i` - 1 and e\ :sub:`i`: forward when the count steps from
e\ :sub:`i` - 1 to e\ :sub:`i`, in reverse when it steps from e\ :sub:`i` to
e\ :sub:`i` - 1. It is the same physical edge in both directions. The
sequencer keeps the number of entries at or below the count and moves it by
one at each crossing, so it never searches the table.

6.3 Direction and frames
------------------------

The sequencer keeps a direction of travel, forward after reset, and the
extreme count reached in that direction. The direction turns to reverse when
the count falls ``ENC_REVERSE`` counts below the highest count of the forward
travel, and back to forward when it rises ``ENC_REVERSE`` counts above the
lowest count of the reverse travel (a value of 0 acts as 1). Smaller back-steps
are dither and never change the direction. A load keeps the direction and makes
the loaded count the extreme.

A frame ends at a change of direction, and when the last entry in the current
direction has been crossed (e\ :sub:`n-1` forward, e\ :sub:`0` in reverse)
while the scan is armed.
A sweep is the travel between two changes of direction.

6.4 Arming
----------

After reset, when scanning is enabled, after a load of the count and after a
commit that swapped the scan table, the position in the table is unknown and
the scan is disarmed. A commit that changes ``SCAN_CONFIG.COUNT`` disarms the
scan as a swap does. For a commit decided in cycle D (section 6.6), the
crossing of the step decided in D is the first to see the scan disarmed, and
the scan can arm again no earlier than cycle D + 8, because the new end entries
must be read first. After a write with its last access cycle in W
(section 8.1), it can arm from cycle W + 1 if the write sets
``CTRL.SCAN_ENABLE``, and from cycle W + 4 if it writes 1 to ``CMD.ENC_PRESET``.
``STATUS.SCAN_ARMED`` reads 1 from the cycle after the arming, that is from
D + 9 after a commit, and a load to a count outside the table leaves it set.

A disarmed scan fires nothing. It arms in the first cycle in which the count is
below e\ :sub:`0` or at or above e\ :sub:`n-1`, which is D + 1 for the count of
a step decided in D. The crossing of the step decided in the cycle before the
arming neither fires nor ends a frame. From then on lines fire once the sweep
enters the table from its end. Arming counts every entry as a candidate of the
current sweep if the count stands beyond the table in the direction of travel,
and none otherwise. Disabling scanning disarms the scan. A table with no
entries never fires.

6.5 Firing and refusal
----------------------

The crossing of a step decided in D (section 6.6) is a candidate when scanning
is enabled in D + 1, the scan is armed, the crossing is in the current
direction of travel, it is forward or ``SCAN_CONFIG.BIDIRECTIONAL`` is set, and
the entry lies beyond every entry that has been a candidate in the current
sweep, in the direction of travel. A dithering encoder therefore fires each
entry at most once per sweep. A candidate is refused when a line is in flight,
when fewer than ``LINE_MIN_PERIOD`` cycles separate the decision of its step
from that of the previous fired line, or when the output FIFO has no room for a
drop record. The line state and the FIFO room are those of the decision cycle. A
refused candidate fires nothing, yields no record, counts in ``CNT_REFUSED``
and sets ``ERROR.REFUSED``. Any other candidate fires a line.

6.6 Order within one step
-------------------------

Each count step is decided in one cycle D, 19 cycles after the first edge
that samples its encoder level (section 9), and at most one step is decided in
a cycle. The step is evaluated in this order:

1. the direction after the step applies, which may end a frame;
2. an armed commit that is ready is applied if a frame has ended since the last
   fired line and no line is in flight (section 7.2);
3. the crossing, if any, is evaluated with the configuration now active, and a
   commit of step 2 that swaps the scan table or changes ``SCAN_CONFIG.COUNT``
   disarms the scan first;
4. a crossing of the last entry in the current direction ends the frame.

A crossing at a reversal therefore belongs to the new configuration. For the
step decided in D, a line is in flight if a step decided before D fired it and
its line done is not before D. The commit decision of step 2 is also made in a
cycle without a step.

The decoder takes the step in D - 2, and a count load taken in the same cycle
wins over it. Such a load comes from a ``CMD.ENC_PRESET`` write with its last
access cycle in D - 3, or from an index edge decided in D with the
``CTRL.INDEX_PRESET`` and ``ENC_PRESET`` of D - 2. The direction is updated in
D - 1 with the ``ENC_REVERSE`` of that cycle. The cycles around a decision in D
are given below. A read shows an event when its first access cycle
(section 8.1) is at or after the cycle given.

.. table:: Cycles around a decision in D

   ========= ====================================================================
   Cycle     Event
   ========= ====================================================================
   D - 1     ``ENC_POSITION`` shows the step
   D         step and commit decided, with the line state and FIFO room of D,
             ``STATUS.REVERSE`` shows the step, ``CNT_ILLEGAL`` and
             ``ERROR.ILLEGAL`` show an illegal transition decided in D
   D + 1     first cycle in which a line fired in D counts as in flight
   D + 2     committed set in effect, ``STATUS.ARMED`` clear, refill of a swap started
   D + 3     first firing of a line fired in D starts, ``LINE_NUMBER`` counts it,
             ``CNT_REFUSED`` and ``ERROR.REFUSED`` show a refused candidate
   D + 4     ``STATUS.IN_FLIGHT`` set for a line fired in D, ``CNT_FIRED`` counts it
   D + 7     C\ :sub:`T0` of the first firing
   D + 8     earliest arming after a commit that swapped or changed the count
   ========= ====================================================================

7. Configuration and commit
===========================

7.1 Shadow and active sets
--------------------------

Every register from ``LINE_SAMPLES`` up, and every table, is written to a
shadow copy, which is what a read returns. The units use the active copy. The
scan table is kept in two SRAM halves, one active and one shadow. The other
registers act at once.

7.2 Commit
----------

A write of 1 to ``CMD.COMMIT`` arms a commit, and ``STATUS.ARMED`` is set from
the cycle after the write takes effect (section 8.1). From then until it is
applied or refused, every shadow write is answered with PSLVERR and has no
effect (``ERROR.LOCKED`` is set), so the set that is applied is exactly the set
that was committed. A write counts as a shadow write while armed when the
commit is armed in its first access cycle. A write to ``CMD.COMMIT`` while a
commit is armed has no effect and no error.

The armed set is first checked and its derived values (the ramp increments
floor(32768 / L) of the rings and zones) are computed. The check starts in the
cycle after ``STATUS.ARMED`` is set, or in the cycle after ``STATUS.REFILL``
clears if a refill runs, and it ends at most 1,024 cycles later. APB accesses
to the scan table take precedence over the reads of the check, so they keep
their wait states of section 8.1. An invalid set is refused. ``ERROR.CONFIG``
is then set, ``CONFIG_CAUSE`` shows every failed check, the commit is disarmed
and the active set is unchanged. ``STATUS.ARMED`` clears in the cycle in which
``CONFIG_CAUSE`` takes the causes, and ``ERROR.CONFIG`` is set in the next. A
valid set is ready.

A ready set is applied by a decision in cycle D, the first cycle in which the
set is ready, no line is in flight and, with scanning enabled, a frame has
ended since the last fired line, so a frame is never split. The decision does
not wait for a step, so with scanning disabled, or with the encoder standing
after a frame end, a ready set is applied at once. Each commit is applied by
exactly one decision. Disabling scanning stops new crossings only, and a line
in flight completes with the set it started with. After reset no line has
fired, so a ready commit is applied without waiting for a frame end.

All active values change together and are in effect from cycle D + 2, and the
crossing of the step decided in D already uses them (section 6.6).
``STATUS.ARMED`` clears in D + 2. The scan halves swap only if a scan entry was
written since the previous commit. After a swap the new shadow half is
refilled from the active half in the background. ``STATUS.REFILL`` is set from
D + 2 for 513 cycles plus one for each sequencer read in that time. A scan-table
access whose first access cycle falls in the refill is held with ``pready_o``
low until the refill ends, and one whose first access cycle is before D + 2
completes with its normal wait states, a read returning the committed entry. A
commit that is armed during a refill waits for it to end before its check
starts. ``STATUS.BUSY`` is set while a commit is armed or a refill runs, so it
stays set from the arm through the end of the refill.

7.3 Checks
----------

A commit is refused for each cause below, and ``CONFIG_CAUSE`` shows each one
that fails.

.. table:: Commit checks

   ============ ====================================================================================
   Cause        Refused when
   ============ ====================================================================================
   EMPTY_MASK   ``LINE_ZONE_MASK`` is 0
   ZONE_ORDER   a fired zone after the first has S = 0, S >= N, or S not above the previous fired zone's S (the first fired zone counts as S = 0)
   OVERLAP      a fired zone after the second has S < S\ :sub:`prev` + B\ :sub:`prev` of the zone fired before it
   LENGTH       N < 64, N > 4096, or N not a multiple of 16
   MODE         decimation code 3 in IQ mode
   SCAN         ``SCAN_CONFIG.COUNT`` > 512, or entries 0 .. count - 1 not strictly ascending
   GEOMETRY     a ring of the build outside the legal geometry of section 4.5
   CODE         a fired zone with ``CODE.CODED`` has ``CHIPS`` or ``CHIP_LEN`` outside 1 .. 16, or chip code 10 among chips 0 .. n - 1 of ``CODE_A``, or of ``CODE_B`` when ``CODE.PAIR`` is set, or has ``CODE.INVERT`` set as well
   DOPPLER      ``LINE_MODE.DOPPLER`` is set and the mode is RF, or D = 2, or C = N / D > 512, or C is not a multiple of G, or M < K + 2, or M > 16 (with decimation code 3 the MODE cause applies and the rules on C are not checked)
   STA          ``LINE_MODE.STA`` is set and ``LINE_STA.MASK`` is 0, or ``LINE_ZONE_MASK`` has other than one bit set, or a zone of the mask has ``CODE.CODED``, ``CODE.PAIR`` or ``CODE.INVERT`` set, or ``LINE_MODE.DOPPLER`` is set
   COMPOUND     ``LINE_MODE.COMPOUND`` is set and the mode is RF, or D = 2, or M < 2, or M > 16, or W\ :sub:`1` <= W\ :sub:`0`, or W\ :sub:`1` > C = N / D, or h > 5, or ``LINE_MODE.DOPPLER`` or ``LINE_MODE.STA`` is set (with decimation code 3 the MODE cause applies and the rule on C is not checked)
   BMODE        ``LINE_MODE.BMODE`` is set and the mode is RF, or ``LINE_MODE.DOPPLER`` is set
   ============ ====================================================================================

8. Registers
============

8.1 Access rules
----------------

Registers are 32 bits wide at word addresses. ``pstrb_i`` selects the bytes
that a write changes, and unused bits read as 0. Software must write unused
bits as 0, because a later release can give them a function (bit 12 of
LINE_MODE, unused before release 1.4, selects an STA line). An access to an unmapped
address, a write to a read-only register and a shadow write while a commit is
armed complete with PSLVERR and no effect. Reads of write-only registers
return 0. Ring, deskew and ``TP_ERRORS`` entries of rings the build does not
have, and transmit delays of those rings, are unmapped.

The slave registers the address, direction and strobes in the setup phase and
decodes them in the first access cycle, so no path runs from an APB input
through the decode. The number of wait states (access cycles with
``pready_o`` low) of each access type is given below. PSLVERR, when it is
given, comes with ``pready_o`` after the same wait.

A register write takes effect at the edge that ends its last access cycle, the
cycle in which ``pready_o`` is high. A read returns the value that the register
holds in the first access cycle, and a scan-table read the entry held in its
first access cycle that is not held by a refill. A transfer whose setup phase
or first access cycle falls in reset is taken up in its first access cycle
after the release as if that cycle were its setup phase, so it completes
normally with one more wait state than the table below gives.

.. table:: Wait states

   ======================================================= ===========
   Access                                                  Wait states
   ======================================================= ===========
   Register, table other than the scan table, or unmapped  exactly 1
   Scan table, no refill running                           exactly 2
   Scan table during a refill                              held until the refill ends, then 2
   ======================================================= ===========

8.2 Map
-------

The register map is given below. Access types are RW (read and write), RO,
WO, W1C (write 1 to clear) and SH (shadowed, read returns the shadow).

.. table:: Register map

   ========== =================== ====== ============================================================
   Offset     Name                Access Fields
   ========== =================== ====== ============================================================
   0x0000     ID                  RO     0x414C4246
   0x0004     BUILD               RO     3:0 rings, 7:4 SPC, 23:20 major and 19:16 minor version (1.6)
   0x0008     CTRL                RW     0 SCAN_ENABLE, 1 INDEX_PRESET, 2 TP_ENABLE
   0x000C     CMD                 WO     0 COMMIT, 1 ENC_PRESET
   0x0010     STATUS              RO     0 BUSY, 1 ARMED, 2 REFILL, 3 IN_FLIGHT, 4 SCAN_ARMED, 5 REVERSE
   0x0014     ERROR               W1C    0 CONFIG, 1 DELAY_RANGE, 2 OVERRANGE, 3 SATURATION,
                                         4 TP_MISMATCH, 5 ILLEGAL, 6 REFUSED, 7 DROPPED, 8 LOCKED,
                                         9 FOCUS, 10 PRI_LATE
   0x0018     IRQ_ENABLE          RW     10:0, one bit for each ERROR bit
   0x001C     CONFIG_CAUSE        RO     0 EMPTY_MASK, 1 ZONE_ORDER, 2 OVERLAP, 3 LENGTH, 4 MODE,
                                         5 SCAN, 6 GEOMETRY, 7 CODE, 8 DOPPLER, 9 STA, 10 COMPOUND,
                                         11 BMODE
   0x0020     ENC_POSITION        RO     31:0 count, sign-extended
   0x0024     ENC_PRESET          RW     23:0
   0x0028     ENC_INDEX_POSITION  RO     31:0 count at the last index edge, sign-extended
   0x002C     ENC_FILTER          RW     3:0
   0x0030     ENC_REVERSE         RW     7:0
   0x0034     TIMESTAMP           RO     31:0 cycles since reset, wrapping (0 in the first cycle after reset)
   0x0038     LINE_NUMBER         RO     31:0 number of the next line
   0x0040     CNT_FIRED           RO     31:0
   0x0044     CNT_REFUSED         RO     31:0
   0x0048     CNT_DROPPED         RO     31:0
   0x004C     CNT_OVERRANGE       RO     31:0
   0x0050     CNT_ILLEGAL         RO     31:0
   0x0054     CNT_CLEAR           WO     0 FIRED, 1 REFUSED, 2 DROPPED, 3 OVERRANGE, 4 ILLEGAL, 5 TP
   0x0060+4r  TP_ERRORS[r]        RO     15:0
   0x0100     LINE_SAMPLES        SH     12:0 N
   0x0104     LINE_MODE           SH     0 mode (1 IQ), 5:4 decimation (0 by 2, 1 by 4, 2 by 8), 8 DOPPLER, 12 STA, 16 COMPOUND, 20 BMODE
   0x0108     LINE_NCO            SH     15:0
   0x010C     LINE_ZONE_MASK      SH     3:0
   0x0110     LINE_MIN_PERIOD     SH     19:0 cycles
   0x0114     LINE_DEAD_TIME      SH     15:0 cycles
   0x0118     LINE_BLANK_GUARD    SH     7:0 samples
   0x011C     SCAN_CONFIG         SH     9:0 COUNT, 16 BIDIRECTIONAL
   0x0120     DOPPLER_CONFIG      SH     4:0 ENSEMBLE (M), 9:8 GATE (G = 1 << GATE), 13:12 WALL (K)
   0x0124     DOPPLER_PRI         SH     19:0 T, cycles
   0x0128+4j  DOPPLER_TAP[j]      SH     15:0 h\ :sub:`j`, two's complement Q2.14, j = 0 .. 3
   0x0138     LINE_STA            SH     7:0 MASK, bit t for ring t of the build, 9:8 SHIFT (h)
   0x013C     COMPOUND            SH     9:0 W0, 26:16 W1, 30:28 SHIFT (h), 31 ROTATE_OFF
   0x0140+4r  DESKEW[r]           SH     4:0 samples
   0x0160     BMODE               SH     11:0 SLOPE (A), 31:16 FLOOR (F)
   0x0200+16r RING[r].RHO_SQ      SH     23:0
   +0x4       RING[r].SAG         SH     15:0, two's complement
   +0x8       RING[r].JOIN        SH     11:0 join_depth
   +0xC       RING[r].RAMP        SH     11:0 ramp_len
   0x0300+64z ZONE[z].PATTERN     SH     2:0
   +0x04      ZONE[z].START       SH     11:0 start_depth
   +0x08      ZONE[z].BLEND       SH     11:0 blend_len
   +0x0C      ZONE[z].RX_ORIGIN   SH     11:0 samples
   +0x10      ZONE[z].CODE        SH     0 CODED, 1 PAIR, 2 INVERT, 8:4 CHIPS (n), 16:12 CHIP_LEN (L), 27:24 SHIFT
   +0x14      ZONE[z].CODE_A      SH     31:0, code of chip j in bits 2 j + 1 : 2 j
   +0x18      ZONE[z].CODE_B      SH     31:0, code of chip j in bits 2 j + 1 : 2 j
   +0x20+4r   ZONE[z].TX_DELAY[r] SH     9:0 samples
   0x0400+32p PATTERN[p].LENGTH   SH     6:0, 0 to 64
   +0x10+4w   PATTERN[p].CODE[w]  SH     31:0, code of sample 16 w + i in bits 2 i + 1 : 2 i
   0x0500     CHIP[z][t]          SH     15:0 at 0x0500 + 64 z + 4 t, two's complement
   0x0600     GAIN[j]             SH     15:0 at 0x0600 + 4 j, j = 0 .. 32, two's complement
   0x1000     FIR[b][p][t]        SH     15:0 at 0x1000 + 4 (128 b + 8 p + t)
   0x2000     SCAN[i]             SH     23:0 at 0x2000 + 4 i, two's complement
   ========== =================== ====== ============================================================

A pattern length above 64 is stored as written and plays 64 samples.

8.3 Counters and flags
----------------------

The counters saturate at their maximum. An event falls in the cycle before the
first in which a read shows it (section 6.6). A write of 1 to a ``CNT_CLEAR``
bit clears that counter (bit TP clears every ``TP_ERRORS`` entry) in the last
access cycle of the write (section 8.1). An event in that cycle is counted
after the clear, so the counter reads 1, and an event in an earlier cycle of
the transfer is cleared. The ``ERROR`` bits are sticky until written with 1,
and an event in the last access cycle of that write leaves the bit set.
``CONFIG_CAUSE`` holds the causes of the last refused commit until the next
commit is armed. ``irq_o`` is high while any ``ERROR`` bit is set whose
``IRQ_ENABLE`` bit is set.

8.4 Ramp test pattern
---------------------

With ``CTRL.TP_ENABLE`` set, the front end sends a ramp on every ring, each
sample one above the previous sample modulo 4,096, in pin order and across
words. The first word sampled with ``CTRL.TP_ENABLE`` set is not checked. From
the next word on, the checker compares every sample with its predecessor, and a
word of ring r with any mismatch adds 1 to
``TP_ERRORS[r]`` and sets ``ERROR.TP_MISMATCH``. The deskew and the
acquisition are not involved.

9. Timing counts
================

The counts below fix when things happen. Nothing but a reset changes them:
stream stalls, APB traffic, commits, refusals and every register setting,
the encoder filter included, leave them as they are. The one exception is the
coded flag of a firing, which adds the compressor's lead to that firing's
output words, so a line's output latency is set by whether its last firing is
coded. It never varies between lines of one configuration. Cycle numbers count rising
edges of ``clk_i``.

.. table:: Timing counts

   ======================== ======================================================= ===================
   Count                    From, to                                                Cycles
   ======================== ======================================================= ===================
   Transmit latency         first edge that samples an encoder level that makes a   26
                            fired crossing, to C\ :sub:`T0` of the line
   Step decision            first edge that samples an encoder level, to the        19
                            decision D of its step (section 6.6)
   Commit in effect         decision D of a commit, to the first cycle in which     2
                            the committed set is in effect
   Firing to T0             start of a firing, to its C\ :sub:`T0`                  4
   Acquisition latency      C\ :sub:`T0` + floor(``rx_origin`` / SPC), to           LARGE 10, SMALL 15
                            acquisition word 0 at the delay memory
   Delay lead               acquisition word 0, to the delays of output word 0      LARGE 64, SMALL 130
   Receive chain            delays of output word w, to output word w at the        23
                            blender output, uncoded firing
   Compressor lead          output word w at the blender output, coded firing       LARGE 80, SMALL 144
                            against an uncoded firing (256 / SPC + 16)
   IQ pair latency          line word that holds sample m D + 4 D - 1, to pair m    13
                            at the Doppler processor
   Member spacing           first firing of member 0 of a Doppler or compound       m T
                            line, to the first firing of member m, unless a
                            member is late
   Doppler latency          last IQ pair of output cell q at the Doppler            24
                            processor, to the first payload word of cell q at the
                            processor's output
   Next firing              last output word of a firing, to the start of the       ``LINE_DEAD_TIME`` + 1
                            next firing of the line
   RF latency               line word w at the blender output, to word w at the     2
                            Doppler processor (RF line)
   IQ tail                  last line word at the blender output, to the last IQ    14 + floor((3 D - 1) / SPC)
                            pair at the Doppler processor
   Compound latency         last IQ pair of the last look of a compound line at     64
                            the Doppler processor, to the first payload word at
                            the processor's output
   Detector latency         payload word at the Doppler processor's output, to      16
                            that word, or its byte on a B-mode line, at the line
                            packer (every line)
   Line done                last payload word of a record at the line packer, to    4
                            line done
   ======================== ======================================================= ===================

Output word w of an uncoded firing therefore leaves the blender in cycle
C\ :sub:`T0` + floor(``rx_origin`` / SPC) + 97 + w in the large build and
C\ :sub:`T0` + floor(``rx_origin`` / SPC) + 168 + w in the small build, and
output word w of a coded firing in cycle
C\ :sub:`T0` + floor(``rx_origin`` / SPC) + 177 + w in the large build and
C\ :sub:`T0` + floor(``rx_origin`` / SPC) + 312 + w in the small build. The
delays and beam words of a coded firing keep the uncoded timing for all W
beam words. The
transmit latency is the same for forward and reverse crossings. Every firing of an STA line has the counts of an uncoded firing, and its
delays reach the delay memory at the delay lead above. Every member of
a Doppler line keeps the counts of its firings, so C\ :sub:`T0` of member m is
m T cycles after that of member 0 when no member is late (section 4.17). In
the small build the four words of a Doppler output cell reach the line packer
two at a time in two consecutive cycles, and in the large build in one.
A line that is neither a Doppler nor a compound line passes the Doppler
processor in the cycle in which it arrives, so its words are at the
processor's output in the cycle they reach it. Every record then passes the
B-mode detector (section 4.20) with the detector latency, whether its line is
a B-mode line or not, so no register setting changes the counts below.

Let L be the cycle in which the last output word of a line's last firing
leaves the blender. Line done then falls in cycle L + 22 for an RF line and in
cycle L + 34 + floor((3 D - 1) / SPC) for an IQ line, B-mode lines included.
For a Doppler line it
falls in cycle P + 44 in the large build and P + 45 in the small build, where
P is the cycle in which the last IQ pair of the last member reaches the Doppler
processor. For a compound line it falls in cycle
P + 83 + C + ceil((M - 1) / 2), with P the same cycle for its last look
(section 4.19). A line is in flight through the cycle of its line done
(section 4.2), so a crossing whose step is decided in that cycle is refused,
and one decided in the next cycle can fire.

10. Reset values
================

Every register resets to 0 except those below. The FIR coefficients, ring,
zone, code, chip-filter, pattern, gain and scan tables reset to 0 in both copies.
The reset set is therefore valid, every zone is uncoded and not inverted, and a line fired
with it transmits nothing. The scan table halves are
cleared in the 512 cycles after reset, during which ``STATUS.REFILL`` is set and
scan-table accesses are held.

.. table:: Non-zero reset values

   ==================== ===========
   Register             Value
   ==================== ===========
   ID                   0x414C4246
   BUILD                per build
   LINE_SAMPLES         1024
   LINE_ZONE_MASK       0x1
   ENC_REVERSE          1
   ==================== ===========

11. Errors
==========

Each error case has one outcome, listed below.

.. table:: Error outcomes

   =================================================================== ================================================
   Case                                                                Outcome
   =================================================================== ================================================
   APB access to an unmapped or read-only address                      PSLVERR, no effect
   Shadow write while a commit is armed                                PSLVERR, no effect, ERROR.LOCKED
   Crossing too early, during a line or without room for a drop record refused, CNT_REFUSED, ERROR.REFUSED, no record
   Consumer too slow for a whole line                                  drop record, CNT_DROPPED, ERROR.DROPPED
   ADC overrange                                                       trailer mask, CNT_OVERRANGE, ERROR.OVERRANGE
   Delay clamped where weighted (section 4.6)                          trailer flag, ERROR.DELAY_RANGE
   Ramp test pattern mismatch                                          TP_ERRORS[r], ERROR.TP_MISMATCH
   Illegal encoder transition                                          count unchanged, CNT_ILLEGAL, ERROR.ILLEGAL
   Invalid configuration at commit                                     refused, CONFIG_CAUSE, ERROR.CONFIG
   FIR, sum, compressor, blend or compound output overflow             saturation, trailer flag, ERROR.SATURATION
   Focus-law correction window left                                    lane held to the anchor, ERROR.FOCUS
   Doppler member or compound look due before the previous ends        member or look starts late, trailer flag, ERROR.PRI_LATE
   =================================================================== ================================================

12. Requests that meet
======================

Where two requests meet on one register or resource, the outcome is fixed as
below.

.. table:: Concurrent requests

   ================================================ ==========================================================
   Case                                             Outcome
   ================================================ ==========================================================
   Shadow write while a commit is armed             refused with PSLVERR, the armed set is applied unchanged
   Second ``CMD.COMMIT`` while armed                no effect, no error
   Commit armed while a line is in flight           applied by the first decision after its line done, if a frame has ended since the line fired
   Commit armed during a scan refill                check starts when the refill ends
   Frame end and crossing in the same step          the commit is applied first, the crossing uses the new set
   Scan-table access during a refill                held with ``pready_o`` low until the refill ends
   Shadow write around an apply decided in D        refused with PSLVERR if its first access cycle is D + 1 or earlier
   ``CMD.COMMIT`` around an apply decided in D      no effect if its first access cycle is D or earlier, arms a new commit if D + 1 or later
   Scan-table access around a swap decided in D     held until the refill ends if its first access cycle is D + 2 or later
   Counter event in the last access cycle of clear  counter reads 1
   Error event in the last access cycle of W1C      bit stays set
   Transfer with its setup phase in reset           taken up after the release, one more wait state
   Index edge and ``CMD.ENC_PRESET`` in one cycle   the count is loaded from ``ENC_PRESET`` once
   Step decided in D and a count load in D - 2      the load wins and the step is lost
   ``ENC_FILTER`` written during a scan             takes effect at once, latency unchanged
   ================================================ ==========================================================
