Layout
======

We lay out the design with the stock OpenROAD flow on ASAP7, one piece at a
time, from one configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). A piece is a unit or a submodule of a unit at a
reduced ``LOG2_POINTS``. Routing 60,000 cells needs about 18 GB, so we keep
a piece near 30,000 cells, and several pieces run side by side as memory
allows.

Pieces
------

A piece is written ``module:LOG2_POINTS[:NAME=VALUE,...]``. ``syn/pnr.sh``
finds the file that defines the module in ``rtl/kfs.f`` and reads the common
lines of ``rtl/kfs.f``, every line of the module's own folder and the three
ASAP7 macro shims. ``LOG2_POINTS`` is passed when the module has it, and the
named parameters follow. Every other parameter keeps its default.

A submodule piece is given the parameters that shape its logic, with the
values of its instances at the piece's size. The FFT stage ``STAGE`` sets the
delay length and whether the stage applies -j, the rotator index's ``PAIR``
sets its multiply, the DMA ring's ``RING`` and ``BEAT_W`` set the FIFO and
the input word, and ``HALF`` of the reorder buffer half picks the high half's
mapping and forward register. ``LATENCY`` of the FFT lane stages, rotator
frames and cross-lane stage is the constant that the piece subtracts from the
frame position, so it changes the piece's logic, and each piece carries the
value that ``kfs_fft`` gives its instance at 10. The four rotator frames differ only
in it and are four pieces.

We size the pieces from the flow's synthesis step (``KFS_PNR_TARGET=synth
syn/pnr.sh <piece>``), which stops after synthesis and prints the cell count.
The counts below are standard cells after synthesis, before the buffers and
tap cells of placement.

.. list-table::
   :header-rows: 1
   :widths: 34 10 12 44

   * - Module and parameters
     - Size
     - Cells
     - Note
   * - ``kfs_rst_sync``
     - 10
     - 29
     - the reset synchronizer of ``kfs_top``, two flops (count after
       placement)
   * - ``kfs_ctrl``
     - 10
     - 12,081
     - whole unit
   * - ``kfs_ingress``
     - 10
     - 32,669
     - whole unit (count from ``syn/netlist_test``, the same synthesis step)
   * - ``kfs_integrator``
     - 10
     - 26,919
     - whole unit
   * - ``kfs_filterbank``
     - 10
     - 32,590
     - whole unit, with the value tap and the overlay port
   * - ``kfs_separate``
     - 10
     - 247,790
     - reorder banks in flops
   * - ``kfs_separate_frame``
     - 13
     - 1,601
     - one in ``kfs_separate``
   * - ``kfs_separate_half`` ``HALF=0``
     - 13
     - 17,393
     - low half, 32 reorder bank macros in the count
   * - ``kfs_separate_half`` ``HALF=1``
     - 13
     - 17,767
     - high half, 32 reorder bank macros in the count
   * - ``kfs_separate_pair``
     - 13
     - 3,936
     - one in ``kfs_separate``, no size parameter
   * - ``kfs_stokes``
     - 10
     - 82,202
     - whole unit, wiring only (count from ``syn/netlist_test``)
   * - ``kfs_stokes_channel``
     - 10
     - 21,191
     - four in ``kfs_stokes``, no size parameter
   * - ``kfs_stokes_frame``
     - 10
     - 1,626
     - one in ``kfs_stokes``, no size parameter
   * - ``kfs_sk_control``
     - 10
     - 18,720
     - one in ``kfs_sk``, SK RAM in macros
   * - ``kfs_sk_channel``
     - 10
     - 7,404
     - four in ``kfs_sk``, no size parameter
   * - ``kfs_sk_eval``
     - 10
     - 7,839
     - eight in ``kfs_sk``
   * - ``kfs_sk_schedule``
     - 10
     - 9,675
     - one in ``kfs_sk``
   * - ``kfs_pfb``
     - 10
     - 88,060
     - whole unit
   * - ``kfs_pfb_memory``
     - 10
     - 12,897
     - one in ``kfs_pfb``, tap and coefficient memories in macros
   * - ``kfs_pfb_lane``
     - 10
     - 9,657
     - eight in ``kfs_pfb``, no size parameter
   * - ``kfs_dma``
     - 10
     - 126,679
     - ring 0 FIFO in flops
   * - ``kfs_dma_ring`` ``RING=0``
     - 10
     - 89,150
     - ring 0 FIFO in flops
   * - ``kfs_dma_ring`` ``RING=0``
     - 13
     - 44,910
     - ring 0 FIFO in macros
   * - ``kfs_dma_ring`` ``RING=1,BEAT_W=128``
     - 10
     - 29,405
     - ring 1 FIFO in macros
   * - ``kfs_dma_axi_write``
     - 10
     - 8,601
     - no size parameter
   * - ``kfs_fft_sdf_stage`` ``STAGE=0``
     - 10
     - 29,292
     - 64-word delay in flops
   * - ``kfs_fft_sdf_stage`` ``STAGE=0``
     - 11
     - 13,674
     - 128-word delay in macros
   * - ``kfs_fft_sdf_stage`` ``STAGE=1`` to ``6``
     - 10
     - 20,732, 14,526, 14,003, 11,136, 12,526, 10,207
     -
   * - ``kfs_fft_cmul``
     - 10
     - 8,854
     - 31 in ``kfs_fft``, no size parameter
   * - ``kfs_twiddle``
     - 10
     - 8,317
     - 10 in ``kfs_fft``
   * - ``kfs_fft_rotator_frame``
     - 10
     - 134
     - 4 in ``kfs_fft``
   * - ``kfs_fft_rotator_index`` ``PAIR=0`` to ``2``
     - 10
     - 50, 26, 13
     - one in each ``kfs_fft_rotator``
   * - ``kfs_fft_lane_index``
     - 10
     - 341
     - one in ``kfs_fft_lane_rotator``
   * - ``kfs_fft_frame``
     - 10
     - 4,215
     - one in ``kfs_fft``
   * - ``kfs_fft_cross``
     - 10
     - 19,925
     - one in ``kfs_fft``
   * - ``kfs_dedisp``
     - 10
     - 121,404
     - whole unit, every module kept, 906 cells of its own before the run
       control became ``kfs_dedisp_run``
   * - ``kfs_dedisp_curve``
     - 13
     - 26,178
     - curve RAM in flops
   * - ``kfs_dedisp_curve``
     - 14
     - 8,572
     - one in ``kfs_dedisp``, curve RAM in one macro, in the count
   * - ``kfs_dedisp_walk``
     - 10
     - 58,766
     - one in ``kfs_dedisp``, wiring only
   * - ``kfs_dedisp_walk_frame``
     - 10
     - 26,703
     - one in ``kfs_dedisp_walk``
   * - ``kfs_dedisp_walk_lane``
     - 10
     - 2,223
     - 16 in ``kfs_dedisp_walk``
   * - ``kfs_dedisp_port``
     - 10
     - 6,543
     - one in ``kfs_dedisp``
   * - ``kfs_dedisp_boxcar``
     - 10
     - 23,962
     - one in ``kfs_dedisp``, no size parameter
   * - ``kfs_dedisp_select``
     - 10
     - 14,367
     - one in ``kfs_dedisp``, no size parameter
   * - ``kfs_dedisp_queue``
     - 10
     - 4,665
     - one in ``kfs_dedisp``, no size parameter, two queue macros in the
       count
   * - ``kfs_dedisp_run``
     - 10
     - 899
     - one in ``kfs_dedisp``, no size parameter

