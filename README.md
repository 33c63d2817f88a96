# Alaotra-BF

Alaotra-BF is the digital transmit and receive beamformer of a 20 to 50 MHz
annular-array skin-imaging probe. It fires lines at encoder positions, drives
tri-level pulsers per ring, focuses the echoes dynamically at 1/16-sample
resolution, compresses coded transmissions, sums inverted pulse pairs for tissue harmonic
imaging, blends up to four transmit zones, fires Doppler ensembles with a
slow-time wall filter and autocorrelation per depth cell, focuses synthetic
transmit aperture lines in both directions after the fact, compounds several
looks of one line after correcting their phase drift, detects B-mode lines on
chip with a depth gain and log compression to one byte per pair, and streams
each line as a record on a 64-bit AXI4-Stream. It is written in
synthesizable SystemVerilog for one 64 MHz clock and the IHP SG13G2 130 nm kit.
This revision is release 1.6 of the block, which the BUILD register reports.

## 1. Block diagram

```
 encoder A/B/I ──► scan sequencer ──► firing descriptor ───────────────┐
                        │                                              │
 APB4 ◄──► register file and shadow tables (commit at frame end)       │
                                                                       ▼
            transmit generator ──► pulser words (SPC x tri-level per ring)
 ADC words ──► ADC ingest ──► delay memory ──► FIR bank ──► apodization
 (SPC per ring)  deskew,        512 samples     8 taps x     and ring sum
                 blanking       per ring        16 phases        │
                                   ▲                             ▼
                      focus-law engine                   pulse compressor
                      (square-root recurrence,           (chip filter, code
                       two-way law of STA firings)        correlator, bypass)
                                                                 │
                                                                 ▼
                                                           zone blender
                                                           (line buffer,
                                                            STA accumulation)
                                                                 │
                                 IQ demodulator (RF bypass) ◄────┘
                                          │
                                          ▼
                                 Doppler processor (wall filter, R0 and R1
                                 per cell; compound looks: phase estimate,
                                 rotation and sum; bypass for other lines)
                                          │
                                          ▼
                                 B-mode detector (power, log, depth gain,
                                 byte per pair; fixed delay for other lines)
                                          │
                                          ▼
                                 line packer, output FIFO ──► AXI4-Stream
```

## 2. Builds

The two builds are given below.

| Build | Rings | Samples per clock | Sample rate |
| --- | --- | --- | --- |
| LARGE | 8 | 4 | 256 MS/s |
| SMALL | 5 | 2 | 128 MS/s |

The build is chosen by the `BUILD` parameter of `alb_top`.

## 3. Features

- Position-triggered line firing from a 512-entry scan table, forward or
  bidirectional, with quadrature decoding, a padded glitch filter, reversal
  hysteresis and refusal of early lines.
- Tri-level pulse patterns per zone with per-ring transmit delays at
  one-sample resolution.
- Coded excitation per zone: up to 16 tri-level chips of 1 to 16 samples,
  compressed on chip by a 16-tap chip filter and a code correlator after
  dynamic focus, and complementary pairs (code A then code B) summed in the
  line buffer. Uncoded zones keep the samples and timing of release 1.0.
- Pulse-inversion harmonic imaging per zone: an inverted pair (shot A, then
  shot B with every pulse inverted) summed in the line buffer, so the linear
  echo cancels and the second harmonic of the tissue adds. Zones without the
  flag keep the samples and timing of release 1.1.
- Doppler ensembles: a line fires 2 to 16 members at a pulse repetition
  interval of up to 2^20 cycles, and a Doppler processor runs a wall filter of
  1 to 4 taps over each depth cell's IQ samples, sums the lag-0 and lag-1
  autocorrelations exactly, gates 1 to 8 cells and sends R0 and R1 in block
  floating point, four words per output cell. Lines without the flag keep the
  samples and timing of release 1.2, apart from the IQ pair latency, which
  grew by one cycle when the mixer product was split over two stages.
- Synthetic transmit aperture lines: one firing per ring of a transmit mask,
  ring t alone, each received on every ring and focused at every output
  sample with the two-way delay of its transmitting and receiving rings,
  weighted by the transmitting ring's ramp and summed in the line buffer with
  an output shift of 0 to 3 bits. Lines without the flag keep their samples,
  and their timing counts are those of release 1.3.
