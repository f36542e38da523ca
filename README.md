# Kalaupapa-FFTS

Kalaupapa-FFTS is a dual-polarization spectrometer block for one telescope
beam. Each polarization is sampled real at 3.072 GS/s and arrives as eight
8-bit samples per cycle of one 384 MHz clock. A four-tap polyphase filter and
one 131,072-point complex FFT, shared by both polarizations, give 65,536
channels of 23.4375 kHz per polarization and one spectrum every 16,384 cycles.
The block forms full Stokes, excises RFI by spectral kurtosis, integrates
long spectra and writes them, with a requantized filterbank stream, into two
host rings over AXI4. The RTL is SystemVerilog for the ASAP7 flow, and one
top-level parameter, `LOG2_POINTS` (10 to 17, default 17), scales every unit.

```
 ADC X,Y ──> ingress ──> PFB ──> FFT ──> reorder and ──> Stokes ──> SK ──> integrator ──┐
 2 x 64 bit  (capture,   4 taps  8 lanes  separation     XX, YY,    block    32-bit      ├─> DMA ──> AXI4 master
             test source, x N    radix-2² (bit-reverse,   Re XY,    schedule Stokes      │   two rings
             histogram,          + lane   N-k pairing)    Im XY     release  sums        │
             diode)              rotator                                  └─> filterbank ┘
                                 + twiddles                                   (C, S sums, gain,
                                                                               8/4/2 bits)
 APB4 ──> control (registers, shadow commit, PPS checker and time base, statistics, interrupt) ──> every unit
```

## Features

- No stall anywhere on the signal path. Output congestion drops whole
  records, counts them and never corrupts a record.
- Polyphase FIR of 4 taps by N branches per polarization, with 18-bit
  coefficients stored for the symmetric half and loaded over APB.
- N-point FFT as eight radix-2² delay-feedback lanes, a lane rotator and a
  cross-lane 8-point stage, 18-bit data with convergent rounding, a host-set
  shift per stage, symmetric saturation and sticky per-stage overflow.
  Twiddles are 16-bit, octant-folded coarse-fine, within one LSB.
- Separation of the two real spectra from the packed complex one, with
  self-paired bins 0 and N/2, in natural channel order.
- Spectral kurtosis per channel and polarization over blocks of 16 to 256
  spectra, with blanking of zero-filled and noise-diode transition spectra.
- Long integration of 64 to 65,536 spectra with rolling channel-block
  boundaries, per-channel flag counts and single-buffered dumps.
- Filterbank of Stokes I over 1 to 64 channels and 1 to 256 spectra, with
  per-channel gain and offset, requantized to 8, 4 or 2 bits.
- DMA into two host rings with head and tail registers, record headers,
  32 writes outstanding, error recovery and interrupt coalescing.
- Shadow registers that commit together at an armed spectrum, start on an
  accepted PPS edge, PPS latching, missing and doubled PPS detection.

The specification is in `doc/`: `interface.rst` for the pins, registers and
record formats, one note per unit, and `design_review.rst` for the review
findings and their tests. `sw/kfs_regs.h` is the register header for software.

## Build and test