The choices follow from these counts.

- ``LOG2_POINTS`` = 10 is the size wherever it works. Arrays of 4,096 bits or
  less become flops, and at 10 that turns the 64 reorder banks of
  ``kfs_separate`` into 248,000 cells. At 13 the banks hold 128 words and go
  into stand-in macros, so ``kfs_separate`` is laid out at 13.
- ``kfs_separate`` is laid out by submodule. Whole at 13 it has about 42,000
  cells and 256 ``fakeram7_64x21`` macros, and in three runs its detailed
  routing grew past 24 GB in the first iteration. The unit only connects its
  frame control ``kfs_separate_frame``, the two halves of the reorder buffer
  (``kfs_separate_half``, 32 banks and 32 macros each) and the pairing and
  separation ``kfs_separate_pair``. The banks take one ``fakeram7_128x64``
  each at 13 (see Reorder buffer for why).
- ``kfs_ctrl``, ``kfs_ingress``, ``kfs_integrator`` and ``kfs_filterbank``
  fit whole.
- The FFT is laid out by submodule. ``kfs_fft``, ``kfs_fft_rotator`` and
  ``kfs_fft_lane_rotator`` only connect their submodules, so every register
  and gate of the unit sits in a leaf piece. The delay-feedback lane stage
  comes in seven pieces, one per ``STAGE``. From the counts of their parts, a
  rotator has about 79,000 cells (eight multipliers and a twiddle generator)
  and the lane rotator about 120,000 (seven of each), so their parts go
  alone: the complex multiplier ``kfs_fft_cmul``, which every rotator lane
  repeats, the twiddle generator ``kfs_twiddle``, the frame logic
  ``kfs_fft_rotator_frame`` and the twiddle index registers
  (``kfs_fft_rotator_index`` and ``kfs_fft_lane_index``, which also holds the
  lane 0 delay). ``kfs_fft_frame`` holds the input and output registers, the
  frame position counter, the schedule load, the tag queue and the overflow
  pulses. The cross-lane stage fits whole. The parts add up to about 495,000
  cells for the whole FFT at 10.
- The index pieces have 13 to 341 cells. They are laid out alone rather than
  merged into ``kfs_fft_rotator_frame``, because that module serves both kinds
  of rotator and would need a separate form for each.
- ``kfs_dma`` is laid out as its two rings and the AXI write master. Ring 0
  keeps its FIFO banks in flops up to ``LOG2_POINTS`` = 12, so it is laid out
  at 13, where it still has 45,000 cells. The ring 1 FIFO has 128 words at
  every size up to 14 and is in macros at 10.
- ``kfs_stokes`` only wires its submodules, so it is laid out as the
  channel product ``kfs_stokes_channel``, which it repeats for each of the
  four channels of a beat, and the frame logic ``kfs_stokes_frame``. The
  pieces add up to 86,390 cells, against 82,202 for the unit synthesized
  whole.
- ``kfs_pfb`` is laid out as its memory module and one FIR lane, because
  the eight lanes are alike. The memory module and eight lanes add up to
  90,153 cells, against 88,060 for the whole unit in one synthesis run.
- ``kfs_sk`` is laid out by submodule, because the whole unit has about
  115,000 cells. It only connects its control module, four channel
  datapaths, eight kurtosis evaluators and the block schedule, and each of
  these is a piece. The pieces add up to about 121,000 cells at 10.
- ``kfs_dedisp`` is laid out by submodule, because the whole unit has about
  121,000 cells at 10. Its pieces sit at 10, where a search of one group of
  16 trials over 32 channels can be admitted (with S of 3 or more), except
  the curve module. Its RAM of N/64 words of 32 bits is a macro at full
  size, and 14 is the smallest size at which it is over 4,096 bits and goes
  into a ``fakeram7_256x32``. At 13 the same RAM is 4,096 bits of flops and
  the module has three times the cells. The candidate queue is 64 entries of
  128 bits at every size and sits in two ``fakeregfile_64x64``.
