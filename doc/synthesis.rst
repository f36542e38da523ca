Synthesis
=========

We synthesize every unit on its own at full size (``LOG2_POINTS`` = 17) with
the synth step of the stock OpenROAD flow on ASAP7, keeping the hierarchy of
larger modules through mapping. The RAM wrappers are built
with ``KFS_ASAP7_MACROS`` defined, so every array over 4,096 bits is tiled from
the PDK's fakeram7 and fakeregfile stand-in macros and smaller arrays stay in
flops. ``make synth`` runs ``syn/run_synth.sh``, which synthesizes two units at
a time (``KFS_SYNTH_JOBS``), and then ``syn/report.py``, which prints the results table and writes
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
  The flow's own ABC mapping still runs at the end, with its speed script
  against the 2,604 ps clock, once per module that keeps its hierarchy.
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
- Synthesis is hierarchical. ``syn/run_synth.sh`` passes
  ``SYNTH_HIERARCHICAL=1``, ``SYNTH_MINIMUM_KEEP_SIZE=1000`` and
  ``SYNTH_CANONICALIZE_TCL=syn/synth_share.tcl`` to the flow, which the next
  section explains. These settings stay out of ``syn/config.mk`` because
  ``make pnr`` reads that file too.

Hierarchical mapping
--------------------

We map every unit hierarchically, so that each distinct module goes through
ABC once, whatever its number of instances. Flat mapping of ``kfs_fft``, in
one ABC run of the flow's speed script over the whole unit, did not finish in
two earlier runs, the longer one stopped at 5,400 seconds. The same method is
used for every unit, so that the figures of all units compare.

- The slang frontend gives every instance its own module, named after its
  instance path, even where the parameters are equal. ``syn/synth_share.tcl``
  runs in the flow's canonicalize step and merges modules whose RTLIL is
  equal except for the module name and the numbering of private names. It
  repeats until nothing merges, so that parents of merged modules can merge
  in turn. A merged module is named after its source module with a
  ``$shared<n>`` suffix. In ``kfs_fft`` at full size this step of ``make
  synth`` merges 787 of the 861 elaborated modules (the top included), so 74
  remain, and the 124 butterflies, the 55 rotator multipliers and the 13
  twiddle generators are one module each.
- ``SYNTH_HIERARCHICAL=1`` keeps every module whose estimated size is over
  ``SYNTH_MINIMUM_KEEP_SIZE`` NAND2 equivalents through mapping, and flattens
  smaller ones into their parent. The threshold of 1,000 is the ASAP7
  platform's default (``KFS_SYNTH_KEEP_SIZE`` overrides it).
- No logic is optimized across a kept module's boundary, so a kept module
  mapped once is the same gates in every instance. Constant inputs, such as
  the rotation control of a butterfly in a stage that never rotates, are not
  propagated into it, so the cell area can be larger than a flat mapping
  would give.

``make timing`` maps the same units by its own Yosys script
(``syn/timing_unit_synth.tcl``), and for ``kfs_fft`` that finished flat. It
runs Yosys's generic ``synth`` with its internal ABC pass on the flattened
unit, and then one ``abc -D 2604`` run with Yosys's default Liberty script,
which restructures and maps once. The flow's speed script repeats
restructuring and mapping five times, and it was this final mapping that did
not finish on the flat FFT. We do not take ``make synth``'s figures from the timing route,
because its mapping differs from the flow's (no Kogge-Stone adder map, a
different ABC script), its statistics read no macro Liberty, and it skips the
flow's memory check. ``make synth`` stays on the flow's own synthesis step,
which the layout also runs.

Constraints
-----------

``syn/constraint.sdc`` is shared by every unit. The port budgets assume that
a unit's neighbour launches and captures on the same clock edge, so each side
of a unit boundary takes 30% of the cycle. The minimum delays of the two
sides add up to a hold check of the link. A receiving unit assumes that an
input can change at its own clock edge (minimum input delay 0), and a sending
unit holds every output until 26 ps after its own edge (minimum output delay
-26 ps). The 26 ps (1% of the cycle) is the clock skew between the reference
flops of two units that the sender covers, and the tree that joins the units
must keep them within it.

