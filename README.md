# Alaotra-BF

Alaotra-BF is the digital transmit and receive beamformer of a 20 to 50 MHz
annular-array skin-imaging probe. It fires lines at encoder positions, drives
tri-level pulsers per ring, focuses the echoes dynamically at 1/16-sample
resolution, blends up to four transmit zones and streams each line as a record
on a 64-bit AXI4-Stream. It is written in synthesizable SystemVerilog for one
64 MHz clock and the IHP SG13G2 130 nm kit. This revision is release 1.0 of
the block, which the BUILD register reports.

## Block diagram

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
                      focus-law engine                     zone blender
                      (square-root recurrence)             (line buffer)
                                                                 │
                                 IQ demodulator (RF bypass) ◄────┘
                                          │
                                          ▼
                                 line packer, output FIFO ──► AXI4-Stream
```

## Builds

| Build | Rings | Samples per clock | Sample rate |
| --- | --- | --- | --- |
| LARGE | 8 | 4 | 256 MS/s |
| SMALL | 5 | 2 | 128 MS/s |

The build is chosen by the `BUILD` parameter of `alb_top`.

## Features

- Position-triggered line firing from a 512-entry scan table, forward or
  bidirectional, with quadrature decoding, a padded glitch filter, reversal
  hysteresis and refusal of early lines.
- Tri-level pulse patterns per zone with per-ring transmit delays at
  one-sample resolution.
- Per-ring deskew, transmit blanking and overrange collection.
- Exact dynamic receive focus on every sample from a square-root recurrence
  with periodic exact anchors.
- Polyphase fractional-delay FIR, 8 taps by 16 phases, four banks.
- Dynamic apodization ramps and ring summation rounded to 18 bits.
- Up to four transmit zones blended with linear crossfades.
- Records with header, densely packed 18-bit payload and trailer, and whole-line
  drops under backpressure.
- APB4 register file with shadow tables and checked, atomic commit at frame
  boundaries.
- Registered APB4 decode with a fixed number of wait states for each access
  type, and registered commit handshake between the register file and the
  sequencer.

## Measured results

The figures below were measured on this revision, each by the make target
named with it. The targets are the requirements' figures.

| Figure | Target | LARGE | SMALL | Make target |
| --- | --- | --- | --- | --- |
| Applied delay equal to the exact law, 24 random legal geometries | >= 99.9%, never > 1 phase step off | 100.0000% of 763,104 samples, 0 steps | 100.0000% of 610,162 samples, 0 steps | `make delay-accuracy` |
| RF error against the float delay-and-sum, 8 random legal geometries with joins and ramps inside 4,096-sample lines, full-scale tones 0.03 to 0.3 fs | < -66 dBFS RMS | -105.5 to -107.3 dBFS | -106.3 to -107.9 dBFS | `make accuracy` |
| Encoder edge to T0 over 10,000 lines, both directions, random stalls and APB traffic | one cycle count, zero variation | 26 cycles on 5,008 forward and 4,992 reverse lines, 0 variation | 26 cycles on 5,008 forward and 4,992 reverse lines, 0 variation | `make latency` |
| 32 kHz line rate, 4,096-sample lines, 60% random ready | no lost samples | 0 refused, 0 dropped | 8 of 16 crossings refused, line in flight 2,307 cycles (known issue) | `make line-rate` |
| One-line RTL faults caught by the unit tests, large build | 30 drawn, at most 2 waived | 28 killed, 2 waived, both waivers proved equivalent | | `make mutants` |
| RTL line and branch coverage and the test plan's cover points, unit and top-level tests, both builds | 90%, exclusions with reasons, every cover point hit | 656 of 662 line points (99.1%) and 548 of 549 branch points (99.8%) after 12 exclusions, 76 cover points and bins all hit in each build that has them | | `make coverage` |
| Synthesis at the slow corner (1.08 V, 125 C), aimed at 12 ns and reported at 64 MHz | no negative setup slack | 827,871 cells, 14.95 mm2 with SRAM macros, worst setup slack +0.55 ns (IQ mixer product) | 365,379 cells, 8.43 mm2, worst setup slack +0.96 ns (IQ filter product) | `make synth` |
| Layout of each unit at the slow and fast corners, 64 MHz | every net routed, no DRC violation, no negative setup or hold slack | 11 of 11 units pass, worst setup +1.15 ns (sequencer), worst hold +0.06 ns (line packer) | 11 of 11 units pass, worst setup +1.14 ns (sequencer), worst hold +0.09 ns (register file, delay memory) | `make pnr` |
| Routed netlist of each unit equal to its RTL | proved | 11 of 11 equal | 11 of 11 equal | `make equiv` |
| Synthesized full-size netlist, top-level test `rf_single_zone` | pass | pass, 3,914 checks against the reference model | pass, 3,585 checks against the reference model | `make gls` |
| Synthesized netlist from unknown state, control outputs after reset | all known | pass, every output known in reset and 500 cycles after | pass, every output known in reset and 500 cycles after | `make gls-reset` |

The layout is made unit by unit, because the full-size netlists (about
830,000 cells in the large build and 370,000 in the small) are far past the
size of one run. Every unit of both builds is laid out whole from one flow
configuration and one set of constraints, except the large build's FIR bank,
which is laid out at one ring of eight (360,000 cells at eight rings). The
runs, their sizes and what was not run are given in `doc/signoff.rst`. The
open items, the small build's line rate among them, are listed in
`doc/known_issues.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, file list `rtl/alb.f` |
| `dv/` | unit and top-level testbenches, reference and float models, mutants |
| `doc/` | specification, microarchitecture, design review, verification, known issues |
| `syn/` | timing constraints and synthesis settings |
| `sw/` | C register header |
| `tools/` | the tool-specific make include and scripts, see `tools/README.rst` |

## Use

`make lint`, `make elab`, `make test`, `make formal`, `make formal-sim`,
`make mutants` and `make coverage` are what CI runs through `.ci/run`, which
installs what they need. Every test starts from a random state drawn from
`SEED`, and the random top-level tests run on three more seeds. The release
sign-off targets `make synth`, `make pnr`, `make equiv`, `make gls` and
`make gls-reset`, and the measured targets `make delay-accuracy`,
`make accuracy`, `make latency` and `make line-rate`, run outside CI. The
commands and versions of the team's simulator, synthesis, equivalence and
layout tools are in `tools/README.rst`.