- The walk has 58,766 cells at 10, so it is cut like ``kfs_separate``. The
  frame ``kfs_dedisp_walk_frame`` holds the group control, the curve and
  value streams, the delay pipeline up to the coarse and fine sums, the
  read-modify-write queue and the port requests. The trial lane
  ``kfs_dedisp_walk_lane`` forms its own delay, keeps its constants from
  word A, places the channel in its ring and gathers the runs of a word.
  ``kfs_dedisp_walk`` only connects the frame and 16 lanes, which add up to
  62,271 cells. The cut keeps every register and cycle of the walk. An eqy
  check of the walk before the cut against the new hierarchy, with every
  register matched by name, passed at ``LOG2_POINTS`` 10, 13 and 17, and it
  failed, as it must, on a copy with one lane fault and on one with the
  coarse and fine sums of the lanes swapped.
- The run control of ``kfs_dedisp`` (settings, run state, time samples and
  group sequencing) is the piece ``kfs_dedisp_run``, with 899 cells at 10
  against the 906 that the unit had of its own. ``kfs_dedisp`` now only
  connects ``kfs_dedisp_run`` and the six other submodules, and a Yosys
  synthesis of it with the seven as black boxes leaves no other cell. Every
  gate of the unit is therefore in a piece. The move keeps every register
  and cycle. An eqy
  check of the unit before the move against the new hierarchy, with the six
  other submodules as black boxes and the registers of ``kfs_dedisp_run``
  matched by name, passed at ``LOG2_POINTS`` 10, 13 and 17. It failed, as it
  must, on a copy with the merge strobe of the selection formed with OR
  instead of AND, and on one with the old-run window one cycle short.

What the pieces leave out: the top level of ``kfs_dma``, which has no logic
of its own, and two gates of ``kfs_top``, the OR of the ten busy signals into
``chain_busy`` and the AND that forms the spectrum overflow for control. The
reset synchronizer of ``kfs_top`` is a piece of its own. At the utilization of
40% its core is narrower than its two flops and detailed placement fails, so
``syn/config.mk`` gives this one piece 10%. The FFT pieces hold all of the FFT's logic, and ``kfs_stokes``,
``kfs_pfb``, ``kfs_sk``, ``kfs_separate`` and ``kfs_dedisp`` have none outside
their pieces.
``PNR_PIECES`` in the Makefile lists every piece.

Running
-------

``make pnr`` runs every piece of ``PNR_PIECES``, and a list on the command
line picks some, for example::

   make pnr PNR_PIECES="kfs_integrator:10 kfs_fft_sdf_stage:10:STAGE=1"

Each piece has its own work area, ``build/pnr/<module>_<size>`` with the
parameters appended (``kfs_fft_sdf_stage_10_STAGE1``). ``KFS_PNR_CORES`` sets
the flow's threads, ``KFS_PNR_TIMEOUT`` its time limit (4 hours), and
``KFS_PNR_CHECK_ONLY=1`` repeats only the check on an earlier run.

Sign-off check
--------------

``syn/pnr_check.py`` fails a piece unless the router reports no DRC
violation, every signal net has wires, the setup and hold slack are not
negative at the slow (WC) and fast (BC) corners with the extracted parasitics,
and every port has its own minimum and maximum delay in the SDC the flow
wrote. The timing is ``syn/pnr_sta.tcl`` in OpenROAD on the final database.

Port delays
-----------

A unit's ports meet flops of its neighbours, which sit on the same balanced
clock tree. The port budgets are those of the Synthesis note, Constraints,
and they count from the clock at one flop of the piece (``-reference_pin``)
rather than from the clock port. Their minimum delays compose, so a piece
that meets hold at its outputs and a neighbour that meets hold at its inputs
meet hold on the link between them. The top level is not laid out, so the
skew budget between the reference flops of two pieces is not measured.
Counted from the port, an input that goes straight into a flop fails hold by
the whole insertion delay of the piece's own clock tree. In a first run of
``kfs_integrator`` the worst hold slack after clock tree synthesis was
-304 ps on its input register, and hold repair stopped at its limit of 6,000
buffers with -119 ps left. The reference flop is
picked among the standard-cell flops, because a macro has its own clock
branch. PPS comes from the board and keeps delays from the clock port.

We check that the budgets compose with ``syn/link_hold.sh``, which runs in
the test suite as ``link_hold``. It writes small ASAP7 netlists of a sending
and a receiving piece, with port flops from one buffer shallower to three
deeper on the clock tree than the reference flop and behind up to six hold
buffers, and times each piece alone in OpenSTA with ``syn/constraint.sdc`` at
BC and WC. The two pieces are then joined with buffer chains on the receiver's
clock, and the check fails if a link that meets hold at both of its ports
alone misses it joined while the skew between the reference flops is within
26 ps. With the present budgets every such link passes, the closest by 28 ps
at BC with 24.5 ps of skew. ``KFS_LINK_SDC`` names another constraint file to
check.

Composed port budgets
---------------------

The pieces below were laid out again with the port budgets that compose
(minimum input delay 0, minimum output delay -26 ps), 29 of the 47. The other
18 have not yet been laid out with them, and their rows under Results come
from the earlier constraint file, in which inputs and outputs both had a
minimum delay of +130 ps. Those budgets left 260 ps of every link's hold
check to neither side, so those rows do not show that hold is met between
pieces. ``kfs_ctrl`` ran on the RTL with the repaired PPS checker. Both rings
of the DMA have not been laid out on the repaired ring geometry. The repair
target column gives the hold margin that the run's repair used. Rows with 0
began before every piece was given 10 ps and ran with the flow's default, so
``make pnr`` on this tree repairs those pieces to 10 ps instead. Each row ran
with two or three threads, beside up to four other layouts and the
simulations of this tree.