================================================  ===========  ===========
Constraint                                        Maximum      Minimum
================================================  ===========  ===========
``clk`` period                                    2,604 ps
Input delay, every input but ``clk`` and ``pps``  781 ps       0 ps
Output delay, every output                        781 ps       -26 ps
Input delay, ``pps``                              1,302 ps     260 ps
================================================  ===========  ===========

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
  instances in the synthesized netlist, each at its nominal size. The report
  expands every instance of every kept module from the top, so each macro is
  counted once per instance with its full hierarchical path.
- Cells and cell area come from the design hierarchy summary of
  ``synth_stat.txt`` (Yosys ``stat`` with the Liberty files), which counts
  every instance of a kept module. Cells are the cell count there minus the
  macros, and cell area is the chip area of the top minus the Liberty area of
  the macros. Macro area is given separately.
- The report checks that the macro counts of the netlist agree with
  ``synth_stat.txt``, that every macro lies below exactly one counted wrapper,
  that every counted wrapper holds at least its logical bits in macros, and
  that the cells and area of each module alone, summed over its instances in
  the netlist, give the totals of the summary.
- The report also lists every kept module with its number of instances and
  the cells and area of one instance, its submodules and macros included.
- The SRAM check compares the total of logical bits with 44,000,000 bits.
  It needs only the elaborated hierarchy, so it runs even when a unit stops
  later in the flow.
- ``syn/run_synth.sh --elaborate <units>`` runs slang alone for the units
  named, which is all the SRAM check needs. The report counts their bits and
  marks them ``elab``, and it still exits non-zero, because they were not
  synthesized.

``make synth`` exits non-zero when a unit fails, a report cannot be read, a
cross-check disagrees or the total is over the limit.

Results
-------

The units were synthesized one or two at a time, on different commits. Each
row below is the one that ``syn/report.py`` printed from the run of
``syn/run_synth.sh`` for that unit, on the RTL of the commit in the RTL
column, and the totals are the sums of the rows. The wall times are those of
these runs, most of them beside layout runs.

Bits are logical bits as the RTL declares them, and macro bits are the
nominal capacity of the stand-in macros that hold them. Cells are standard
cells, every instance of a kept module counted.

.. list-table::
   :header-rows: 1
   :widths: 14 11 11 22 10 10 10 7 8

   * - Unit
     - Logical bits
     - Macro bits
     - Macros
     - Cells
     - Cell area (µm²)
     - Macro area (µm²)
     - Wall time (s)
     - RTL
   * - ``kfs_ingress``
     - 16,384
     - 16,384
     - 2 fakeram7_256x32
     - 32,676
     - 4,586.2
     - 688.0
     - 111
     - 1ea3110
   * - ``kfs_pfb``
     - 11,010,048
     - 11,010,048
     - 96 fakeram7_256x256, 576 fakeram7_256x32
     - 123,450
     - 16,480.1
     - 462,316.1
     - 700
     - 1ea3110
   * - ``kfs_fft``
     - 4,673,664
     - 4,682,496
     - 558 fakeram7_256x32, 21 fakeram7_64x28, 9 fakeram7_128x64
     - 913,618
     - 121,372.5
     - 196,619.7
     - 864
     - 3327708
   * - ``kfs_separate``
     - 4,718,592
     - 5,111,808
     - 64 fakeram7_2048x39
     - 40,797
     - 6,015.1
     - 214,646.8
     - 50
     - 6860f54
   * - ``kfs_stokes``
     - 0
     - 0
     - none
     - 83,590
     - 10,468.1
     - 0
     - 144
     - 1ea3110
   * - ``kfs_sk``
     - 10,027,008
     - 10,133,504
     - 1,216 fakeram7_256x32, 128 fakeram7_64x21
     - 150,084
     - 22,080.7
     - 425,509.4
     - 305
     - 1ea3110
   * - ``kfs_integrator``
     - 9,437,184
     - 9,437,184
     - 1,152 fakeram7_256x32
     - 54,968
     - 8,339.2
     - 396,270.7
     - 90
     - 6b530dc
   * - ``kfs_filterbank``
     - 3,145,728
     - 3,186,688
     - 1,152 fakeram7_64x21, 1,024 fakeram7_64x25
     - 67,994
     - 9,279.8
     - 133,810.6
     - 148
     - 01536f5
   * - ``kfs_dedisp``
     - 73,728
     - 73,728
     - 8 fakeram7_256x32, 2 fakeregfile_64x64
     - 122,343
     - 16,792.4
     - 3,210.5
     - 355
     - 38ccb29
   * - ``kfs_dma``
     - 786,432
     - 786,432
     - 96 fakeregfile_128x64
     - 92,178
     - 13,252.6
     - 26,418.0
     - 215
     - 670768f
   * - ``kfs_ctrl``
     - 0
     - 0
     - none
     - 16,251
     - 2,145.5
     - 0
     - 82
     - 670768f
   * - Total
     - 43,888,768
     - 44,438,272
     - 6,104 macros
     - 1,697,949
     - 230,812.2
     - 1,859,489.8
     - 3,064
     -