- Motion-compensated compound lines: a line fires 2 to 16 looks at the
  Doppler interval, and the Doppler processor estimates the phase drift
  between consecutive looks over a window of depth cells, rotates every look
  back onto the first with a bit-exact CORDIC phasor, sums the looks exactly
  and streams the IQ line with an output shift of 0 to 5 bits, followed by the
  applied phase of every look. Lines without the flag keep their samples and
  timing counts.
- B-mode lines: every IQ pair of an ordinary, zoned, coded, inverted, STA or
  compound line is detected on chip. Its exact power is taken to a
  logarithm by a 32-segment table with one interpolation step, a depth gain
  interpolated from 33 table points is added, and a slope and floor map the
  result to one byte, so a line of 4,096 samples at D = 2 needs 256 payload
  beats instead of 1,152. Every record passes the detector's 16 stages, so
  lines without the flag keep their samples, and every record and line done
  is 16 cycles later than in release 1.5 for every line mode.
- Per-ring deskew, transmit blanking and overrange collection.
- Exact dynamic receive focus on every sample from a square-root recurrence
  with periodic exact anchors.
- Polyphase fractional-delay FIR, 8 taps by 16 phases, four banks.
- Dynamic apodization ramps and ring summation rounded to 18 bits.
- Up to four transmit zones blended with linear crossfades.
- Records with header, densely packed 18-bit payload (bytes on B-mode lines)
  and trailer, and whole-line drops under backpressure.
- APB4 register file with shadow tables and checked, atomic commit at frame
  boundaries.
- Registered APB4 decode with a fixed number of wait states for each access
  type, and registered commit handshake between the register file and the
  sequencer.

## 4. Measured results

The figures below were measured on the RTL of this revision, each by the make
target named with it. The targets are the requirements' figures.