.. list-table::
   :header-rows: 1
   :widths: 24 14 10 10 9 9 8 8 8

   * - Piece
     - Cells placed, final
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Repair target
     - Wall (s)
     - Check
   * - ``kfs_rst_sync:10``
     - 29, 33
     - 1,691.1
     - 1,762.7
     - 9.0
     - 2.1
     - 0
     - 199
     - pass
   * - ``kfs_fft_lane_index:10``
     - 493, 561
     - 1,382.8
     - 1,627.0
     - 10.6
     - 5.8
     - 0
     - 307
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=0``
     - 87, 91
     - 1,602.8
     - 1,721.0
     - 21.7
     - 11.2
     - 0
     - 291
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=1``
     - 55, 59
     - 1,678.4
     - 1,754.5
     - 27.9
     - 14.0
     - 0
     - 376
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=2``
     - 29, 32
     - 1,695.7
     - 1,764.7
     - 26.7
     - 12.8
     - 0
     - 331
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=98``
     - 284, 294
     - 889.1
     - 973.8
     - 11.8
     - 5.6
     - 0
     - 228
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=127``
     - 282, 292
     - 889.3
     - 973.6
     - 11.9
     - 5.2
     - 0
     - 283
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=138``
     - 282, 290
     - 890.3
     - 974.0
     - 11.1
     - 5.7
     - 0
     - 406
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=143``
     - 282, 305
     - 887.1
     - 972.3
     - 13.1
     - 7.9
     - 10
     - 401
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=4,LATENCY=130``
     - 11,962, 12,141
     - 740.0
     - 1,327.9
     - 18.4
     - 4.1
     - 0
     - 3,580
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=5,LATENCY=135``
     - 13,018, 13,171
     - 592.6
     - 1,254.8
     - 24.9
     - 8.7
     - 10
     - 2,541
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=6,LATENCY=141``
     - 10,884, 10,976
     - 837.0
     - 1,369.5
     - 10.0
     - 2.5
     - 0
     - 3,357
     - pass
   * - ``kfs_fft_cross:10:LATENCY=146``
     - 20,490, 20,745
     - 383.9
     - 994.1
     - 28.5
     - 11.2
     - 10
     - 5,479
     - pass, second attempt
   * - ``kfs_stokes_channel:10``
     - 21,537, 21,755
     - 869.8
     - 1,760.6
     - 12.4
     - 6.3
     - 10
     - 2,894
     - pass
   * - ``kfs_separate_frame:13``
     - 2,085, 2,135
     - 1,246.4
     - 1,532.9
     - 18.2
     - 7.9
     - 0
     - 846
     - pass
   * - ``kfs_dedisp_run:10``
     - 1,365, 1,417
     - 677.7
     - 874.0
     - 12.6
     - 2.1
     - 0
     - 700
     - pass
   * - ``kfs_dedisp_walk_lane:10``
     - 2,635, 2,687
     - 1,152.4
     - 1,513.7
     - 30.9
     - 14.5
     - 10
     - 1,226
     - pass
   * - ``kfs_dedisp_select:10``
     - 14,919, 15,093
     - 660.0
     - 1,281.8
     - 33.1
     - 12.1
     - 10
     - 3,621
     - pass, second attempt
   * - ``kfs_ctrl:10``
     - 17,159, 17,424
     - 438.2
     - 761.1
     - 19.0
     - 6.5
     - 0
     - 5,060
     - pass
   * - ``kfs_separate_pair:13``
     - 4,652, 4,698
     - 914.6
     - 1,411.2
     - 29.5
     - 13.6
     - 10
     - 1,177
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=3,LATENCY=118``
     - 15,329, 15,641
     - 512.9
     - 1,228.8
     - 26.8
     - 10.0
     - 10
     - 3,515
     - pass
   * - ``kfs_fft_cmul:10``
     - 9,209, 9,340
     - 465.3
     - 1,200.8
     - 28.0
     - 11.5
     - 10
     - 1,757
     - pass
   * - ``kfs_pfb_lane:10``
     - 10,070, 10,159
     - 720.8
     - 1,321.3
     - 38.5
     - 15.1
     - 10
     - 1,988
     - pass
   * - ``kfs_stokes_frame:10``
     - 2,152, 2,551
     - 1,282.5
     - 1,572.4
     - 14.4
     - 7.1
     - 10
     - 914
     - pass
   * - ``kfs_sk_channel:10``
     - 8,452, 8,860
     - 1,163.8
     - 1,559.8
     - 14.7
     - 4.2
     - 10
     - 2,401
     - pass
   * - ``kfs_sk_eval:10``
     - 8,163, 8,246
     - 507.4
     - 1,219.4
     - 31.9
     - 16.4
     - 10
     - 1,782
     - pass
   * - ``kfs_dedisp_port:10``
     - 7,533, 7,635
     - 440.4
     - 710.3
     - 31.8
     - 10.5
     - 10
     - 3,447
     - pass
   * - ``kfs_dedisp_boxcar:10``
     - 24,333, 24,912
     - 413.6
     - 914.6
     - 31.4
     - 12.2
     - 10
     - 4,369
     - pass
   * - ``kfs_dedisp_queue:10``
     - 5,203, 5,681
     - 809.6
     - 937.8
     - 28.1
     - 9.8
     - 10
     - 2,461
     - pass

Every run had DRC 0 and no unrouted net. The first attempt at
``kfs_dedisp_select`` repaired hold to 0 ps and failed its BC removal check
by 0.001 ps, on the reset input into ``held_merged_q`` (14,919 cells placed,
15,053 final, setup +659.7/+1,282.4 ps, hold +9.6/-0.0 ps). The second, with
the 10 ps target, passed. The first attempt at ``kfs_fft_cross`` also
repaired to 0 ps and failed BC hold by 0.7 ps (20,734 cells, setup
+382.8/+1,005.6 ps, hold +6.5/-0.7 ps), and the second, with 10 ps, passed.
Four runs stopped for memory and are not counted as attempts: lane stage 1 in
detailed routing, ``kfs_dma_axi_write``, ``kfs_fft_frame`` and
``kfs_twiddle``. Lane stage 1 peaked at 9.9 GB, and the boxcar piece at about
8 GB.

