# Alaotra-BF

Alaotra-BF is the digital transmit and receive beamformer of a 20 to 50 MHz
annular-array skin-imaging probe. It fires lines at encoder positions, drives
tri-level pulsers per ring, focuses the echoes dynamically at 1/16-sample
resolution, blends up to four transmit zones and streams each line as a record
on a 64-bit AXI4-Stream. It is written in synthesizable SystemVerilog for one
64 MHz clock and the IHP SG13G2 130 nm kit.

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

## Measured results

The figures below were measured on this revision, each by the make target
named with it. The targets are the requirements' figures.

| Figure | Target | LARGE | SMALL | Make target |
| --- | --- | --- | --- | --- |
| Applied delay equal to the exact law, 24 random legal geometries | >= 99.9%, never > 1 phase step off | 100.0000% of 763,104 samples, 0 steps | 100.0000% of 610,162 samples, 0 steps | `make delay-accuracy` |
| RF error against the float delay-and-sum, full-scale tones 0.03 to 0.3 fs | < -66 dBFS RMS | -104.2 to -105.3 dBFS | -105.5 to -106.8 dBFS | `make accuracy` |
| Encoder edge to T0 over 10,000 lines, both directions, random stalls and APB traffic | one cycle count, zero variation | 26 cycles on 5,008 forward and 4,992 reverse lines, 0 variation | 26 cycles on 5,008 forward and 4,992 reverse lines, 0 variation | `make latency` |
| 32 kHz line rate, 4,096-sample lines, 60% random ready | no lost samples | 0 refused, 0 dropped | 8 of 16 crossings refused, line in flight 2,322 cycles (known issue) | `make line-rate` |
| One-line RTL faults caught by the unit tests, large build | 30 drawn, at most 2 waived | 28 killed, 2 waived (one proved equivalent, one argued) | | `make mutants` |
| RTL line and branch coverage, unit and top-level tests, both builds | 90%, exclusions with reasons | 631 of 631 line points and 513 of 513 branch points after 12 exclusions | | `make coverage` |
| Synthesis at the slow corner (1.08 V, 125 C), aimed at 12 ns and reported at 64 MHz | timing met | 751,655 cells, 14.09 mm2 with SRAM macros, worst setup slack -0.08 ns (APB address to read data) | 343,279 cells, 8.17 mm2, worst setup slack +0.09 ns | `make synth` |

The open items, the small build's line rate and timing sign-off among them,
are listed in `doc/known_issues.rst`. Layout, equivalence of routed netlists
and gate-level simulation have not been run.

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
installs what they need. The commands and versions of the team's simulator, synthesis,
equivalence and layout tools are in `tools/README.rst`.
