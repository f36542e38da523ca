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
| `make targets` | the full-size end-to-end case at 2^17 and the target measurements on the RTL, full rate included (about 50 minutes) |
| `make model` | the target measurements on the reference model at 2^17 |
| `make synth` | full-size synthesis per unit with the ASAP7 stand-in macros, SRAM bits and cell area (hours, most of it in the FFT) |
| `make timing` | post-synthesis static timing of every unit at full size, slow corner, 20% margin |
| `make pnr` | layout of each piece of `PNR_PIECES` (unit and `LOG2_POINTS`) with the stock OpenROAD flow, then the sign-off check of `syn/pnr_check.py` |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Python 3 with NumPy and SciPy, Verible, Icarus Verilog for the netlist check,
and the OpenROAD flow scripts for `make synth`, `make timing` and `make pnr`. `.ci/run` installs the Python packages.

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
| Per-spectrum power error, white noise 20 LSB rms, worst spectrum, 2^17 | below -60 dB | -67.9 dB | `make targets` |
| Two-tone case, weak channel against float64 after 64 spectra, 2^17 | within 0.2 dB | +0.067 dB | `make targets` |
| X-only white noise, Y against X at the separation output, 2^17 | 80 dB down | 80.1 dB | `make targets` |
| X-only tone, Y in the tone channel (model) | 80 dB down | 86.9 dB | `make model` |
| SK flagged fraction on Gaussian noise, false-alarm rate 0.01, 2^17 | within 25% | 0.0097 | `make targets` |
| Records dropped at full rate (filterbank C=1, S=1, 8 bits, L=64, AWREADY and WREADY low 40% of cycles, responses up to 768 cycles late), 2^17 | none | none (4 of 4 ring 0 and 334 of 334 ring 1 records matched, both drop counters 0, 32 bursts outstanding at peak) | `make targets` (`full_rate_full_size`) |
| Full-size end-to-end case, 2^17 | all records match | 1 + 148 records match | `make targets` |
| Top-level runs passing (38 scenarios and the reset probe, matched record for record, pin by pin and counter by counter with the model), 2^10 | all | 39 of 39 | `make coverage` |
| On-chip SRAM, logical bits at full size | at most 44 Mbit | 43,815,040 bits | `make synth` |
| Worst setup slack per unit at full size, slow corner, with a 20% margin | 0 or more | +3 ps (`kfs_dma`) to +634 ps, every unit | `make timing` |
| RTL line and branch coverage, 2^10 suite | 90% | 98.2% lines, 95.5% branches | `make coverage` |
| Planted faults caught | all but equivalents | 29 of 30, one equivalent waived | `make mutants` |
| Layout of `kfs_ctrl` at `LOG2_POINTS`=10 | routed, no DRC, no negative slack at both corners | 14,856 cells, DRC 0, setup +73.3 ps (slow) and +588.2 ps (fast), hold +24.4 ps and +36.4 ps | `make pnr` |

The `make targets` figures come from one run on the RTL before the last timing
changes of the control unit, the DMA ingest and the FFT multiplier. Those
changes keep every port cycle and result, which the unit tests, the top-level
suite and an equivalence check of the DMA ingest show.

`doc/synthesis.rst` gives the bits, macros and cell area per unit,
`doc/timing.rst` the slack per unit and the check of paths between units, and
`doc/formal.rst` the proofs.

## Layout

`make pnr` lays out one unit at a time at `LOG2_POINTS`=10, from
`syn/config.mk` and `syn/constraint.sdc`, and `syn/pnr_check.py` fails the
piece unless every net is routed, the router reports no DRC violation, setup
and hold slack are not negative at the slow (WC) and fast (BC) corners with
extracted parasitics, and every port has its own minimum and maximum delay in
the written SDC. We use the smallest size because the flow routes about
30,000 cells an hour here and 60,000 cells need about 18 GB. `kfs_ctrl` is the
only piece laid out so far, on the RTL before its setup-phase APB decode. The
routed netlist leaves reset with every control output known when started from
X in Icarus (`syn/netlist_xcheck`).

## Known issues

- Only `kfs_ctrl` has been laid out, and on the RTL before its last timing
  change. `kfs_ingress` is in `PNR_PIECES` but not run. The other units have
  34,000 (`kfs_separate`) to 632,000 (`kfs_fft`) cells in `make timing` at
  full size, and at `LOG2_POINTS`=10 their smaller RAMs turn into flops (the
  FFT then has about 470,000 cells), so most of them need layout by
  submodules, which is not built.
- No synthesized netlist has passed a top-level test. The netlist check from X
  has run on the `kfs_ctrl` layout only, because no netlist of `kfs_top`
  exists.
- `make synth` does not exit zero, because the final cell mapping of `kfs_fft`
  at full size (about 630,000 cells) did not finish in two runs, the longer
  one stopped by its 90-minute limit. Its memory check and generic synthesis
  pass, and `make timing` maps and times the same unit.
- `kfs_dma` meets the timing margin by only 3 ps, and the paths between
  `kfs_ctrl` and the other units, and between `kfs_ingress` and `kfs_ctrl`,
  are not shown to fit by the budget check of `doc/timing.rst`. Hold and the
  fast corner are checked only by the layout.
- The DMA's slot rule (a publication takes the right record, whose every word
  was written) is proved only to depth 28, where no record is published yet.
  The write master's outstanding-write tracking and the bus side of record
  atomicity are proved unbounded.
- A table answer that arrives after the 64-cycle timeout, during the next
  access to the same unit, would be taken as that access's answer, because
  table requests carry no tag. The units answer within a few cycles.
- The cover point `filterbank_record_aborted` is reached only in the
  filterbank unit test (`dv/coverage/known_missed.txt` gives the reason).
- The reference model accepts a shadow write and a second ARM while a commit
  is pending during a run, and a second ARM replaces a pending commit while
  stopped, where the specification refuses both. No case depends on it.
- The specification leaves open what the DMA does with a write response that
  has no burst outstanding, what happens when RINGr_IRQ_COUNT or IRQ_TIMEOUT
  is written while a count is pending, and whether a locked PPS checker ever
  relocks after a phase jump (it does not). The testbench avoids the first
  two.
- The folded constant twiddle tables for small rotator stages are not built,
  so every rotator stage has a full generator.