Results
-------

Each row is one run of ``syn/pnr.sh`` for the piece, as ``make pnr`` calls
it, on the shared machine beside other jobs, with ``KFS_PNR_CORES`` at 6 for
``kfs_ingress`` and at 2 to 8 for the others, and up to five pieces side by
side. Cells are standard cells after detailed placement and in the final
database, slack is in picoseconds, and wall time is the flow alone, without
the check. Every row but that of
``kfs_dedisp_walk_frame`` passed ``syn/pnr_check.py`` (see Transient search
pieces).

.. list-table::
   :header-rows: 1
   :widths: 18 12 6 9 9 9 9 8 8 12

   * - Piece
     - Cells placed, final
     - DRC
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Unrouted nets
     - Wall (s)
     - Check
   * - ``kfs_ingress:10``
     - 33,417, 34,049
     - 0
     - 640.1
     - 858.2
     - 52.4
     - 2.3
     - 0
     - 8,776
     - pass
   * - ``kfs_pfb_lane:10``
     - 10,070, 10,159
     - 0
     - 720.8
     - 1,321.3
     - 58.2
     - 26.9
     - 0
     - 2,973
     - pass
   * - ``kfs_dma_axi_write:10``
     - 9,194, 9,366
     - 0
     - 582.3
     - 832.4
     - 62.8
     - 28.7
     - 0
     - 3,795
     - pass
   * - ``kfs_fft_cmul:10``
     - 9,209, 9,309
     - 0
     - 462.2
     - 1,198.6
     - 109.2
     - 52.4
     - 0
     - 2,388
     - pass
   * - ``kfs_twiddle:10``
     - 8,555, 8,601
     - 0
     - 1,008.1
     - 1,695.5
     - 67.3
     - 33.5
     - 0
     - 1,693
     - pass
   * - ``kfs_sk_eval:10``
     - 8,163, 8,245
     - 0
     - 505.0
     - 1,216.4
     - 60.3
     - 29.4
     - 0
     - 2,538
     - pass
   * - ``kfs_fft_lane_index:10``
     - 493, 525
     - 0
     - 1,382.3
     - 1,627.4
     - 64.5
     - 34.0
     - 0
     - 499
     - pass
   * - ``kfs_ctrl:10``
     - 16,882, 17,144
     - 0
     - 481.5
     - 785.3
     - 82.0
     - 36.7
     - 0
     - 1,390
     - pass
   * - ``kfs_fft_frame:10``
     - 5,985, 6,135
     - 0
     - 813.9
     - 937.6
     - 79.1
     - 36.0
     - 0
     - 2,973
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=127``
     - 282, 290
     - 0
     - 889.4
     - 973.6
     - 101.0
     - 46.7
     - 0
     - 828
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=138``
     - 282, 288
     - 0
     - 890.3
     - 974.0
     - 100.9
     - 46.8
     - 0
     - 452
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=143``
     - 282, 290
     - 0
     - 887.1
     - 972.3
     - 102.3
     - 46.7
     - 0
     - 436
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=98``
     - 284, 292
     - 0
     - 889.2
     - 973.8
     - 101.3
     - 46.8
     - 0
     - 815
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=0``
     - 87, 91
     - 0
     - 1,602.8
     - 1,721.0
     - 151.9
     - 141.4
     - 0
     - 710
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=1``
     - 55, 59
     - 0
     - 1,678.4
     - 1,754.5
     - 158.1
     - 144.2
     - 0
     - 683
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=2``
     - 29, 32
     - 0
     - 1,695.7
     - 1,764.7
     - 156.9
     - 143.0
     - 0
     - 714
     - pass
   * - ``kfs_sk_channel:10``
     - 8,452, 8,675
     - 0
     - 1,163.7
     - 1,563.2
     - 45.1
     - 23.8
     - 0
     - 4,431
     - pass
   * - ``kfs_sk_schedule:10``
     - 11,177, 11,373
     - 0
     - 492.7
     - 1,164.3
     - 77.9
     - 33.4
     - 0
     - 4,892
     - pass
   * - ``kfs_stokes_frame:10``
     - 2,152, 2,254
     - 0
     - 1,316.5
     - 1,587.2
     - 52.7
     - 27.2
     - 0
     - 2,141
     - pass

   * - ``kfs_fft_sdf_stage:10:STAGE=1,LATENCY=65``
     - 22,440, 23,344
     - 0
     - 490.8
     - 1,220.4
     - 50.3
     - 19.4
     - 0
     - 4,448
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=2,LATENCY=101``
     - 16,096, 16,606
     - 0
     - 635.8
     - 1,284.3
     - 49.4
     - 21.2
     - 0
     - 5,585
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=3,LATENCY=118``
     - 15,329, 15,620
     - 0
     - 510.4
     - 1,221.7
     - 55.6
     - 27.4
     - 0
     - 3,964
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=4,LATENCY=130``
     - 11,962, 12,138
     - 0
     - 739.1
     - 1,327.3
     - 59.4
     - 29.3
     - 0
     - 3,181
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=5,LATENCY=135``
     - 13,020, 13,140
     - 0
     - 602.3
     - 1,258.8
     - 55.2
     - 24.6
     - 0
     - 2,693
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=0,LATENCY=0``
     - 31,586, 33,358
     - 0
     - 747.7
     - 1,318.9
     - 43.3
     - 21.8
     - 0
     - 4,371
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=6,LATENCY=141``
     - 10,884, 10,971
     - 0
     - 834.1
     - 1,365.6
     - 82.8
     - 37.7
     - 0
     - 2,103
     - pass
   * - ``kfs_rst_sync:10``
     - 29, 32
     - 0
     - 1,691.1
     - 1,762.7
     - 77.9
     - 34.2
     - 0
     - 612
     - pass
   * - ``kfs_fft_cross:10:LATENCY=146``
     - 20,490, 20,728
     - 0
     - 373.0
     - 1,005.6
     - 45.0
     - 19.4
     - 0
     - 1,342
     - pass
   * - ``kfs_stokes_channel:10``
     - 21,537, 21,669
     - 0
     - 874.3
     - 1,760.4
     - 46.5
     - 19.9
     - 0
     - 1,295
     - pass
   * - ``kfs_sk_control:10``
     - 26,165, 30,548
     - 0
     - 1,201.5
     - 1,503.2
     - 43.4
     - 1.9
     - 0
     - 5,024
     - pass
   * - ``kfs_filterbank:10``
     - 34,736, 36,054
     - 0
     - 242.0
     - 660.1
     - 49.3
     - 4.7
     - 0
     - 5,796
     - pass
   * - ``kfs_pfb_memory:10``
     - 20,935, 22,425
     - 0
     - 938.9
     - 1,354.2
     - 43.7
     - 9.6
     - 0
     - 3,404
     - pass
   * - ``kfs_integrator:10``
     - 29,909, 33,479
     - 0
     - 879.9
     - 1,631.2
     - 38.5
     - 6.8
     - 0
     - 5,458
     - pass
   * - ``kfs_dma_ring:10:RING=1,BEAT_W=128``
     - 31,748, 32,890
     - 0
     - 358.3
     - 777.4
     - 61.6
     - 8.6
     - 0
     - 1,743
     - pass
   * - ``kfs_dma_ring:13:RING=0``
     - 48,455, 54,180
     - 0
     - 307.8
     - 743.4
     - 62.1
     - 17.6
     - 0
     - 3,733
     - pass
   * - ``kfs_separate_frame:13``
     - 2,085, 2,134
     - 0
     - 1,245.0
     - 1,532.2
     - 60.6
     - 27.1
     - 0
     - 310
     - pass
   * - ``kfs_separate_pair:13``
     - 4,652, 4,695
     - 0
     - 913.6
     - 1,411.2
     - 110.5
     - 53.9
     - 0
     - 454
     - pass
   * - ``kfs_separate_half:13:HALF=1``
     - 27,243, 31,563
     - 0
     - 1,235.5
     - 1,524.9
     - 52.9
     - 13.2
     - 0
     - 2,895
     - pass
   * - ``kfs_separate_half:13:HALF=0``
     - 27,045, 33,532
     - 0
     - 1,060.8
     - 1,483.8
     - 54.9
     - 23.4
     - 0
     - 6,477
     - pass
   * - ``kfs_dedisp_curve:14``
     - 9,150, 9,293
     - 0
     - 764.7
     - 962.8
     - 65.2
     - 1.2
     - 0
     - 306
     - pass
   * - ``kfs_dedisp_walk_lane:10``
     - 2,635, 2,680
     - 0
     - 1,153.7
     - 1,514.7
     - 92.5
     - 45.6
     - 0
     - 456
     - pass
   * - ``kfs_dedisp_port:10``
     - 7,533, 7,631
     - 0
     - 442.7
     - 711.9
     - 66.4
     - 28.9
     - 0
     - 5,034
     - pass
   * - ``kfs_dedisp_boxcar:10``
     - 24,329, 24,667
     - 0
     - 412.6
     - 929.3
     - 59.1
     - 26.4
     - 0
     - 3,415
     - pass
   * - ``kfs_dedisp_select:10``
     - 14,919, 15,029
     - 0
     - 657.8
     - 1,281.2
     - 61.8
     - 29.6
     - 0
     - 1,427
     - pass
   * - ``kfs_dedisp_queue:10``
     - 5,203, 5,525
     - 0
     - 809.8
     - 937.8
     - 61.5
     - 18.3
     - 0
     - 1,045
     - pass
   * - ``kfs_dedisp_run:10``
     - 1,365, 1,417
     - 0
     - 677.7
     - 874.0
     - 88.5
     - 39.9
     - 0
     - 1,255
     - pass
   * - ``kfs_dedisp_walk_frame:10``
     - 26,380, 26,655
     - 0
     - 32.8
     - 574.6
     - 69.3
     - 30.9
     - 0
     - 2,344
     - pass (third attempt)

