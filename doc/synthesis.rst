Synthesis
=========

We synthesize every unit on its own at full size (``LOG2_POINTS`` = 17) with
the synth step of the stock OpenROAD flow on ASAP7. The RAM wrappers are built
with ``KFS_ASAP7_MACROS`` defined, so every array over 4,096 bits is tiled from
the PDK's fakeram7 and fakeregfile stand-in macros and smaller arrays stay in
flops. ``make synth`` runs ``syn/run_synth.sh``, which synthesizes two units at
a time, and then ``syn/report.py``, which prints the results table and writes
it to ``build/synth/report.txt``.

RAM wrappers
------------

Every RAM of the design is a ``kfs_ram_sp`` (one port) or ``kfs_ram_1r1w``
(one read and one write port) instance. Both have the read latency
``RAM_READ_LATENCY`` of ``kfs_pkg``, which is three cycles, and every unit
counts its RAM timing from that constant.

==========================================  =========================================
Case                                        Result
==========================================  =========================================
Read issued in cycle t                      word on the read data from cycle t+3
No read arriving                            read data holds the last word read
Write in cycle t                            seen by every read issued in t+1 or later
``kfs_ram_sp`` write                        read data unchanged
``kfs_ram_1r1w`` read and write of one
address in the same cycle                   read data undefined, never relied on
==========================================  =========================================

A ``READ_LATENCY`` parameter above three adds output registers, and a value
below three stops elaboration. The three cycles are spent as follows.

- Cycle t+1. The address, enables and write data sit in port registers. Each
  block of at most 32 macros has its own copy, so no register drives more
  than 32 macro pins. The tile row is decoded from the copy in front of the
  macros.
- Cycle t+2. The macros are read. A one-hot row select, registered from its
  own copy of the row address, is held once per 32 bits of read data.
- Cycle t+3. The row multiplexer is an AND-OR of the macro outputs under the
  one-hot select, and its result is registered. That register loads only for
  a read, which gives the hold behaviour.

The row select, the read register and any extra output registers sit in
``kfs_ram_read_mux``, which both wrappers instantiate. The flop form feeds it
its array word as a single tile row.

Without ``KFS_ASAP7_MACROS``, and for arrays of 4,096 bits or less, the array
is made of flops with the same three registers and the same behaviour, so
simulation and synthesis agree cycle for cycle.

The macro shape of an array is chosen for the least macro capacity. Among
shapes of equal capacity the one with fewer macros wins, and then the one with
fewer tile rows, which keeps the read multiplexer small.

Flow settings
-------------

One configuration (``syn/config.mk``) serves every unit. The run script sets
the unit, its file list and its top parameter through the environment, and
the flow's work area for each unit is ``build/synth/<unit>/``.

- The frontend is slang (``SYNTH_HDL_FRONTEND = slang``) with
  ``-D KFS_ASAP7_MACROS``. ``LOG2_POINTS`` reaches the top through
  ``VERILOG_TOP_PARAMS``. ``kfs_stokes`` has no size parameter and gets none.
- ``SYNTH_ARGS = -noabc`` skips the ABC pass inside Yosys's generic script.
  The flow's own ABC mapping still runs once at the end against the 2,604 ps
  clock, and it takes about 90% of the run time.
- The standard cells are the RVT NLDM libraries at the slow corner
  (``CORNER = WC``).
- All twelve macro shapes of ``kfs_macro_pkg`` are listed in
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, although a unit uses only a few.
  The shape case in the macro shims names every shape, and slang refuses the
  shim if any of them is undefined, even in a branch that is not taken.
- The file list of a unit is ``kfs_pkg``, ``kfs_macro_pkg``, the two macro
  shims, the two RAM wrappers and their read multiplexer
  (``kfs_ram_read_mux``), followed by the unit's own lines of ``rtl/kfs.f``.
- The flow's memory check is left at its default of 4,096 bits, so an array
  over that size that does not go through a wrapper stops the unit.

Constraints
-----------

``syn/constraint.sdc`` is shared by every unit. The port budgets assume that
a unit's neighbour launches and captures on the same clock edge, so each side
of a unit boundary takes 30% of the cycle. The minimum delays keep the hold
checks meaningful at the ports.

====================================  ===========  ===========
Constraint                            Maximum      Minimum
====================================  ===========  ===========
``clk`` period                        2,604 ps
Input delay, every input but ``clk``  781 ps       130 ps
Output delay, every output            781 ps       130 ps
Input delay, ``pps``                  1,302 ps     260 ps
====================================  ===========  ===========

PPS arrives retimed to ``clk`` by the board and is registered once without a
synchronizer, so it is timed as a synchronous input. Its board path is longer
than a unit neighbour's, so it gets half the cycle. The constraint only
applies to ``kfs_ctrl``, the one unit with a ``pps`` port.

Counting bits and area
----------------------

- Logical bits are the sum of ``WIDTH`` x ``DEPTH`` over every ``kfs_ram_sp``
  and ``kfs_ram_1r1w`` instance above 4,096 bits. They are read from the
  hierarchy that slang elaborates from the same files, define and parameter
  (``build/synth/<unit>/hierarchy.json``).
- Macro bits and macro counts come from the fakeram7 and fakeregfile
  instances in the synthesized netlist, each at its nominal size.
- The report checks that the macro counts of the netlist agree with
  ``synth_stat.txt``, that every macro lies below exactly one counted wrapper,
  and that every counted wrapper holds at least its logical bits in macros.
- Cell area is the chip area of ``synth_stat.txt`` minus the Liberty area of
  the macros. Macro area is given separately.
- The SRAM check compares the total of logical bits with 44,000,000 bits.
  It needs only the elaborated hierarchy, so it runs even when a unit stops
  later in the flow.