The logical bits of every row were counted on the RTL of commit 670768f.
``syn/report.py`` read them from ``kfs_ctrl`` and ``kfs_dma``, synthesized
there, and from the other nine units, elaborated by ``syn/run_synth.sh
--elaborate``. That report exits non-zero, as it must, because nine units are
marked as elaborated only.
The total is 43,888,768 bits against the limit of 44,000,000, which leaves
111,232 bits. The search adds its delay curve (N/64 x 32, 65,536 bits) and
its candidate queue (64 x 128, 8,192 bits) to the 43,815,040 bits of the
design without it. Its buffers and per-trial state sit in the filterbank's
accumulator and add no bits.

Since the commits of the RTL column, the RTL of the units has changed as
follows (their ``rtl/`` folders and ``rtl/common``). None of these changes
alters a unit's logic at full size, and no row was measured again after
them.

- ``kfs_separate``. Its reorder banks choose their macro shape by count
  (``FEWEST_MACROS`` of ``kfs_ram_sp``, commit bf55df7), for the layout at
  13. At full size a bank of 2,048 words of 36 bits is one fakeram7_2048x39
  by either rule, so the bank RAMs are the same.
- Every unit measured before commit bf55df7 (all but ``kfs_dedisp``,
  ``kfs_dma`` and ``kfs_ctrl``). ``kfs_ram_sp`` gained that parameter, whose
  default keeps the shape of least capacity.
- ``kfs_ingress``, ``kfs_pfb``, ``kfs_fft``, ``kfs_separate``,
  ``kfs_stokes``, ``kfs_sk`` and ``kfs_integrator``, all measured before
  commit 095bc74. ``kfs_pkg`` gained the search fields of ``kfs_cfg_t``, which
  they do not read, a fourth table identifier and the search types.
- ``kfs_ingress``, ``kfs_pfb``, ``kfs_sk`` and ``kfs_integrator``. Their
  checker modules changed, which synthesis does not read, and ``kfs_sk_channel``
  renamed a local parameter (commit 56616c1).
- ``kfs_fft``, ``kfs_stokes``, ``kfs_filterbank``, ``kfs_dedisp``, ``kfs_dma``
  and ``kfs_ctrl``. No other change.

The largest shared modules of ``kfs_fft`` are listed below, from the module
list of the report of its row. Cells and area are for one instance, submodules
included. The fourteen delay-feedback stages and every RAM wrapper have
their own modules, because their depths and positions differ. Only the
rotator after lane stage 7 stays a module of its own. The lane rotator and
the other five rotators are flattened into ``kfs_fft``, and their generators
and multipliers remain kept modules, counted in the rows below.