Every row is from the RTL and constraint file of this tree. The rows of
``kfs_ingress``, ``kfs_pfb_lane``, ``kfs_dma_axi_write``, ``kfs_fft_cmul``,
``kfs_twiddle``, ``kfs_sk_eval`` and ``kfs_fft_lane_index`` come from earlier
runs on the same RTL of those pieces. ``kfs_fft_frame`` was laid out again
after its busy output was added. ``kfs_ctrl`` and ``kfs_filterbank`` were laid
out again after the transient search changed them (see Transient search
pieces). In release 1.0 the routed ``kfs_ctrl`` netlist passed
``commit_running`` and ``irq_count`` against the model and left reset with
every control output known in Icarus (``syn/netlist_test``, Netlist tests
note). The routed netlist of its present row was not tested.

The lane stages with ``STAGE`` 1 to 6 and ``kfs_rst_sync`` were laid out in the
latest set of runs, with two threads each and up to four pieces side by
side, beside a CI run at a higher priority for half an hour. When memory ran
short, a run was paused until another finished, and the wall times include
those pauses. ``kfs_rst_sync`` ran alone through ``make pnr``. The cross-lane
stage and ``kfs_stokes_channel`` ran last, the two alone on the machine with
four threads each, and took 22 minutes for about 21,000 cells, against 74
minutes for the 23,000-cell lane stage 1 with two threads beside three other
runs.

The four rotator frames differ only in ``LATENCY`` and come out within a few
cells and picoseconds of each other.