| Figure | Target | LARGE | SMALL | Make target |
| --- | --- | --- | --- | --- |
| Applied delay equal to the exact law of the interface specification (section 4.5) on the programmed `rho_sq` and `sag`, 24 random legal geometries with coded firings whose look-ahead reaches sample 4,351, and the receive firings between STA firings | >= 99.9%, never > 1 phase step off | 100.0000% of 3,219,872 samples (105,504 past sample 4,095), 0 steps | 100.0000% of 1,853,406 samples (69,612 past sample 4,095), 0 steps | `make delay-accuracy` |
| STA delay equal to the exact two-way delay of the programmed `rho_sq` and `sag` rounded once, 24 random geometries inside the far-field condition, every ring transmitting | >= 99.9%, never > 1 phase step off | 99.9993% of 5,194,624 samples, at most 1 step (99.9993% of 6,540,864 with 6 geometries past the condition) | 99.9995% of 2,068,400 samples, at most 1 step (99.9991% of 2,583,892) | `make delay-accuracy` |
| Receive delay equal to the delay of the real geometry rounded to 1/16 sample, 24 random spherically curved arrays (ring radius 64 + p r + u samples, curvature radius 600 to 2,000 samples), k = 0 to 4,095 on every ring | >= 99.9%, never > 1 phase step off | 79.8655% of 786,432 samples, at most 1 step (missed, known issue) | 82.5677% of 491,520 samples, at most 1 step (missed, known issue) | `make delay-accuracy` |
| STA delay equal to the two-way delay of the real geometry rounded once, the same 24 arrays, every ring transmitting, every pair of rings | >= 99.9%, never > 1 phase step off | 69.1671% of 6,291,456 samples, at most 1 step (missed, known issue) | 73.2384% of 2,457,600 samples, at most 1 step (missed, known issue) | `make delay-accuracy` |
| RF error against the float delay-and-sum, 8 random legal geometries with joins and ramps inside 4,096-sample lines, full-scale tones 0.03 to 0.3 fs | < -66 dBFS RMS | worst -105.5 dBFS over 40 lines | worst -106.3 dBFS over 40 lines | `make accuracy` |
| Compressed RF error against the float model with the same chips and chip filters, 6 geometries x 4 codes (Barker-13, Golay pairs, random codes and pairs), and 12 coded and paired lines peaking within 1 dB of full scale | < -66 dBFS RMS | worst -77.6 dBFS over 36 lines, near-full-scale lines at -0.25 dB peak, none clipped | worst -85.4 dBFS over 36 lines, near-full-scale lines at -0.25 dB peak, none clipped | `make accuracy` |
| Summed RF error of inverted lines in the harmonic band against the float model of the two shots, harmonic-band bank, 6 geometries x 2 targets (linear, harmonic) | < -66 dBFS RMS | worst -108.7 dBFS, linear residual 0 to 2 LSB (bound 0 to 5) | worst -109.6 dBFS, linear residual 0 to 2 LSB (bound 0 to 3) | `make accuracy` |
| RF error of STA lines against the float model of the summed firings, 4 geometries x 6 masks (every ring, alternate rings, the outermost ring, random sparse masks), the last line of each geometry coherent towards full scale at the smallest shift that cannot saturate | < -66 dBFS RMS | worst -97.7 dBFS over 24 lines, coherent lines at -0.30 dB of full scale | worst -98.1 dBFS over 24 lines, coherent lines at -2.47 dB of full scale (h = 2) | `make accuracy` |
| Encoder edge to T0 over 10,000 lines, both directions, random stalls and APB traffic | one cycle count, zero variation | 26 cycles on 5,008 forward and 4,992 reverse lines, 0 variation | 26 cycles on 5,008 forward and 4,992 reverse lines, 0 variation | `make latency` |
| Encoder edge to T0 and output latency over 10,000 lines with coded and uncoded last zones, 200 configurations, random stalls and APB traffic | each documented count, zero variation | T0 26 cycles on all lines, first record beat 119 cycles (uncoded) and 199 cycles (coded) after C_T0 + floor(rx_origin / SPC) of the last firing, 0 variation | T0 26 cycles on all lines, first record beat 190 cycles (uncoded) and 334 cycles (coded), 0 variation | `make latency` |
| Encoder edge to T0 and output latency over 10,000 lines with inverted zones, 200 configurations, random stalls and APB traffic | each documented count, zero variation | T0 26 cycles, first record beat 119 cycles (plain or inverted last zone) and 199 cycles (coded), 0 variation | T0 26 cycles, first record beat 190 and 334 cycles, 0 variation | `make latency` |
| 32 kHz line rate, 4,096-sample lines, 60% random ready | no lost samples | 0 refused, 0 dropped, line in flight 1,215 cycles at `rx_origin` 272 | 8 of 16 crossings refused, line in flight 2,322 cycles at `rx_origin` 162, that is 2,241 + floor(162 / 2) (known issue) | `make line-rate` |
| Best line rate of a coded line and of a coded pair line, 4,096-sample lines, 60% random ready | reported | Barker-13 line 1,227 cycles in flight (52.2 kHz), Golay-16 pair line 2,430 cycles (26.3 kHz), 0 dropped | Barker-13 line 2,385 cycles (26.8 kHz), Golay-16 pair line 4,749 cycles (13.5 kHz), 0 dropped | `make line-rate` |
| Best line rate of a plain inverted line, 4,096-sample lines, 60% random ready | reported | 2,271 cycles in flight (28.2 kHz), 0 dropped | 4,461 cycles (14.3 kHz), 0 dropped | `make line-rate` |
| Harmonic-band FIR bank (least squares, Q1.15) against the ideal delay | reported, no figure in the requirements | worst -32.4 dB over 0.23 to 0.39 fs, -4.2 dB over 0.39 to 0.47 fs | same bank | `make harmonic` |
| Fundamental cancellation of an inverted point target, two-way echo of every ring, still and with lateral motion between shots of W/17, W/8 and W/4 (W the receive beam width) | reported, no figure in the requirements | W 7.63 samples; still -85.2 dB; on axis -40.3 / -27.1 / -15.7 dB; half a beam off axis -16.5 / -10.4 / -5.4 dB (-20 dB at W/18.0); harmonic peak -25.0 dBFS, 0.10 samples from the target | W 7.91 samples; still -80.6 dB; on axis -39.3 / -26.9 / -15.5 dB; half a beam off axis -16.7 / -10.7 / -5.8 dB (-20 dB at W/18.0); harmonic peak -29.2 dBFS, 0.08 samples from the target | `make harmonic` |
| Point-target peak sidelobe, Golay-16 pair with 4-sample chips at depths 1,000 / 2,000 / 3,000, two-way echo of every ring, transmit focused at each depth | reported, no figure in the requirements | -20.1 / -31.8 / -34.9 dB (unstretched code -44.5 dB), peak within 0.32 samples of the target | -20.5 / -32.3 / -35.0 dB, peak within 0.23 samples | `make sidelobes` |
| Doppler member timing and latency, 1,000 lines (750 Doppler, 40 configurations), random stalls and APB traffic | each documented count, zero variation | T0 26 cycles; 19,900 firings on their timing counts and 5,625 members at m T, 0 cycles off; Doppler latency 24 cycles on every line | 16,300 firings and 5,000 members, 0 cycles off; Doppler latency 24 cycles | `make latency` |
| Best rate of a Doppler line, M = 8, N = 4,096, D = 8, at the shortest never-late PRI (one cycle less is late) | reported | T = 1,125 cycles, 9,063 cycles in flight (7.06 kHz) | T = 2,220 cycles, 17,829 cycles in flight (3.59 kHz) | `make line-rate` |
| Doppler velocity error against the true axial velocity, M = 8, D = 4, sweep to 1.5 times the aliasing velocity v_a | reported, no figure in the requirements | 0.066 v_a (K = 0), 0.031 v_a (K = 1); 0.007 v_a for K = 0 after the aperture's mean-cosine correction | 0.0625 v_a, 0.028 v_a; 0.0075 v_a corrected | `make doppler` |
| Clutter rejection of the wall filters, still and with lateral probe motion of W/64, W/17, W/8 and W/4 per PRI | reported, no figure in the requirements | still: R0 exactly 0 for K = 1, 2, 3; K = 1: -31.4 / -17.5 / -11.4 / -5.9 dB; K = 2: -43.0 / -33.9 / -21.8 / -11.7 dB; K = 3: -44.0 / -41.8 / -29.2 / -14.6 dB | still exactly 0; K = 1: -28.3 / -15.7 / -11.8 / -6.0 dB; K = 2: -42.1 / -31.9 / -21.8 / -12.2 dB; K = 3: -43.4 / -40.8 / -27.8 / -15.6 dB | `make doppler` |
| R0 and R1 against the float model of the same wall filter and autocorrelation on float delay-and-sum IQ | reported, no figure in the requirements | within 4.0e-3 of the unfiltered R0, phase within 0.015 rad | within 4.0e-3, phase within 0.013 rad | `make doppler` |
| Encoder edge to T0, STA firing times and output latency, 2,000 lines (1,500 STA, 80 configurations), random stalls and APB traffic | each documented count, zero variation | T0 26 cycles on 1,280 forward and 720 reverse lines; 7,725 firings against the reference model and 6,225 firing spacings on the timing count, 0 cycles off; first record beat 119 cycles, 0 variation | 4,650 firings and 3,150 spacings, 0 cycles off; first record beat 190 cycles, 0 variation | `make latency` |
| Best rate of an STA line of every ring, N = 4,096, 60% random ready | reported | firing spacing 1,125 cycles, 9,021 cycles in flight (7.09 kHz), 0 dropped | 2,220 cycles, 11,121 cycles in flight (5.75 kHz), 0 dropped | `make line-rate` |
| Lateral -6 dB width (samples) and peak sidelobe of a point target at depths 1,000 / 2,000 / 3,000, STA line of every ring against a single-zone and a four-zone line | reported, no figure in the requirements | STA 9.51 (-31.4 dB) / 16.22 (-33.5 dB) / 24.01 (-33.5 dB); one zone 11.91 (-14.4) / 16.33 (-33.3) / 43.12 (-20.0); four zones 14.42 (-17.5) / 22.50 (-28.4) / 26.03 (-32.4) | STA 11.46 (-22.6) / 17.08 (-26.3) / 25.29 (-26.1); one zone 17.29 (-11.9) / 17.16 (-26.2) / 40.37 (-17.0); four zones 14.13 (-16.1) / 25.16 (-21.5) / 28.37 (-24.8) | `make sta` |
| Peak loss of an STA line of every ring with probe motion during the line, as a lateral shift over the line in units of the line's -6 dB width W | reported, no figure in the requirements | 1 dB at W / 1.83, 3 dB at W / 0.98 | 1 dB at W / 1.94, 3 dB at W / 1.00 | `make sta` |
| IQ error of compound lines against the float model of the rotated and summed looks with its own phase estimate, 4 geometries x 5 lines (2, 3, 8 and 16 looks with tones moving up to 0.9 of a quarter wavelength a look, one without rotation, and a coherent line towards full scale), N = 4,096, D = 4, tones 0.03 to 0.3 fs | < -66 dBFS RMS | worst -93.1 dBFS over 20 lines, coherent lines of 3 looks at -2.6 to -2.8 dB of full scale (h = 1) | worst -91.6 dBFS over 20 lines, coherent lines of 5 looks at -2.0 to -2.4 dB (h = 1) | `make accuracy` |
| Compound look timing and latency, 1,000 lines (750 compound, 40 configurations), random stalls and APB traffic, then 8 line-done probes | each documented count, zero variation | T0 26 cycles; 20,225 firings on their timing counts and 5,425 looks at m T, 0 cycles off; first payload word at the line packer at P + 80 and the first record beat 4 cycles after it, as for RF lines; line done at P + 83 + C + ceil((M - 1) / 2), a crossing refused in its cycle and fired in the next | 18,650 firings and 5,325 looks, 0 cycles off; first payload word at P + 80; line done on its count | `make latency` |
| Best rate of a compound line, M = 4 and 16, N = 4,096, D = 4, at the shortest never-late PRI (one cycle less is late), 60% random ready | reported | T = 1,125 cycles; M = 4: 5,625 cycles in flight (11.38 kHz); M = 16: 19,131 cycles (3.35 kHz), 0 dropped | T = 2,220 cycles; M = 4: 10,008 cycles (6.39 kHz); M = 16: 36,654 cycles (1.75 kHz), 0 dropped | `make line-rate` |
| Coherent gain of a compound line against the ideal M, point target on the axis (pulse at 0.15 fs), M = 2 / 4 / 8 / 16 | reported, no figure in the requirements | still lines: phase words 0, output energy that of one float look within 0.0002 dB; rotation on at a quarter wavelength a look: -0.57 / -2.12 / -4.58 / -7.67 dB; rotation off at a sixteenth of a wavelength a look: -0.63 / -3.12 / -11.15 / -17.13 dB; float model error of 122 lines at most -107.0 dBFS RMS | -0.56 / -2.13 / -4.62 / -7.78 dB; rotation off -0.63 / -3.14 / -11.19 / -17.17 dB; at most -107.6 dBFS RMS | `make compound` |
| Envelope walk (M - 1) 2 v T / (c 64 MHz) at which the rotated sum loses 1 dB, M = 2 / 4 / 8 / 16, on the peak of the target (three-cell log fit) against M times look 0 and on the output energy against the still line | reported, no figure in the requirements | peak 0.441 / 0.573 / 0.634 / 0.663 periods of f0, that is 0.88 / 0.38 / 0.18 / 0.088 of the aliasing velocity c PRF / (4 f0); energy not reached up to the aliasing velocity (0.57 dB there) / 0.912 / 1.042 / 1.111 periods, 0.61 / 0.30 / 0.15 of the aliasing velocity | peak 0.435 / 0.562 / 0.620 / 0.651 periods, 0.87 / 0.37 / 0.18 / 0.087 of the aliasing velocity; energy not reached (0.56 dB) / 0.910 / 1.040 / 1.108 periods, 0.61 / 0.30 / 0.15 | `make compound` |
| Phase words against the true displacement, 0 to a quarter wavelength a look | reported, no figure in the requirements | estimate 0.927 of the phase turn on the axis (aperture mean cosine 0.934), within 0.063 rad of that share up to 3/4 of a quarter wavelength; worst 0.37 rad against the axis at a quarter wavelength | 0.930 (mean cosine 0.939), within 0.077 rad; worst 0.39 rad | `make compound` |
| SNR gain of a still target in noise, rotation on, 6 lines per M, M = 2 / 4 / 8 / 16 | reported against 10 log10 M | 3.15 / 6.20 / 9.38 / 12.06 dB (ideal 3.01 / 6.02 / 9.03 / 12.04) | 2.95 / 5.91 / 9.13 / 12.15 dB | `make compound` |
| Loss of a compound line with lateral probe motion during the line, as a shift over the line in units of the receive beam width W | reported, no figure in the requirements | W 7.10 samples; 1 dB at W / 1.85 (M = 4) and W / 1.53 (M = 16), 3 dB at W / 0.99 and W / 0.80 | W 7.53 samples; 1 dB at W / 1.88 and W / 1.55, 3 dB at W / 0.99 and W / 0.81 | `make compound` |
| lambda against 1024 log2 p, every p from 1 to 2^35 (688,128 runs of equal lambda, both ends of each) | within 1.11 units of 1024 log2 p and one unit of its rounded value (specification) | largest 1.1047 units, at most 1 unit from the rounded value, lambda 0 to 35,840 | same rule | `make bmode` |
| B-mode byte against the float mapping clamp(A (1024 log2 p + G - F) / 2^16, 0, 255) with the exact gain interpolation, on the block's own IQ pairs: 198 B-mode lines over 15 IQ lines of the same echoes (3 geometries at D = 2, 4 and 8, a compound line, 5 tones), random A from 0 to 4,095, F and gain tables, A = 4,095 with gain steps of one unit, 236,544 bytes | at most 1 LSB on every pair | largest 0.571 LSB (68,438 bytes between the clamps), every byte equal to the integer rule applied to the IQ line's pairs | largest 0.567 LSB (70,789 bytes between the clamps), every byte equal to the integer rule | `make bmode` |
| B-mode byte against the float delay-and-sum chain, tones at 0.03 / 0.1 / 0.17 / 0.23 / 0.3 fs of 2,040 / 700 / 200 / 60 / 20 LSB, bytes between the floor and the clamp | reported | largest 0.54 / 0.53 / 0.63 / 1.93 / 4.29 LSB, RMS 0.36 LSB over 5,135 bytes | largest 0.54 / 0.55 / 0.62 / 1.26 / 3.32 LSB, RMS 0.36 LSB over 5,562 bytes | `make bmode` |
| B-mode record against the IQ record of the same line, N = 4,096 | 4.5 times fewer payload beats at D = 2 | D = 2: 2,048 bytes, 256 payload beats against 1,152; D = 4: 128 against 576; D = 8: 64 against 288; compound M = 4, D = 4: 1,030 bytes, 129 against 577 | same | `make bmode` |
| Timing with commits that toggle BMODE, 13,500 lines of 1,000 configurations (B-mode IQ, compound and STA lines between RF, IQ, Doppler and compound lines), random stalls and APB traffic, then 24 line-done probes | each documented count, zero variation | T0 26 cycles on every line; 159,350 firings on their counts, 0 cycles off; first record beat 4 cycles after the first payload word at the line packer on 8,000 B-mode and 5,500 other lines, 0 variation; line done on its count on every probe | T0 26 cycles; 151,995 firings, 0 cycles off; 0 variation; every probe on its count | `make latency` |
| 32 kHz line rate of B-mode lines, N = 4,096, D = 2, 60% random ready | no lost line | 16 of 16 fired, 0 refused, 0 dropped, 1,158 cycles in flight (55.3 kHz); at 49.2 kHz 32 of 32 B-mode lines kept against 10 of 32 IQ lines dropped | 8 of 16 refused, 0 dropped, 2,256 cycles in flight (known issue); at 26.7 kHz none dropped | `make line-rate` |
| One-line RTL faults caught by the unit tests, large build | 30 drawn, at most 2 waived | 104 rows: 28 of release 1.0, 12 of release 1.1, 3 for pulse inversion, 14 on the lines of the Doppler revision (5 in the Doppler processor), 16 on the lines of the STA revision, 15 on the lines of release 1.5 (8 in the Doppler processor) and 16 on the lines of release 1.6 (13 in the B-mode detector); 98 killed, 2 waived and proved equivalent, 4 more survivors proved equivalent beyond the waivers (rows 62, 64, 83 and 101, a known issue) | | `make mutants`, `make mutant-proofs` |
| RTL line and branch coverage and the test plan's cover points, unit and top-level tests, both builds | 90%, exclusions with reasons, every cover point hit | 1,257 of 1,259 line points (99.8%) and 963 of 964 branch points (99.9%) after 15 exclusions, 366 cover points and bins all hit in each build that has them; not reached: two lines of a constant function of the detector's package and one sequencer branch | | `make coverage` |
| Synthesis at the slow corner (1.08 V, 125 C), aimed at 12 ns and reported at 64 MHz | no negative setup slack | 1,209,973 cells, 21.75 mm2 with SRAM macros, worst setup slack +0.28 ns (shift and add of the compound CORDIC) | 567,742 cells, 12.96 mm2, worst setup slack +0.71 ns (compare stage of the two-way law) | `make synth` |
| Layout of each unit at the slow and fast corners, 64 MHz | every net routed, no DRC violation, no negative setup or hold slack | 14 of 14 units pass with input minimum delays of 0.5 ns, worst setup +0.65 ns (Doppler processor's bypass between two 6 ns port budgets), worst hold +0.09 ns (Doppler processor) | 14 of 14 units pass, worst setup +0.28 ns (Doppler processor's bypass), worst hold +0.09 ns (Doppler processor and FIR bank) | `make pnr` |
| Routed netlist of each unit equal to its RTL | proved | 14 of 14 equal, every x of the reference kept free | 14 of 14 equal, every x kept free | `make equiv` |
| Kit DRC and LVS of the merged GDS, transmit generator (no macro) and delay memory (five SRAM macros) | no violation, layout matches netlist | not run in the large build | DRC clean apart from the chip's density rules and 6 M2.c1 markers inside the kit's SRAM row decoder, both waived with reasons; LVS matches for the transmit generator and fails for the delay memory on three subcells of the kit's own SRAM macro (a known issue) | `make drc-lvs` |
| Synthesized full-size netlist, top-level tests `rf_single_zone`, and `bmode_random` and `bmode_compound` through the detector's lanes | pass | pass, 3,914, 29,344 and 4,012 checks against the reference model | pass, 3,585, 31,445 and 3,940 checks | `make gls`, `make gls GLS_TESTS="bmode_random bmode_compound"` |
| Synthesized netlist from unknown state, control outputs after reset | all known | pass, every output known in reset and 500 cycles after (35,535 checks) | pass (12,875 checks) | `make gls-reset` |