.. list-table::
   :header-rows: 1
   :widths: 40 12 14 16

   * - Module of ``kfs_fft``
     - Instances
     - Cells each
     - Cell area each (µm²)
   * - ``kfs_fft_butterfly`` (delay-feedback lanes and cross-lane stage)
     - 124
     - 1,502
     - 155.5
   * - ``kfs_fft_cmul`` (rotators and lane rotator)
     - 55
     - 8,690
     - 1,066.6
   * - ``kfs_fft_cmul`` (cross-lane stage)
     - 2
     - 8,877
     - 1,070.6
   * - ``kfs_twiddle`` with its table
     - 13
     - 9,347
     - 1,150.6
   * - ``kfs_fft_rotator`` after lane stage 7, with its generator and 8 multipliers
     - 1
     - 79,084
     - 9,717.5
   * - ``kfs_fft_cross`` with its butterflies and multipliers
     - 1
     - 37,423
     - 4,581.2

Notes on the figures:

- ``kfs_fft`` keeps its delay lines of fewer than 128 words (16 to 64 words
  of 288 bits) as shift chains in one packed vector and each twiddle table as
  one constant per entry bit. Flop rings and case tables of those sizes
  become memories over 4,096 bits, which the flow's memory check refuses. The
  largest memory that Yosys collects in the unit is 1,152 bits.
- The complex multipliers and twiddle generators hold two thirds of the
  FFT's cells (57 multipliers and 13 generators, about 617,000 cells), and
  the 124 butterflies about 186,000.
- ``kfs_sk`` passes because its packed pipeline copy ``old_q`` stays in
  flops. Its 8-bit mask RAM of 8,192 words takes 128 fakeram7_64x21, which
  hold 172,032 bits for 65,536, because no stand-in shape is narrower.
- ``kfs_dedisp`` holds its delay curve (2,048 words of two 16-bit entries) in
  eight fakeram7_256x32 and its candidate queue (64 entries of 128 bits) in
  two fakeregfile_64x64, so its macros carry no unused bits. On the RTL of
  commit 3d4c947, before the walk frame's local reset release and one-hot
  lane select and the two fixes of the run end, the walk
  (``kfs_dedisp_walk``, its frame and 16 lanes) took 68,055 of the unit's
  127,640 cells and 9,310.0 of its 17,147.6 µm², the boxcar search 24,055
  cells and the candidate selection 14,531.
- With the tie-break on tile rows, 128 x 64 and 256 x 32 tilings of equal
  capacity and count go to fakeram7_256x32, with half the rows. The FFT's RAM
  delay lines and the integrator RAM use that shape.
- The reorder buffer of ``kfs_separate`` is 64 single-port banks of 2,048
  words of 36 bits, and each bank is exactly one fakeram7_2048x39. Every
  fakeram7 shape has the same Liberty area per bit (0.042 µm²), so the macro
  area follows the macro bits, and 2048x39 leaves the fewest bits unused on a
  36-bit word.
- Macro area dominates every unit with memory. The fakeram figures are
  stand-ins and say nothing about the density of a real memory compiler.
- Wall times vary widely on the shared machine. ``kfs_fft`` alone has taken
  from 354 to 1,784 seconds.
- Cell counts of the merged hierarchy move by a few percent between runs on
  the same RTL. One butterfly module gave 1,560 and 1,502 cells in two runs
  of ``kfs_fft`` on the same butterfly RTL.

What was not run
----------------

- The netlists of ``make synth`` are not timed, because their nets are not
  buffered yet. ``make timing`` synthesizes each unit again, builds the fanout
  trees and times it, as the note on timing at 384 MHz describes.
- The top level is not synthesized as one block, only unit by unit.
- No run synthesized every unit on one commit. The seven units measured
  before commit 095bc74 were last synthesized before the transient search was
  added, and on this tree they were only elaborated for the bit count.
- No unit was synthesized flat by the flow on the RTL of the table, so the
  area that hierarchy costs is not measured.
- The SDC is read by OpenROAD when the flow writes ``1_synth.odb``, which
  checks its syntax and port names but not the paths.