``kfs_fft_cmul`` was laid out while the port delays still counted from the
clock port, and ``syn/pnr_check.py`` passed it then (setup 591.0 and
1,271.1 ps, hold 28.7 and 52.4 ps at WC and BC). The row gives the sign-off
timing of the same layout with the current constraint file. Its worst setup
path runs from the ``data_in`` port into the first partial product register
(``im_re_s1``).

Second attempts
---------------

``kfs_sk_control:10`` failed its first attempt on hold at the fast corner.
Every net was routed, the router reported no DRC violation and setup held
at both corners (+1,194.3 ps at WC, +1,509.2 ps at BC), as did hold at WC
(+37.8 ps), but hold at BC was -5.3 ps on three paths. Each ran from a
write-data flop of the SK sum RAM (``u_sum_ram.g_macros.group_wdata_q``)
straight into the ``wd_in`` pin of a ``fakeram7_64x21`` macro, whose clock
pin sits 10 ps later on the tree than the flop's and whose library hold time
is 50 ps. The flow repairs hold after clock tree synthesis and global
routing, on estimated wires, and not after detailed routing. For the second
attempt the piece repaired hold to 10 ps (``HOLD_SLACK_MARGIN``), the target
that every piece has now, which changes no timing constraint, and it passed
with +1.9 ps at BC (row above). It took 5,024 s with four
threads, including a 20-minute pause for memory, and peaked at 11.1 GB.

In release 1.0 ``kfs_filterbank`` ran with four threads beside
``kfs_integrator`` and a CI run, took 5,026 s including a 20-minute pause for
memory, and peaked at 12.0 GB. Its worst hold path at BC then (+7.2 ps), and
in its present row (+4.7 ps), is, like those of ``kfs_sk_control``, into a
RAM macro.

``kfs_pfb_memory:10`` failed its first attempt in the final report. Its
earlier runs had stopped with about 1,100 shorts on M4, where nets to the
pins of one of its 28 ``fakeram7_64x21`` macros crossed the next macro. These
macros are 5.5 µm wide with about 50 pins on one 11 µm edge, and with the
2 µm halo the router had no channel to reach them. ``syn/config.mk`` now
gives this piece a 6 µm halo, which leaves 12 µm between macros, and 30%
utilization for the room the halos take (at 10 µm the macros did not fit the
core). With that, detailed routing ended with no violation in 22 minutes and
peaked at 13.3 GB. The final report then failed its supply check (PSM-0069),
because one macro had no via from its M4 supply pins to M5. The platform's
M5 straps repeat every 5.4 µm, and the pins of a ``fakeram7_64x21`` span
5.41 µm, so a macro can lie with no strap wholly over them. The pieces with
that macro (``kfs_pfb_memory`` and ``kfs_integrator``) now take
``syn/pdn_narrow.tcl``, the platform grid with a second set of M5 straps
halfway between the first, so a strap lies over the pins wherever the macro
sits. A probe of the power grid alone on the first attempt's floorplan found
one macro without an M4 to M5 via on the platform grid and none with the
denser straps. The second attempt passed (row above), in 3,404 s with four
threads including 7 minutes held before detailed routing, and peaked at
13.6 GB. ``kfs_sk_control``, the other piece with these
macros, was laid out on the platform grid and passed its supply check.

``kfs_integrator`` was laid out after its lost-record mark was added, with
the denser M5 straps of ``syn/pdn_narrow.tcl`` for its 55
``fakeram7_64x21`` macros. It passed on its first completed run, in 5,458 s
including 38 minutes held before detailed routing while another run had the
memory, and peaked at 13.2 GB. Its worst hold path at BC (+6.8 ps) is into a
RAM macro, like those of ``kfs_sk_control`` and ``kfs_filterbank``.

The lane stage with ``STAGE`` 0 (64-word delay in flops at 10) passed on its
first run, in 4,371 s including 14 minutes held before detailed routing
while another run had the memory. It peaked at 15.2 GB.

``kfs_dma_ring`` with ``RING`` 1 failed its first attempt on hold at the
fast corner. Every net was routed with no DRC violation, setup held
(+357.9 ps at WC, +770.5 ps at BC) and so did hold at WC (+51.1 ps), but
hold at BC was -7.1 ps on three paths from FIFO write-data flops
(``u_fifo.g_bank[0].u_ram.g_macros.group_wr_data_q``) into the ``wdata_in``
pins of a ``fakeregfile_128x64``. The macro's clock pin sits at the end of a
long routed branch, 23 ps after the flop's clock, and its library hold time
is 50 ps, so the 10 ps margin of the hold repair left too little once the
wires were routed. That run took 3,365 s with four threads, including the
wait before detailed routing, and peaked at 11.3 GB. ``syn/config.mk`` now
has the DMA ring pieces repair hold to 30 ps, which is a repair target and
not a constraint. The second attempt passed (row above) with +8.6 ps at BC,
again on a write-data path into the macro, in 1,743 s alone with eight
threads, and peaked at 12.5 GB. An earlier run had been stopped in the first
iteration of detailed routing to free memory and counts as no attempt.

Ring 0 of ``kfs_dma`` at 13 passed its first run (row above), in 3,733 s
with eight threads, and peaked at 20.2 GB in detailed routing. Its first hour
overlapped the early steps of ``kfs_separate``, which was paused in its macro
placement for the last 17 minutes of this run's detailed routing. Its worst
hold path at BC (+17.6 ps) is into a FIFO macro, with the 30 ps repair of the
DMA ring pieces.

Reorder buffer
--------------

``kfs_separate`` was first laid out whole at 13, with 42,655 cells and 256
``fakeram7_64x21`` macros, the reorder banks. No run reached the end of
detailed routing on this machine of 23 GB.

* With the 2 µm halo at 40% utilization the macro placer found no solution
  (MPL-0040) and the run stopped in its floorplan.
