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
The block also searches the filterbank stream for dispersed pulses (see
Transient search).

```
 ADC X,Y ──> ingress ──> PFB ──> FFT ──> reorder and ──> Stokes ──> SK ──> integrator ──┐
 2 x 64 bit  (capture,   4 taps  8 lanes  separation     XX, YY,    block    32-bit      ├─> DMA ──> AXI4 master
             test source, x N    radix-2² (bit-reverse,   Re XY,    schedule Stokes      │   two rings
             histogram,          + lane   N-k pairing)    Im XY     release  sums        │
             diode)              rotator                                  └─> filterbank ┘
                                 + twiddles                                   (C, S sums, gain,
                                                                               8/4/2 bits)
                                                                              filterbank values ──> transient search ──> candidate queue, read over APB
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
  Twiddles are 16-bit, octant-folded coarse-fine, within one LSB. The
  requirements name a multi-path delay commutator, but on the PFB's lane order
  it needs 1.5N-8 delay words and would put the SRAM at 46.2 Mbit, so the
  lanes use delay feedback with exactly N-8 words (Design review note, First
  review).
- Separation of the two real spectra from the packed complex one, in
  natural channel order. Bin 0 is its own partner. Bin N/2, the other
  self-paired bin, lies outside the N/2 channels and is dropped.
- Spectral kurtosis per channel and polarization over blocks of 16 to 256
  spectra, with blanking of zero-filled and noise-diode transition spectra.
- Long integration of 64 to 65,536 spectra with rolling channel-block
  boundaries, per-channel flag counts and single-buffered dumps.
- Filterbank of Stokes I over 1 to 64 channels and 1 to 256 spectra, with
  per-channel gain and offset, requantized to 8, 4 or 2 bits.
- DMA into two host rings with head and tail registers, record headers,
  32 writes outstanding, error recovery, a halt on write responses that
  break AXI4, and interrupt coalescing.
- Shadow registers that commit together at an armed spectrum, start on an
  accepted PPS edge, PPS latching, missing and doubled PPS detection.

## Transient search

`kfs_dedisp` sits beside the filterbank and searches its output values for
dispersed pulses while the filterbank runs with C of 16 or more (Transient
search note).

- Incoherent dedispersion over N_DM = 16 to 256 trial dispersion measures,
  in groups of 16 trial lanes. Channel o of trial d lags by
  (k_0 + d.dk).u(o)/2^16 samples, rounded, where u is a monotonic delay
  curve of up to N/32 16-bit entries that the host loads.
  Runs of channels with equal delay are summed and added to the trial's
  buffer with one read-modify-write per buffer word.
- Boxcars of 1 to 2^(W-1) samples (W from 1 to 8) on each dedispersed
  series, from running sums with the history read back from the buffer, a
  baseline and a spread by exponential averages, scores with the 2^(-k/2)
  constants, a test against T times the spread and a warm-up.
- The best trial of each time sample by cross multiplication, merged over
  H_c time samples, and a 64-entry candidate queue read over APB in four
  words, with a level register, a candidate interrupt and a counter of
  candidates dropped at a full queue. A push into a full queue drops the new
  entry and never overwrites.
- An admission check at every restart: the filterbank on with C >= 16, the
  curve loaded for this channel count and monotonic, no noise-diode
  switching, the buffers within the space and the work of a record within
  the cycles of the next record. A refused search sets a sticky status bit
  and its interrupt, searches nothing, and the filterbank runs on alone. An
  admitted search never skips a time sample.
- The buffers, the per-trial state and a store of two time samples live in
  the filterbank accumulator above word N/256, through a port of lowest
  priority that leaves the filterbank's cycles and its table answer bound
  unchanged. The search adds only the delay curve and the candidate queue to
  the SRAM. It has no pin of its own.
- The search settings are shadow registers and commit with the rest at the
  armed spectrum. A STOP or a commit ends the search's run with the
  filterbank's, pushes the held candidate and keeps the queue. Reset empties
  the queue.

The specification is in `doc/`: the Interface note for the pins, registers
and record formats, one note per unit, and the Design review note for the
review findings and their tests. `sw/kfs_regs.h` is the register header for
software.

## Build and test

The test command is `make ci`. It runs the targets below, with the formal jobs
beside the others (Coverage note, Run time in CI). The suite runs once,
inside `make coverage`, which reports every test as `make test` does.
`make test` runs the same suite without coverage, for use during development.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design at `LOG2_POINTS` 10 and 17, and Verible formatting of every SystemVerilog file under `rtl/` and `dv/` |
| `make elab` | Yosys reads the design at 10 and 17 and fails on a latch, loop, undriven or multiply driven net |
| `make coverage` | every test of `dv/tests/suite.txt` (the model's own tests, each unit test, the constraint check `link_hold`, and the top-level suite at 2^10, 2^12 and 2^13), built with Verilator coverage, then the merged figures, exclusions and cover points |
| `make formal` | the SymbiYosys jobs in `formal/` (shadow-register commit, DMA outstanding writes and record atomicity for each ring and both together, table answers within their bound, the search's overlay port and candidate queue) |
| `make mutants` | the planted-fault table `dv/mutants/mutants.tsv` against the tests named in it, and the eqy proof of each waived row (`dv/mutants/*.eqy`) |

Other targets run outside CI because they take long.

| Target | What it runs |
|---|---|
| `make targets` | the full-size end-to-end case and the reference search case (`search_reference`) at 2^17, the target measurements on the RTL, full rate included, and the FFT unit test at 2^17 (about an hour) |
| `make model` | the target measurements on the reference model at 2^17, with the X-only leakage per channel |
| `make synth` | full-size synthesis per unit with the ASAP7 stand-in macros, hierarchy kept and identical modules mapped once, SRAM bits, cells and cell area (about 1.5 hours) |
| `make timing` | post-synthesis static timing of every unit at full size, slow corner, 20% margin, then the budget check of every path between units |
| `make pnr` | layout of each piece of `PNR_PIECES` (a unit or submodule, its `LOG2_POINTS` and parameters) with the stock OpenROAD flow, then the sign-off check of `syn/pnr_check.py` |
| `make netlist` | each entry of `NETLIST_UNITS` (units, or layout pieces with their size and parameters) synthesized as for layout, played in the top-level testbench against the model, and started from X in Icarus |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Python 3 with NumPy and SciPy, Verible, OpenSTA (`sta`) for `link_hold`,
Icarus Verilog for the netlist reset check, and the OpenROAD flow scripts for
`make synth`, `make timing` and `make pnr`. `.ci/run` installs the Python
packages.

## Verification

The reference model in `dv/model` is a bit-exact Python model written from
the specification. The top-level testbench in `dv/tb` plays each scenario of
`dv/tests/cases` against `kfs_top` with an ADC model, an APB host, a PPS
model and an AXI4 memory slave with random ready and late responses, and its
scoreboard compares every published record with the model, field by field.
Every unit also has a testbench of its own. Checker modules with concurrent
assertions are bound into every test, and every test starts from random
initial state on fixed seeds. The model's part for the transient search,
written from the Transient search note by verifiers who read no RTL body,
gives the queue entries, drop count, refusals and counters, and a NumPy
brute-force dedispersion of the model's filterbank values checks its
dedispersed series.

## Measured results

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Full-size end-to-end case `full_size`, 2^17 | 8 samples per cycle and polarization, 65,536 channels, one spectrum per 16,384 cycles | 1 ring 0 and 148 ring 1 records match the model, headers included | `make targets` |
| Records dropped at full rate (`full_rate_full_size`: filterbank C=1, S=1, 8 bits, L=64, AWREADY and WREADY low on 40% of cycles, responses up to 768 cycles late), 2^17 | none | none (4 of 4 ring 0 and 334 of 334 ring 1 records matched, both drop counters 0, 32 bursts outstanding at peak) | `make targets` |
| Per-spectrum power error, white noise 20 LSB rms, worst spectrum, 2^17 | below -60 dB | -67.9 dB | `make targets` |
| Two-tone case, weak channel against float64 after 64 spectra, 2^17 | within 0.2 dB | +0.067 dB | `make targets` |
| SK flagged fraction on Gaussian noise, M = 16, false-alarm rate 0.01 (thresholds 5,107 and 15,473), 2^17 | within 25% | 0.0097 | `make targets` |
| X-only white noise 20 LSB rms, total Y power over total X power at the separation output, 2^17 | 80 dB down | 80.1 dB | `make targets` |
| X-only tone at 0.1 fs, Y over X in the tone channel, reference model, 2^17 | 80 dB down | 86.9 dB | `make model` |
| On-chip SRAM at full size, logical bits as the RTL declares them | at most 44 Mbit (44,000,000 bits) | 43,888,768 bits, 111,232 below the limit, held in stand-in macros of 44,438,272 bits | `make synth` |
| Standard cells and cell area at full size, per unit | reported | 1,697,949 cells and 230,812.2 µm² in all (macros 1,859,489.8 µm²), 122,343 cells of them in `kfs_dedisp` | `make synth` |
| Worst setup slack of each unit alone at 384 MHz, full size, before placement, slow corner, setup only, 20% margin | 0 or more | +2.8 ps (`kfs_filterbank`, frame input to the overlay grant) to +665.4 ps, every unit, `kfs_dedisp` +174.0 ps (value input through the run end to the overlay request) | `make timing` |
| Paths between units against their link budget | 0 or more | every one of 85 links, worst margin 185.1 ps (the overlay request from `kfs_dedisp` to the filterbank), on the figures of `kfs_ctrl`, `kfs_dma`, `kfs_ingress`, `kfs_filterbank` and `kfs_dedisp` timed on this tree and with bounds from their rows for the six other units, which assume no path through them (Timing note, Paths between units) | `make timing` |
| Ports of `kfs_top`, 2^10 | two 64-bit sample lanes with valid, APB4 32-bit, AXI4 128-bit master, PPS, noise-diode output, interrupt | driven and checked by the ADC, APB host, AXI4 slave and PPS models in every top-level run | `make coverage` |
| Output congestion, 2^10 | no stall, whole records dropped and counted, none corrupted | `ring_full`, `ring_full_both`, `fifo_overflow` and `stop_restart` pass, with the drop counts of headers and counters as the model gives them | `make coverage` |
| Sample ingress, 2^10 and 2^12 | alignment-pattern check, overrange counters, 256-bin histogram per polarization, tone-plus-noise test source | every output matches the model in every cycle (`ingress_unit`), and `pattern_overrange`, `histogram` and `test_source` pass | `make coverage` |
| Polyphase FIR | 4 taps by N branches, 18-bit coefficients of the symmetric half, taps in single-port SRAM | every beat matches the model at 2^10 and 2^12 (`pfb_unit`) and `coef_readback` passes. At 2^17 taps and coefficients take 11,010,048 bits (3N x 16 and 2N x 18) of single-port macros | `make coverage`, `make synth` |
| FFT (delay-feedback lanes, see Features) | 18-bit data, rounding, shift per stage, saturation, sticky overflow per stage | bit-exact with the model and -76.3, -75.9 and -75.6 dB from NumPy on noise at 2^10, 2^11 and 2^12 (`fft_unit`), bit-exact and -74.0 dB at 2^17 (`dv/unit/fft/run_full.sh`), overflow per stage as the model gives it, and `square_overflow` passes | `make coverage`, `make targets` |
| Twiddles, every index at 2^10 to 2^17 | 16-bit, within one LSB of the exact value | 1 LSB at the +1 clamp, below 0.77 LSB elsewhere (`twiddle_unit`) | `make coverage` |
| Separation and reorder, 2^10 to 2^12 | bin k paired with N-k, bin 0 with itself, natural channel order, 4 channels per cycle and polarization | every channel matches the model and NumPy over both mapping parities (`separate_unit`), and `tones_dc_nyquist` passes | `make coverage` |
| Stokes | XX, YY, Re XY and Im XY, saturated to 16 bits and counted | every product and saturation count matches the model (`stokes_unit`), and so does the count in every top-level header | `make coverage` |
| Spectral kurtosis, 2^10 | S1 and S2 per channel and polarization over M = 16 to 256 spectra, only unflagged channels released, flag counts per channel | every record and filterbank beat matches the model in `release` (M = 16), `m256` and `s2sat` (`sk_integrator_unit`), and `sk_long` (M = 256) and `commit_m_range` pass | `make coverage` |
| Long integrator, 2^10 | 32-bit sums, one buffer, L of 64 or more, dump rolling across the 16 channel blocks, first spectrum number in each record | every ring 0 record matches the model, at L = 64 to 1,024 in the top-level runs and L = 65,536 in `long` (`sk_integrator_unit`) | `make coverage` |
| Integration count per channel, 2^10 | L minus M times the channel's flagged blocks (blanked blocks also subtract) | exact in every record of `count` and `long` (`sk_integrator_unit`), and `kfs_integrator_checker` asserts L/M release passes per integration in every run | `make coverage` |
| Filterbank, 2^10 | Stokes I over C = 1 to 64 channels and S = 1 to 256 spectra, gain and offset, 8, 4 or 2 bits, latest kurtosis mask | every record matches the model in `fb_wide` (C = 64, S = 256, 8 bits), `square_overflow` (4 bits), `test_source` (2 bits), `random_config` and `filterbank_unit` | `make coverage` |
| Output DMA, 2^10 | 32 writes outstanding, interrupts coalesced per ring | 32 bursts outstanding in `outstanding_limit` and never more (`a_outstanding_max` in every run, also proved by `make formal`), ring interrupts on the pin to the cycle in `irq_count`, `irq_timeout`, `irq_settings` and `irq_settings_random` | `make coverage` |
| Control, 2^10 | shadow registers committed together at an armed spectrum, start on PPS, PPS latching, noise diode with blanking, statistics counters | `commit_running`, `commit_each`, `late_arm`, `arm_after_start`, `arm_start_pulse`, `pps_start_early`, `pps_start_late`, `pps_headers`, `diode_schedule` and `taint_first_block` pass, and all 14 counters match the model at the end of every top-level run | `make coverage` |
| Spectrum order at each channel block | every spectrum reaches each block exactly once and in order | asserted by `kfs_sk_checker` in every top-level run and in `sk_integrator_unit`, with no failure | `make coverage` |
| Corner cases, 2^10 | tones at DC and N/2, full-scale square wave, armed changes while running, PPS missing or doubled, ring full across several integrations, reset mid-spectrum | `tones_dc_nyquist`, `square_overflow`, `commit_running`, `commit_each`, `commit_m_range`, `pps_missing`, `pps_doubled`, `ring_full`, `ring_full_both` and `reset_mid_spectrum` pass | `make coverage` |
| Reset, 2^10 | reset alone, in mid-traffic, and an access in the first cycle after it ends | `reset_first_cycle` (accesses in the first cycle after `rst_n` rises and after the internal reset releases), `reset_mid_spectrum`, `halt_reset_running` and the reset probe pass, as do the reset cases of the ingress, PFB, separation, DMA and control unit tests | `make coverage` |
| Transient search, top level at 2^12 (14 cases) and 2^13 (`search_heaviest_13`, V = 256) | a dispersed pulse found at its trial, width and time, Gaussian noise, the queue past 64 with drops, back-to-back pops, commit, stop and reset in mid-search, a commit from the heaviest load to C = 1 and to a faster S, gains after the curve, a curve with its smallest entry above 0, a restart after a pulse, a curve write right after CHAIN_BUSY falls, every refusal, a curve write while running, the heaviest admitted load | the 15 cases pass: queue entries in order, drop counts, SEARCH_STATUS, interrupts and counters match the model, every filterbank record matches it, and the pulse cases match the NumPy brute force. `kfs_dedisp_checker` asserts the walk deadline, the overlay port and the queue in every run | `make coverage` |
| Transient search, reference configuration at 2^17 (`search_reference`: V = 4,096, C = 16, S = 2, 8 bits, N_DM = 64, W = 8, delays 0 to 819, 850 records) | admitted, no time sample skipped, the pulse found at its trial, width and time, the queue as the model gives it | admitted; 850 of 850 ring 1 records and the queue readouts match the model; the model's queue holds 11 entries, the best at trial 37, width 2^3 = 8 and spectrum 603 (the pulse was planted at trial 37, width 8 and output time 300), its series match the NumPy brute force, and the float search finds the pulse at S/N 21.9, largest process 2.2 GB | `make targets` |
| Transient search, SRAM added | the total at or below 44,000,000 bits with the new arrays in the report | delay curve 65,536 bits (8 fakeram7_256x32) and candidate queue 8,192 bits (2 fakeregfile_64x64), total in the SRAM row | `make synth` |
| Lint by Verilator `-Wall` and slang at 10 and 17, Verible formatting | clean, every waiver with a reason | pass | `make lint` |
| Elaboration by Yosys at 10 and 17 | no latch, combinational loop, undriven or multiply driven net | pass | `make elab` |
| Top-level runs, the 109 scenarios of the suite (94 at 2^10, 14 search cases at 2^12, `search_heaviest_13` at 2^13) and the reset probe, each matched with the model record for record, pin by pin, cycle by cycle on the interrupt pin and counter by counter | all pass | 110 of 110 | `make coverage` |
| Unit tests and the model's own tests, the other 20 entries of `dv/tests/suite.txt`, the constraint check `link_hold` among them | all pass | 19 of 20 in that run, `dedisp_run_unit` among them (run ends at every cycle of the admission and of a walk, reads in flight, old value beats, a close in E, a value-store word's last beat in a refused run's verdict cycle, 65,600 time samples, commits in the walking phase, walks at their deadline). `fft_unit` stopped at its then limit of 900 s on the loaded machine and passed alone afterwards with coverage (240 s, Coverage note, Run time in CI) | `make coverage` |
| Stated targets in CI | measured by the tests | at reduced size only: no drop at full rate on the RTL at 2^10 (`full_rate`, 5 ring 0 and 398 ring 1 records), and on the model the -60 dB error at 2^10 and the X-only tone at 2^12 (`model_unit`) and the default shift schedule at 2^10 to 2^17 (`fft_unit`). The 2^17 rows above run outside CI | `make coverage` |
| Line and branch coverage, the suite | 90% each, every exclusion with a reason, the test plan's cover points | 99.1% lines, 98.2% branches, cover points all hit but `filterbank_record_aborted` (Known issues), the run ends that only `dedisp_run_unit` reaches counted from its own cover module, 29 points excluded by 20 rules, each with its reason | `make coverage` |
| Planted faults, the 48 rows of `dv/mutants/mutants.tsv` (24 control, 24 data, rows 41 to 52 on the search's lines) | every one caught, at most two waived as equivalent | 47 of 48 caught. Row 22 survives its test and is proved equivalent by eqy (`dv/mutants/mutant_22.eqy`), the one waiver | `make mutants` |
| Formal proofs of the shadow-register commit, DMA outstanding writes and record atomicity, and of the transient search's overlay port and candidate queue | every task passes, a bounded one with its depth | 36 of 36 tasks pass. Unbounded: the commit and APB progress, the DMA write master with a free slave that may break AXI4, and the slot rule, outstanding-write tracking and record atomicity for each ring alone and both rings together (at most 7 records per ring and 7 bursts outstanding), every table answer within its unit's bound, the delay curve table included, and by induction that the search's overlay port leaves the filterbank's cycles and table bound unchanged (a miter against the filterbank without the port) and that the candidate queue loses, duplicates and reorders nothing. Bounded: the DMA system task at 28 cycles. Reachability covers reached | `make formal` |
| Wall time of `make ci` | about half an hour | 3,471 s in CI on commit 622ac4c. The last `.ci/run` here, on a clean clone of commit 65f48a5 with CI=true and an empty HOME, beside two to four layout runs, passed in 2,498 s (lint 38 s, elab 49 s, coverage 1,455 s, mutants 949 s, formal beside them) | `make ci` |
| Layout, sign-off at the slow (WC) and fast (BC) corners | every piece routed, no router DRC violation, no negative setup or hold slack, with separate minimum and maximum delays on all ports | With the port budgets that compose (minimum input delay 0, minimum output delay -26 ps), 41 of 47 pieces pass on the RTL of this tree, among them both DMA rings with the ring geometry repair (ring 0 at 13: 59,523 cells, setup +261.0/+740.2 ps, hold +46.8/+22.1 ps at WC/BC), `kfs_ctrl` on the repaired PPS checker (17,441 cells, setup +436.2/+748.3 ps, hold +25.4/+9.7 ps), `kfs_dedisp_walk_frame`, lane stage 1, `kfs_pfb_memory` and `kfs_sk_control`, the last on its second attempt with a larger hold buffer limit. 16 of the 41 rows come from a sign-off that timed BC without the routed wires (Known issues). The other 6 pieces passed only with the earlier budgets (minimum +130 ps on inputs and outputs), which do not compose (Known issues) | `make pnr` |
| Synthesized netlist in a top-level test, and reset from X in Icarus | pass | every layout piece of `kfs_fft` (in two builds), the four layout pieces of `kfs_separate` at 13 (one build), `kfs_dma` whole at 10 and by its pieces at 13, the eight pieces of `kfs_pfb`, `kfs_stokes` and `kfs_sk` (one build), the eight search pieces with `kfs_filterbank` at 13 (one build, `search_heaviest_13` with 291 of 291 ring 1 records and 24 queue entries, and `white_noise_13`), and `kfs_ctrl` (synthesized, and routed by `make pnr`, both on this tree), `kfs_ingress`, `kfs_filterbank` and `kfs_stokes` with `kfs_integrator` as whole units at 10 pass their cases against the model and the reset check, as does the routed `kfs_integrator` (also with `commit_before_dump` and `stop_before_dump`). `kfs_pfb` and `kfs_sk` whole pass the reset check | `make netlist` |

Rows whose target is `make lint`, `make elab`, `make coverage`, `make mutants`,
`make formal` or `make ci` come from the last `.ci/run`, on a clean clone of
commit 65f48a5. After it came changes to the README and the notes and the
hold buffer limit of `kfs_sk_control`'s layout, which CI does not run. The dB and LSB figures of the FFT
and twiddle unit tests are those given in their notes.

The `make timing` rows of `kfs_ctrl`, `kfs_dma`, `kfs_ingress`,
`kfs_filterbank` and `kfs_dedisp`, the `make synth` rows of `kfs_ctrl` and
`kfs_dma` and the SRAM bits of every unit were measured on the RTL of this
tree. The other rows come from earlier commits, which the Synthesis and
Timing notes name. Since then the RTL of those units has changed only in checkers and
comments, in search additions to the package that they do not use, in a RAM
wrapper option that gives the same macros at full size, and in the name of
one local parameter of `kfs_sk_channel` (`S2_MAX`). The top level is
not timed as one block. Hold and reset removal are checked in layout, piece
by piece, and between pieces laid out with the composed port budgets they
follow from those budgets while the skew between pieces stays within 26 ps
(see Layout).

The `make targets` figures (`full_size`, `search_reference`, the target
measurements with `full_rate_full_size`, and the FFT unit test at 2^17) were
measured on the RTL with the walk frame's local reset release. That RTL
predates the walk frame's one-hot lane select, which keeps its function, the
two run-end fixes of the search, which touch only refused runs and a run end
in the verdict cycle (Design review note, Run end in the RTL), and the repairs
of the PPS checker and the ring geometry.

Figures are measured on the RTL, except the X-only tone and the model checks
in the row on targets in CI, which are the reference model's.

The Synthesis note gives the bits, macros, cells and area per unit, the
Timing note the slack per unit and the check of paths between units, the
Coverage note the coverage and run times, the Formal proofs note the proofs,
the Layout note the layout pieces, the Reference model note the model's
figures and the Netlist tests note the netlist tests.

## Layout

`make pnr` lays out the design piece by piece from `syn/config.mk` and
`syn/constraint.sdc`, and `syn/pnr_check.py` fails a piece unless every net
is routed, the router reports no DRC violation, setup and hold slack are not
negative at the slow (WC) and fast (BC) corners with extracted parasitics,
and every port has its own minimum and maximum delay in the written SDC. A
piece is a whole unit or a submodule with its parameters, at the smallest
size that keeps it near 30,000 cells, because detailed routing of the
largest pieces takes up to 21 GB of this machine's 23 GB (Layout note,
Memory). Most pieces are at `LOG2_POINTS`=10. `kfs_separate` and ring 0
of `kfs_dma` are at 13, where their RAM banks are macros rather than flops,
and `kfs_dedisp_curve` is at 14, the smallest size at which its RAM is a
macro.
The reorder banks of `kfs_separate` take one macro each there (32 per half
of the buffer), because a half with four small macros per bank needed more
memory in detailed routing than this machine has (Layout note, Reorder
buffer). At full size the shape of those banks does not change.
Units that stay larger at 10 (the FFT, PFB, Stokes, SK, DMA and search) only connect
submodules, and those are laid out one by one. Every flop of the design sits
in some piece, the reset synchronizer of `kfs_top` included, and the only
gates outside the pieces are two of `kfs_top` (the OR into `chain_busy` and
the AND of the spectrum overflow). A piece takes the parameters of its
instances, so the FFT pieces carry the `LATENCY` that `kfs_fft` gives each
lane stage, rotator frame and the cross-lane stage at 10. The Layout note
lists the pieces with their cell counts and results.

The minimum port delays compose across a link (Synthesis note,
Constraints). Each receiving piece assumes that an input changes no earlier
than the clock edge at its reference flop, and each sending piece holds its
outputs for 26 ps after its own edge, which covers the clock skew between the
reference flops of two pieces up to that budget. So for the pieces laid out
with these budgets, hold between pieces and removal of the synchronized
`rst_n` follow from each piece's own sign-off, as the suite's `link_hold`
check shows on small netlists (Layout note, Port delays).

## Status

Every feature of the requirements is built and runs at the top level, and
every target is met or listed below. No data corruption or hang is known
with an AXI slave that keeps the AXI4 rules, and a slave that breaks them is
detected and halts the DMA, except for the one case listed below. Of the
later work, the transient search is built, and its open points are listed
below. Release 1.0 is the tree at commit 6fdab27, without the transient
search.

## Known issues

- `make ci` takes longer than the half hour it aims at: 3,471 s in the last
  CI and 2,498 s in the last `.ci/run` here, beside layout runs.
- Layout runs at reduced size, piece by piece (see Layout). `kfs_separate`
  at 13 (42,655 cells, 256 RAM macros) had no layout whole, and a half of its
  reorder buffer with 128 small macros did not fit this machine of 23 GB in
  detailed routing either. Its halves are laid out with one macro per bank,
  which the full-size design also has. With the earlier port budgets the
  low half passed on its second attempt, after its hold repair target was
  raised to 30 ps.
- Layout with the port budgets that compose is not complete: 6 of the 47
  pieces have not been laid out with them (`kfs_ingress`, `kfs_integrator`,
  `kfs_filterbank`, lane stage 0 and both halves of the reorder buffer), and
  their sign-off figures come from the earlier budgets, which left 260 ps of
  every link's hold check to neither side. They need 12 to 21 GB each in
  routing, and the reorder halves must run alone on this machine. The 26 ps
  skew budget between pieces is not measured, because the top level is not
  laid out.
- Until commit 65f48a5 the layout sign-off read the routed parasitics for the
  WC corner only and timed BC without wires. 16 rows with the composed
  budgets and the 6 rows with the earlier ones come from that check, and
  their runs are not on this machine to be checked again. On the 13 pieces
  checked both ways, the wires at BC took up to 30.1 ps from BC setup and
  added up to 3.8 ps to BC hold, and every slack stayed positive (Layout
  note, Sign-off check).
- The check of paths between units ran on five units timed on this tree and
  bounds for the other six, whose rows come from earlier commits with the
  same logic (Timing note, Results). `make timing` has not run over every
  unit on one commit.
- X-only noise leaves the total Y power 80.06 dB below the total X power,
  which meets the 80 dB line, but not every channel on its own. Over 8
  spectra of white noise the per-channel ratio has its median at 80.1 dB,
  its worst channel at 70.0 dB, and 48% of channels less than 80 dB down
  (64 spectra: worst 75.9 dB, 48%), as `make model` prints. The leakage is
  FFT rounding noise, flat across the band, against a per-channel X power
  that varies from spectrum to spectrum, so about half the channels fall
  below the mean ratio. Every channel of an 8-spectrum run would need about
  10 dB more, two more bits of FFT data and one or two more twiddle bits,
  and the wider delay lines do not fit the 44 Mbit limit.
- CI measures the stated targets at reduced size only (see the row on
  targets in CI), and `make targets` has not run on the RTL of this tree.
- No netlist of `kfs_top` exists, so no netlist test covers the whole block
  at once, and the netlist tests are zero-delay. The FFT pieces ran in two
  builds, each with the other half of the FFT as RTL.
- Record atomicity, the slot rule and the outstanding-write tracking are
  proved unbounded, for each ring alone and for both rings together on
  `kfs_dma`, in runs with at most seven records per ring and seven bursts
  outstanding. Above that they rest on their assertions in simulation.
- A write response that breaks AXI4 halts the DMA until reset, but one case
  cannot be told from a legal response: a slave that answers one burst
  twice while a later burst has already sent its WLAST. The duplicate is
  taken as the later burst's response, and until a response is found
  illegal a record may be published before its last words are written. No
  AXI4 master with one ID can see this.
- An ARM is refused for about five frames after a start (STATUS.START_LOADING,
  Interface note, Commit), so the earliest spectrum that a commit made after
  a start can name is about 6 at full size.
- The transient search: the netlist test of the search runs
  at 13, not at the sizes of its layout pieces, and its build leaves out the
  checkers of the search and the filterbank. `kfs_dedisp_boxcar` and
  `kfs_dedisp_curve` have 633 and 616 lines that are neither blank nor
  comment, a little over the guide of about 600 for a submodule.
- The fault that the refusal's value-store fix mends (Design review note,
  Run end in the RTL) is reached at one point only. `refusal_store` of
  `dedisp_run_unit` puts the last beat of value-store word 0 in the verdict
  cycle at LOG2_POINTS 12, C = 16 and S = 1, and fails with the fix undone on
  a copy. The verdict cannot be moved cycle by cycle across a word's beats at
  the unit's ports, so no case has it on the last beat of a later word or
  while a complete word still waits in the store queue (Transient search
  note, Tests).
- The mutant table has 48 rows. Its first draw gave 18 of 30 rows in control
  logic, rows may not leave the table, so six data rows were drawn to bring
  it to half. The search's 12 rows were drawn on its new lines only, in
  `rtl/dedisp` and in the lines it added to the filterbank and control
  (Coverage note, Mutants).
- The cover point `filterbank_record_aborted` is reached only in the
  filterbank unit test (`dv/coverage/known_missed.txt` gives the reason).