The cycles in flight of the line-rate rows are the time for which the in-flight bit of STATUS reads high when it is polled over APB, so each is exact only to the length of one APB read. The timing counts of the interface specification (section 9) give an STA line of every ring 9,024 cycles (large) and 11,124 cycles (small) from its decision to its line done.

The layout is made unit by unit, because the full-size netlists (about
1,210,000 cells in the large build and 568,000 in the small) are far past the
size of one run. Every unit of both builds is laid out whole from one flow
configuration and one set of constraints, except the large build's FIR bank,
which is laid out at one ring of eight (360,000 cells at eight rings), and its
focus-law engine, which is laid out at five rings (301,000 cells at eight
rings). The runs and their sizes are given in Alaotra-BF Layout and
Equivalence Sign-off, section 3, and the steps that were not run in
section 9. The open items, the small build's line rate among them, are
listed in Alaotra-BF Known Issues, section 1. Every unit of both builds was
laid out and proved again on this revision, whose minimum input delay of
0.5 ns meets the minimum output delay of -0.5 ns, so the hold budgets of two
units that drive each other meet. Each run ends in a merged GDS with the
kit's cells and the SRAM macros' own GDS. The synthesized cells of every unit
are those of the earlier layout, and the hold repair now places delay cells
on the paths that run straight from an input port to an output port, which
takes most of the setup slack of the Doppler processor's bypass.