The test command is `make ci`. It runs the targets below, with the formal jobs
beside the others. The suite runs once, inside `make coverage`, which reports
every test as `make test` does. `make test` runs the same suite without
coverage, for use during development.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design at `LOG2_POINTS` 10 and 17, and Verible formatting of every SystemVerilog file under `rtl/` and `dv/` |
| `make elab` | Yosys reads the design at 10 and 17 and fails on a latch, loop, undriven or multiply driven net |
| `make coverage` | every test of `dv/tests/suite.txt` (the model's own tests, each unit test, and the top-level suite at 2^10), built with Verilator coverage, then the merged figures, exclusions and cover points |
| `make formal` | the SymbiYosys jobs in `formal/` (shadow-register commit, DMA outstanding writes and record atomicity) |
| `make mutants` | the planted-fault table `dv/mutants/mutants.tsv` against the tests named in it |

Other targets run outside CI because they take long.

| Target | What it runs |
|---|---|
| `make targets` | the full-size end-to-end case at 2^17 and the target measurements on the RTL (about 20 minutes) |
| `make model` | the target measurements on the reference model at 2^17 |
| `make synth` | full-size synthesis per unit with the ASAP7 stand-in macros, SRAM bits and cell area (about 30 minutes) |
| `make timing` | post-synthesis static timing of every unit at full size, slow corner, 20% margin |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Python 3 with NumPy and SciPy, and the OpenROAD flow scripts for `make synth`
and `make timing`. `.ci/run` installs the Python packages.

## Verification

The reference model in `dv/model` is a bit-exact Python model written from
the specification. The top-level testbench in `dv/tb` plays each scenario of
`dv/tests/cases` against `kfs_top` with an ADC model, an APB host, a PPS
model and an AXI4 memory slave with random ready and late responses, and its
scoreboard compares every published record with the model, field by field.
Every unit also has a testbench of its own. Checker modules with concurrent
assertions are bound into every test, and every test starts from random
initial state on fixed seeds.

## Measured results

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Per-spectrum power error, white noise 20 LSB rms, worst spectrum | below -60 dB | -67.9 dB | `make targets` |
| Two-tone case, weak channel against float64 after 64 spectra | within 0.2 dB | +0.067 dB | `make targets` |
| X-only white noise, Y against X at the separation output | 80 dB down | 80.1 dB | `make targets` |
| X-only tone, Y in the tone channel (model) | 80 dB down | 86.9 dB | `make model` |
| SK flagged fraction on Gaussian noise, false-alarm rate 0.01 | within 25% | 0.0097 | `make targets` |
| Records dropped at full rate (filterbank C=1, S=1, 8 bits, L=64, 40% ready low, responses up to 768 cycles late), 2^10 | none | none | `make test` (`full_rate`) |
| Top-level runs passing (28 scenarios matched record for record, pin by pin and counter by counter with the model, and the reset probe), 2^10 | all | 8 of 29, 21 known issues | `make test` |
| Full-size end-to-end case, 2^17 | all records match | 1 + 148 records match | `make targets` |
| On-chip SRAM, logical bits at full size | at most 44 Mbit | 43,815,040 bits (last complete run 43,819,072, less 4,032 bits of FFT delay RAM) | `make synth` |
| RTL line and branch coverage, 2^10 suite | 90% | 98.3% lines, 96.5% branches | `make coverage` |
| Planted faults caught | all but equivalents | 29 of 30, one equivalent waived | `make mutants` |

`doc/synthesis.rst` gives the bits, macros and cell area per unit, and
`doc/timing.rst` the worst slack per unit. The
reduced size for `make pnr` is not chosen yet, because `make pnr` is not built.

## Known issues

- `make pnr` is not built, and no layout has been run.
- Full-rate throughput without drops is shown at 2^10 in the top-level suite
  and at 2^14 in the DMA unit test, not at 2^17.
- The DMA's outstanding-write tracking and the bus side of record atomicity
  (a publication only on an OKAY answer to a record's last burst, none after
  an error until recovery) are proved unbounded with a free AXI slave. The
  slot side (a publication takes the right record, whose every word was
  written) is checked formally only within 28 cycles of reset, where no record
  is published, and otherwise by its assertions in simulation.
- Verible cannot parse `rtl/common/kfs_ram_sp.sv` and
  `rtl/common/kfs_ram_1r1w.sv`, because an `ifdef` there separates a generate
  `if` from its `else`, so `make lint` fails on both files.
- One cover point is reached only in unit tests, not at the top level
  (`dv/coverage/known_missed.txt` lists them with their reasons).
- The folded constant twiddle tables for small rotator stages are not built,
  so every rotator stage has a full generator.