* With the 6 µm halo that these macros need for pin access (see
  ``kfs_pfb_memory`` above), 12% utilization and the M5 straps of
  ``syn/pdn_narrow.tcl``, the run was killed by the kernel for memory in the
  first iteration of detailed routing, at 24.3 GB, with eight threads and
  then, from its own global-route database, with four. A run at 4 µm and
  18% with four threads was killed the same way, 30% into the first
  iteration.

The unit was then cut into four pieces (see Pieces). A half of the reorder
buffer with 128 ``fakeram7_64x21`` macros, at 6 µm and 12%, was killed the
same way at 24.1 GB. Resumed from its global-route database with
``MALLOC_ARENA_MAX=2``, it held 12.9 GB a tenth of the way into the first
iteration, as before. The router counted 7.1 million V1 shapes in it,
against 2.0 million in ``kfs_pfb_memory``. The banks therefore choose the stand-in shape
with the fewest macros (``FEWEST_MACROS`` of ``kfs_ram_sp``, Separation note,
Memories), one ``fakeram7_128x64`` per bank at 13 and 32 per half. At full
size both rules give the same ``fakeram7_2048x39``, so the SRAM and macro
figures of ``make synth`` do not change. Floorplan trials with the 6 µm halo
placed the 32 macros at 30% and failed at 35% and 40% (MPL-0003), and
``syn/config.mk`` gives the halves 30% with the narrow M5 straps. Runs
stopped by memory count as no attempt.

The frame control and the pairing passed their first runs (rows above), in
310 s and 454 s. The high half (``HALF=1``) passed its first run in 2,895 s
with three threads, and detailed routing peaked at 20.9 GB, with only small
builds beside it.

The low half (``HALF=0``) failed its first attempt on hold at the fast
corner. Every net was routed with no DRC violation, and setup held (+1,062.6
ps at WC, +1,478.6 ps at BC), as did hold at WC (+40.8 ps), but hold at BC was
-1.0 ps on a path from the write-data register of bank 11 into the
``wd_in`` pin of its ``fakeram7_128x64``, whose clock pin is 20 ps later on
the tree than the register's. That run placed 27,045 cells, ended with
32,219, took 4,733 s with three threads, including 29 minutes held before
detailed routing, and peaked at 20.7 GB. ``syn/config.mk`` now has the low
half repair hold to 30 ps, as the DMA ring pieces do, which is a repair
target and not a constraint. The second attempt passed (row above) in
6,477 s with three threads, including 19 minutes held before detailed routing
while a CI run and another layout had the memory, and peaked at 18.7 GB.
Its worst hold path at BC (+23.4 ps) is again into a bank macro.

Transient search pieces
-----------------------

The search pieces, and ``kfs_filterbank`` and ``kfs_ctrl`` again because
the search changed their RTL, were laid out on the RTL of this tree with two
or three threads each, up to three pieces side by side and beside CI and
full-size simulation runs, each held before detailed routing until its
memory fitted. Their wall times include those waits: ``kfs_dedisp_port``
was held for about an hour behind the low half of the reorder buffer. The row
of ``kfs_dedisp_curve`` at 14 comes from an earlier run on the same RTL of
that piece. Detailed routing peaked at 12.1 GB for ``kfs_filterbank``, 8.8 GB
for ``kfs_dedisp_select``, 8.1 GB for ``kfs_dedisp_boxcar``, 5.7 GB for
``kfs_ctrl`` and at 3.0 GB or less for the others.

``kfs_dedisp_walk_frame:10`` failed its first attempt on setup at the slow
corner, -114.0 ps, in the recovery check of the asynchronous reset pin of the
read-modify-write register ``rmw_modify_q``: the release of ``rst_n`` arrives
there 1,308.6 ps after the clock edge, through the buffer tree that carries the
input to the piece's 30,000 cells. Every net was routed with no DRC
violation, setup at BC held (+486.2 ps) and so did hold (+92.8 and +41.7 ps).
The frame's flops now take a reset released from a two-stage
``kfs_rst_sync`` of its own, so the tree starts from a local flop.

The second attempt met the recovery check (+33.9 ps at the removal check,
+1,812.5 ps into the local synchronizer) but failed setup at the slow corner
by 8.9 ps on a path through the piece from an input to an output: the
pending flags of the lanes chose the read-modify-write word through a
priority chain of 16 multiplexers into the address of the port request
(30,620 cells placed, 30,893 final, DRC 0, setup +518.3 ps at BC, hold
+67.9/+31.1 ps, 1,650 s with eight threads). The lane is now chosen by a
one-hot select with an OR tree per bit, the same function in about half the
logic depth. The smaller piece then had too few pin positions on its die
edge for its 3,765 ports at 40% (PPL-0024, stopped in pin placement after
124 s, before any sign-off figure), so ``syn/config.mk`` places it at 36%.
The third attempt passed (row above) in 2,344 s with eight threads, and
detailed routing peaked at 10.4 GB.

``kfs_dedisp_run`` and ``kfs_dedisp_curve`` were laid out again after two
fixes to the run end and the refusal (rows above), with four threads each,
one after the other beside the walk frame.

Detailed routing sets the memory. ``kfs_sk_control`` needs 11 GB,
``kfs_pfb_memory`` 13.6 GB with its wider halos, ``kfs_integrator`` 13.2 GB,
ring 1 of the DMA 11.3 to 12.5 GB, ring 0 at 13 20.2 GB, a half of the
reorder buffer at 13 18.7 to 20.9 GB, a lane stage of
11,000 to 15,600 cells 3.6 to 5.4 GB, the lane stage with ``STAGE`` 0 (31,600
cells, mostly flops) 15.2 GB, and ``kfs_ingress`` (34,000 cells) peaked at
11.9 GB. On this machine two such runs do not fit side by side, so each run
was held before detailed routing until the one ahead of it had finished.