## 5. Folders

The repository holds the folders below.

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, file list `rtl/alb.f` |
| `dv/` | unit and top-level testbenches, reference and float models, mutants |
| `doc/` | specification, microarchitecture, design review, verification, code coverage, formal verification, layout sign-off, known issues |
| `syn/` | timing constraints and the layout flow's settings and scripts |
| `sw/` | C register header |
| `lint/` | lint waivers and settings |
| `tools/` | the tool-specific make include and scripts, described in Alaotra-BF Tool Bindings |

## 6. Use

`make lint`, `make elab`, `make test`, `make formal`, `make formal-sim`,
`make mutants` and `make coverage` are what CI runs through `.ci/run`, which
installs what they need. On this revision the run took 42 minutes (2,533 s)
on a clean clone with an empty home folder on an 8-core machine with nothing
else running, with 812 test runs passed and none failed. Every test starts from a random state drawn from
`SEED`, and the random top-level tests run on three more seeds. The release
sign-off targets `make synth`, `make pnr`, `make equiv`, `make gls` and
`make gls-reset`, and the measured targets `make delay-accuracy`,
`make accuracy`, `make latency`, `make line-rate`, `make sidelobes`,
`make harmonic`, `make doppler`, `make sta`, `make compound` and `make bmode`
(all of them as `make figures`, with `-k` to run past the real-geometry miss of `make delay-accuracy`), run outside CI, and so do the kit's DRC and
LVS on two units (`make drc-lvs`). The
commands and versions of the team's simulator, synthesis, equivalence and
layout tools are given in Alaotra-BF Tool Bindings, in `tools/`.