``make synth`` exits non-zero when a unit fails, a report cannot be read, a
cross-check disagrees or the total is over the limit.

Results
-------

The figures below were printed by ``syn/report.py`` after
``syn/run_synth.sh`` had run the units listed, one at a time, which is what
``make synth`` runs. They are for the RTL with the three-cycle RAM wrappers.
Bits are logical bits as the RTL declares them, and macro bits are the
nominal capacity of the stand-in macros that hold them.

.. list-table::
   :header-rows: 1
   :widths: 14 13 13 26 12 12 10

   * - Unit
     - Logical bits
     - Macro bits
     - Macros
     - Cell area (µm²)
     - Macro area (µm²)
     - Wall time (s)
   * - ``kfs_ingress``
     - 16,384
     - 16,384
     - 2 fakeram7_256x32
     - 4,529.3
     - 688.0
     - 226
   * - ``kfs_pfb``
     - 11,010,048
     - 11,010,048
     - 96 fakeram7_256x256, 576 fakeram7_256x32
     - 15,694.1
     - 462,316.1
     - 534
   * - ``kfs_fft``
     - 4,673,664
     - not finished
     -
     -
     -
     -
   * - ``kfs_separate``
     - 4,718,592
     - 5,111,808
     - 64 fakeram7_2048x39
     - 5,974.3
     - 214,646.8
     - 122
   * - ``kfs_stokes``
     - 0
     - 0
     - none
     - 10,552.3
     - 0
     - 678
   * - ``kfs_sk``
     - 10,027,008
     - 10,133,504
     - 1,216 fakeram7_256x32, 128 fakeram7_64x21
     - 20,975.1
     - 425,509.4
     - 1,345
   * - ``kfs_integrator``
     - 9,437,184
     - 9,437,184
     - 1,152 fakeram7_256x32
     - 7,918.7
     - 396,270.7
     - 237
   * - ``kfs_filterbank``
     - 3,145,728
     - 3,186,688
     - 1,152 fakeram7_64x21, 1,024 fakeram7_64x25
     - 9,213.1
     - 133,810.6
     - 523
   * - ``kfs_dma``
     - 786,432
     - 786,432
     - 96 fakeregfile_128x64
     - 12,371.5
     - 26,418.0
     - 407
   * - ``kfs_ctrl``
     - 0
     - 0
     - none
     - 1,631.2
     - 0
     - 162

The ``kfs_pfb`` and ``kfs_separate`` rows are from a later run of those two
units on the final RTL, and the ``kfs_ctrl``, ``kfs_dma`` and ``kfs_ingress``
rows are from before their last timing and diode changes, which add or move
a few registers only. The synthesis of ``kfs_fft`` at full size passes the
flow's memory check and generic synthesis, but its final cell mapping (about
630,000 cells) did not finish in two runs, the longer one stopped by its limit
of 5,400 seconds (``KFS_SYNTH_TIMEOUT``), so ``make synth`` does not yet exit
zero. Logical bits come from the elaborated hierarchy of
every unit, and their total is 43,815,040 bits against the limit of
44,000,000.

Notes on the figures:

- ``kfs_fft`` keeps its delay lines of fewer than 128 words (16 to 64 words
  of 288 bits) as shift chains in one packed vector and each twiddle table as
  one constant per entry bit. Flop rings and case tables of those sizes
  become memories over 4,096 bits, which the flow's memory check refuses. The
  largest memory that Yosys collects in the unit is 1,152 bits.
- ``kfs_sk`` now passes, because its packed pipeline copy ``old_q`` stays in
  flops. Its 8-bit mask RAM of 8,192 words takes 128 fakeram7_64x21, which
  hold 172,032 bits for 65,536, because no stand-in shape is narrower.
- The port registers, row selects and read registers of the wrappers add
  flops to every unit with macros. ``kfs_ingress`` grew from 4,416.5 to
  4,529.3 µm² and ``kfs_dma`` from 12,029.4 to 12,371.5 µm², partly for the
  longer forwarding history of the histogram and the deeper output queue of
  the DMA. ``kfs_integrator`` fell from 17,607.1 to 7,918.7 µm² and
  ``kfs_filterbank`` from 13,504.0 to 9,213.1 µm². We have not traced which
  part of the old wrappers the difference came from.
- With the tie-break on tile rows, 128 x 64 and 256 x 32 tilings of equal
  capacity and count now go to fakeram7_256x32, with half the rows. This moves
  the FFT's RAM delay lines and the integrator RAM (1,152 macros, as before)
  to that shape.
- The reorder buffer of ``kfs_separate`` is 64 single-port banks of 2,048
  words of 36 bits, and each bank is exactly one fakeram7_2048x39. Every
  fakeram7 shape has the same Liberty area per bit (0.042 µm²), so the macro
  area follows the macro bits, and 2048x39 leaves the fewest bits unused on a
  36-bit word. The two-port buffer it replaces took 4,096 fakeregfile_32x46
  (6,029,312 macro bits, 337,563.6 µm² of macro area, 30,206.5 µm² of cells).
- Macro area dominates every unit with memory. The fakeram figures are
  stand-ins and say nothing about the density of a real memory compiler.
- Wall times are for one unit at a time beside a timing run on a shared
  8-core machine, and they vary by up to a factor of two between runs.

What was not run
----------------

- The netlists of ``make synth`` are not timed, because their nets are not
  buffered yet. ``make timing`` synthesizes each unit again, builds the fanout
  trees and times it, as the note on timing at 384 MHz describes.
- The top level is not synthesized as one block, only unit by unit.
- The SDC is read by OpenROAD when the flow writes ``1_synth.odb``, which
  checks its syntax and port names but not the paths.
