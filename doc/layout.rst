Layout
======

We lay out the design with the stock OpenROAD flow on ASAP7, one piece at a
time, from one configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). A piece is a unit or a submodule of a unit at a
reduced ``LOG2_POINTS``. Detailed routing of the largest pieces takes up to
21 GB (see Memory), so we keep a piece near 30,000 cells, and several pieces
run side by side as memory allows. ``PNR_PIECES`` in the Makefile lists the
47 pieces.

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
value that ``kfs_fft`` gives its instance at 10. The four rotator frames
differ only in it and are four pieces.

We size the pieces from the flow's synthesis step (``KFS_PNR_TARGET=synth
syn/pnr.sh <module> <size> [NAME=VALUE ...]``), which stops after synthesis
and prints the cell count.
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
     - whole unit, every module kept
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
- ``kfs_separate`` is laid out by submodule, because the whole unit at 13
  does not fit this machine in detailed routing (see Reorder buffer). The
  unit only connects its frame control ``kfs_separate_frame``, the two halves
  of the reorder buffer (``kfs_separate_half``, 32 banks and 32 macros each)
  and the pairing and separation ``kfs_separate_pair``.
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
- The walk frame's flops take a reset released by a two-stage
  ``kfs_rst_sync`` of its own. Released from ``rst_n`` through the buffer
  tree of the whole piece, the reset reached ``rmw_modify_q`` 1,308.6 ps
  after the clock edge and missed its recovery check at the slow corner by
  114.0 ps.
- The run control of ``kfs_dedisp`` (settings, run state, time samples and
  group sequencing) is the piece ``kfs_dedisp_run``, with 899 cells at 10
  against the 906 that the unit had of its own before the move.
  ``kfs_dedisp`` only connects ``kfs_dedisp_run`` and the six other
  submodules, and a Yosys synthesis of it with the seven as black boxes
  leaves no other cell, so every gate of the unit is in a piece. The move
  keeps every register and cycle. An eqy check of the unit before the move
  against the new hierarchy, with the six other submodules as black boxes
  and the registers of ``kfs_dedisp_run`` matched by name, passed at
  ``LOG2_POINTS`` 10, 13 and 17. It failed, as it must, on a copy with the
  merge strobe of the selection formed with OR instead of AND, and on one
  with the old-run window one cycle short.

What the pieces leave out: the top level of ``kfs_dma``, which has no logic
of its own, and two gates of ``kfs_top``, the OR of the ten busy signals into
``chain_busy`` and the AND that forms the spectrum overflow for control. The
reset synchronizer of ``kfs_top`` is a piece of its own. The FFT pieces hold
all of the FFT's logic, and ``kfs_stokes``, ``kfs_pfb``, ``kfs_sk``,
``kfs_separate`` and ``kfs_dedisp`` have none outside their pieces.

Configuration
-------------

Every piece takes the settings of ``syn/config.mk``: the slow (WC) and fast
(BC) corners, the stand-in RAM macros, a core at 40% utilization with a 2 µm
macro halo, the platform's power grid and a hold repair to 10 ps. The hold
repair target is not a timing constraint, and sign-off still checks hold at
0. The flow repairs hold on estimated wires after clock tree synthesis and
global routing, and not after detailed routing, so the margin is left for
the routed wires. The pieces below differ.

.. list-table::
   :header-rows: 1
   :widths: 28 12 10 14 10 26

   * - Piece
     - Utilization
     - Macro halo
     - Power grid
     - Hold repair
     - Reason
   * - ``kfs_rst_sync``
     - 10%
     - 2 µm
     - platform
     - 10 ps
     - at 40% the core is narrower than its two flops and detailed placement
       fails
   * - ``kfs_pfb_memory``
     - 30%
     - 6 µm
     - ``syn/pdn_narrow.tcl``
     - 10 ps
     - pin access and supply vias of ``fakeram7_64x21``, see below
   * - ``kfs_integrator``
     - 40%
     - 2 µm
     - ``syn/pdn_narrow.tcl``
     - 10 ps
     - supply vias of ``fakeram7_64x21``
   * - ``kfs_separate_half`` ``HALF=0``
     - 30%
     - 6 µm
     - ``syn/pdn_narrow.tcl``
     - 30 ps
     - 32 bank macros, and write-data paths into them (see below)
   * - ``kfs_separate_half`` ``HALF=1``
     - 30%
     - 6 µm
     - ``syn/pdn_narrow.tcl``
     - 10 ps
     - 32 bank macros
   * - ``kfs_dma_ring``, both rings
     - 40%
     - 2 µm
     - platform
     - 30 ps
     - write-data paths into the FIFO macros
   * - ``kfs_dedisp_walk_frame``
     - 36%
     - 2 µm
     - platform
     - 10 ps
     - 3,765 ports, too many pin positions for the die edge at 40%
   * - ``kfs_sk_control``
     - 40%
     - 2 µm
     - platform
     - 10 ps, up to 40% hold buffers
     - about 3,200 hold endpoints at clock tree synthesis, see below

The reasons in more detail:

- A ``fakeram7_64x21`` is 5.5 µm wide with about 50 pins on M4 along one
  11 µm edge. With the 2 µm halo the router of ``kfs_pfb_memory`` could not
  reach them between neighbours and left about 1,100 shorts over the next
  macro. The 6 µm halo leaves a 12 µm channel, and 30% utilization gives the
  room that the halos take.
- The macro's M4 supply pins span 5.41 µm and the platform's M5 straps
  repeat every 5.4 µm, so a macro can lie with no strap wholly over its pins
  and get no via (PSM-0069 in the final report). ``syn/pdn_narrow.tcl`` adds
  a second set of M5 straps halfway between the first. ``kfs_sk_control``
  has the same macros, passed its supply check on the platform grid and
  keeps it.
- The halves of the reorder buffer take the narrow straps too, because their
  ``fakeram7_128x64`` have not been laid out with the platform's. With the
  6 µm halo the macro placer tiled their 32 macros at 30% and found no
  tiling at 35% or 40% (MPL-0003).
- The write-data registers of the DMA ring FIFOs and of the low half of the
  reorder buffer feed RAM macros whose clock pins sit later on the tree than
  the registers', by 23 ps in ring 1 and 20 ps in the low half. With a 10 ps
  repair the routed wires left ring 1 at -7.1 ps and the low half at -1.0 ps
  of BC hold, so these pieces repair to 30 ps.
- Repairs to 0 ps, the flow's default, left BC misses after routing of
  0.001 ps (the removal check of the reset input of ``kfs_dedisp_select``)
  and 0.7 ps (``kfs_fft_cross``). 10 ps stays under the 19 ps that a
  flop-to-flop path keeps without repair, so shift registers get no hold
  buffers from it.
- The BC misses above were timed without the routed wires at BC (see
  Sign-off check).
- ``kfs_sk_control`` starts its hold repair at clock tree synthesis with
  about 3,200 failing endpoints, the worst at the write data of the SK RAM
  macros, whose ``fakeram7_64x21`` hold time is 50 ps. With the composed
  budgets the flow's limit of 20% of the instances stopped the repair at
  5,398 buffers, with -39.9 ps left, and the run failed (RSZ-0060).
  ``syn/hold_buffers.tcl`` raises the limit to 40% for this piece at clock
  tree synthesis and global routing, and the second run inserted 7,475 and
  464 buffers and passed.

Running
-------

``make pnr`` runs every piece of ``PNR_PIECES``, and a list on the command
line picks some, for example::

   make pnr PNR_PIECES="kfs_integrator:10 kfs_fft_sdf_stage:10:STAGE=1,LATENCY=65"

Each piece has its own work area, ``build/pnr/<module>_<size>`` with the
parameters appended (``kfs_fft_sdf_stage_10_STAGE1_LATENCY65``).
``KFS_PNR_CORES`` sets
the flow's threads, ``KFS_PNR_TIMEOUT`` its time limit (4 hours), and
``KFS_PNR_CHECK_ONLY=1`` repeats only the check on an earlier run.

Sign-off check
--------------

``syn/pnr_check.py`` fails a piece unless the router reports no DRC
violation, every signal net has wires, the setup and hold slack are not
negative at the slow (WC) and fast (BC) corners with the extracted parasitics
read for each corner, and every port has its own minimum and maximum delay in
the SDC the flow wrote. The timing is ``syn/pnr_sta.tcl`` in OpenROAD on the
final database.

Before commit ``65f48a5`` the check read the parasitics once, without a
corner, and that annotates the WC corner only, so BC was timed without the
routed wires. Rows from that check say so in their check column. On the 13
pieces checked both ways, the wires at BC took up to 30.1 ps from BC setup
and added up to 3.8 ps to BC hold, and WC did not change.

Port delays
-----------

The port budgets, the skew budget between pieces and the rule that makes
their minimum delays compose are those of the Synthesis note, Constraints.
A piece that meets hold at its outputs and a neighbour that meets hold at its
inputs then meet hold on the link between them, as long as the clock tree
that joins them keeps the skew between their reference flops within the
budget.

The delays count from the clock at one standard-cell flop of the piece
(``-reference_pin``) rather than from the clock port, because the neighbours
hang on the same balanced tree. Counted from the port, an input that goes
straight into a flop fails hold by the whole insertion delay of the piece's
own clock tree, -304 ps after clock tree synthesis in ``kfs_integrator``. A
macro is never the reference, because it has its own clock branch. PPS comes
from the board and keeps delays from the clock port.

``syn/link_hold.sh``, which runs in the test suite as ``link_hold``, checks
that the budgets compose for data and for the reset. It writes small ASAP7
netlists of a sending and a receiving piece, with port flops from one buffer
shallower to three deeper on the clock tree than the reference flop and
behind up to six hold buffers. Every link is built three times, once into the
D pin of a ``DFFHQNx1`` and twice from a ``DFFASRHQNx1``, as the reset
synchronizer drives ``rst_n``, into the ``RESETN`` or the ``SETN`` pin of a
``DFFASRHQNx1``. Those are the two pins that ``rst_n`` drives in the
synthesized units. Each piece is timed alone in OpenSTA with
``syn/constraint.sdc`` at BC and WC. The two pieces are then joined with
buffer chains on the receiver's clock, and the check fails if a link that
meets hold or removal at both of its ports alone misses it joined while the
skew between the reference flops is within the skew budget, which it reads
from ``link_skew`` in the constraint file (26 ps). It also fails if the file
sets no ``link_skew``. Recovery is reported and not checked, because the
chains only delay the receiver's clock, which favours recovery. With the
present budgets every such link passes, the closest by 27 ps in hold and by
30 ps in removal, both at BC with 24.6 ps of skew. ``KFS_LINK_SDC`` names
another constraint file to check.

Composed port budgets
---------------------

The pieces below were laid out with the port budgets that compose (minimum
input delay 0, minimum output delay -26 ps), 41 of the 47, on the RTL and
constraint file of this tree, ``kfs_ctrl`` with the repaired PPS checker and
both DMA rings with the ring geometry repair. The other 6 are under Earlier
port budgets. Cells are standard cells after detailed placement and in the
final database, slack is in picoseconds, and wall time is the flow alone,
without the check. A run that was held before detailed routing until memory
was free counts the time it was held. The repair target column gives the
hold margin that the run's repair used. The runs had one to eight threads
each, beside up to four other layouts and the simulations of this tree.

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
     - 29, 34
     - 1,691.1
     - 1,762.4
     - 31.7
     - 13.9
     - 10
     - 90
     - pass
   * - ``kfs_fft_lane_index:10``
     - 493, 599
     - 1,381.8
     - 1,613.3
     - 21.1
     - 10.3
     - 10
     - 201
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=0``
     - 87, 91
     - 1,602.8
     - 1,716.9
     - 21.7
     - 11.7
     - 10
     - 99
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=1``
     - 55, 59
     - 1,678.4
     - 1,752.7
     - 27.9
     - 14.9
     - 10
     - 101
     - pass
   * - ``kfs_fft_rotator_index:10:PAIR=2``
     - 29, 32
     - 1,695.7
     - 1,764.6
     - 26.7
     - 13.1
     - 10
     - 92
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=98``
     - 284, 314
     - 889.1
     - 972.3
     - 16.8
     - 10.3
     - 10
     - 124
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=127``
     - 282, 310
     - 889.4
     - 972.4
     - 17.9
     - 9.8
     - 10
     - 202
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=138``
     - 282, 312
     - 890.3
     - 972.8
     - 25.6
     - 11.2
     - 10
     - 140
     - pass
   * - ``kfs_fft_rotator_frame:10:LATENCY=143``
     - 282, 305
     - 887.1
     - 971.2
     - 13.1
     - 9.7
     - 10
     - 125
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=4,LATENCY=130``
     - 11,962, 12,171
     - 743.0
     - 1,309.8
     - 24.5
     - 8.3
     - 10
     - 1,985
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=5,LATENCY=135``
     - 13,018, 13,171
     - 592.6
     - 1,254.8
     - 24.9
     - 8.7
     - 10
     - 2,541
     - pass, BC without wires
   * - ``kfs_fft_sdf_stage:10:STAGE=6,LATENCY=141``
     - 10,884, 11,006
     - 838.1
     - 1,346.6
     - 28.4
     - 11.7
     - 10
     - 1,263
     - pass
   * - ``kfs_fft_cross:10:LATENCY=146``
     - 20,490, 20,745
     - 383.9
     - 994.1
     - 28.5
     - 11.2
     - 10
     - 5,479
     - pass, second attempt, BC without wires
   * - ``kfs_stokes_channel:10``
     - 21,537, 21,755
     - 869.8
     - 1,760.6
     - 12.4
     - 6.3
     - 10
     - 2,894
     - pass, BC without wires
   * - ``kfs_separate_frame:13``
     - 2,085, 2,136
     - 1,247.2
     - 1,503.0
     - 28.5
     - 12.4
     - 10
     - 412
     - pass
   * - ``kfs_dedisp_run:10``
     - 1,365, 1,423
     - 677.7
     - 861.4
     - 37.3
     - 13.0
     - 10
     - 257
     - pass
   * - ``kfs_dedisp_walk_lane:10``
     - 2,635, 2,687
     - 1,152.4
     - 1,501.1
     - 30.9
     - 15.4
     - 10
     - 489
     - pass
   * - ``kfs_dedisp_select:10``
     - 14,919, 15,093
     - 660.0
     - 1,281.8
     - 33.1
     - 12.1
     - 10
     - 3,621
     - pass, second attempt, BC without wires
   * - ``kfs_ctrl:10``
     - 17,159, 17,441
     - 436.2
     - 748.3
     - 25.4
     - 9.7
     - 10
     - 2,235
     - pass
   * - ``kfs_separate_pair:13``
     - 4,652, 4,698
     - 914.6
     - 1,385.5
     - 29.5
     - 14.7
     - 10
     - 504
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=3,LATENCY=118``
     - 15,329, 15,641
     - 512.9
     - 1,228.8
     - 26.8
     - 10.0
     - 10
     - 3,515
     - pass, BC without wires
   * - ``kfs_fft_cmul:10``
     - 9,209, 9,340
     - 465.3
     - 1,200.8
     - 28.0
     - 11.5
     - 10
     - 1,757
     - pass, BC without wires
   * - ``kfs_pfb_lane:10``
     - 10,070, 10,159
     - 720.8
     - 1,321.3
     - 38.5
     - 15.1
     - 10
     - 1,988
     - pass, BC without wires
   * - ``kfs_stokes_frame:10``
     - 2,152, 2,551
     - 1,282.5
     - 1,558.7
     - 14.4
     - 10.0
     - 10
     - 462
     - pass
   * - ``kfs_sk_channel:10``
     - 8,452, 8,860
     - 1,163.8
     - 1,559.8
     - 14.7
     - 4.2
     - 10
     - 2,401
     - pass, BC without wires
   * - ``kfs_sk_eval:10``
     - 8,163, 8,246
     - 507.4
     - 1,219.4
     - 31.9
     - 16.4
     - 10
     - 1,782
     - pass, BC without wires
   * - ``kfs_dedisp_port:10``
     - 7,533, 7,635
     - 440.4
     - 710.3
     - 31.8
     - 10.5
     - 10
     - 3,447
     - pass, BC without wires
   * - ``kfs_dedisp_boxcar:10``
     - 24,333, 24,912
     - 413.6
     - 914.6
     - 31.4
     - 12.2
     - 10
     - 4,369
     - pass, BC without wires
   * - ``kfs_dedisp_queue:10``
     - 5,203, 5,681
     - 809.6
     - 932.5
     - 28.1
     - 10.3
     - 10
     - 821
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=2,LATENCY=101``
     - 16,096, 16,684
     - 634.1
     - 1,281.7
     - 28.2
     - 11.7
     - 10
     - 4,475
     - pass, BC without wires
   * - ``kfs_sk_schedule:10``
     - 11,173, 11,404
     - 408.4
     - 1,143.9
     - 27.0
     - 8.7
     - 10
     - 3,744
     - pass, BC without wires
   * - ``kfs_twiddle:10``
     - 8,555, 8,608
     - 1,005.5
     - 1,682.8
     - 25.8
     - 13.0
     - 10
     - 1,845
     - pass, BC without wires
   * - ``kfs_fft_frame:10``
     - 5,985, 7,307
     - 760.6
     - 907.6
     - 23.0
     - 10.4
     - 10
     - 846
     - pass
   * - ``kfs_dedisp_curve:14``
     - 9,150, 9,308
     - 765.2
     - 963.5
     - 21.3
     - 2.0
     - 10
     - 2,220
     - pass, BC without wires
   * - ``kfs_dma_axi_write:10``
     - 9,194, 9,370
     - 579.4
     - 832.4
     - 34.6
     - 14.7
     - 10
     - 2,378
     - pass, BC without wires
   * - ``kfs_dma_ring:10:RING=1,BEAT_W=128``
     - 31,309, 37,192
     - 272.2
     - 788.6
     - 45.5
     - 18.9
     - 30
     - 2,539
     - pass
   * - ``kfs_dedisp_walk_frame:10``
     - 26,384, 26,678
     - 37.1
     - 550.0
     - 29.9
     - 9.7
     - 10
     - 4,404
     - pass
   * - ``kfs_dma_ring:13:RING=0``
     - 48,870, 59,523
     - 261.0
     - 740.2
     - 46.8
     - 22.1
     - 30
     - 6,153
     - pass
   * - ``kfs_fft_sdf_stage:10:STAGE=1,LATENCY=65``
     - 22,447, 23,385
     - 504.0
     - 1,193.3
     - 23.0
     - 8.0
     - 10
     - 3,270
     - pass
   * - ``kfs_pfb_memory:10``
     - 20,935, 23,070
     - 909.4
     - 1,318.1
     - 16.7
     - 7.1
     - 10
     - 1,728
     - pass
   * - ``kfs_sk_control:10``
     - 26,165, 34,868
     - 1,178.1
     - 1,473.6
     - 11.1
     - 1.6
     - 10
     - 2,477
     - pass, second attempt

A pass in the check column means that ``syn/pnr_check.py`` passed, so the
router reported no DRC violation and no net is left unrouted. "BC without
wires" marks a check from before the parasitics were read for each corner
(see Sign-off check). The first
attempts of ``kfs_dedisp_select`` and ``kfs_fft_cross`` repaired hold to
0 ps and missed BC hold after routing (see Configuration).

The routed netlist of the ``kfs_ctrl:10`` run of this table passed
``commit_running`` and ``irq_count`` against the model and left reset with
every control output known in Icarus (``syn/netlist_test``, Netlist
tests note).

Earlier port budgets
--------------------

These 6 pieces are signed off only with the earlier port budgets, the
constraint file before commit ``891d86e`` (``git show
891d86e^:syn/constraint.sdc``), whose minimum input and output delays were
both +130.2 ps (5% of the cycle). Each row is one run of ``syn/pnr.sh`` with
that file and passed ``syn/pnr_check.py`` with it. The rows are not of this
tree in three ways:

- The constraint file is the earlier one. Its budgets left 260 ps of every
  link's hold check to neither side, so the rows do not show that hold is met
  between pieces.
- BC was timed without the routed wires (see Sign-off check).
- No piece's own RTL file has changed since its row was recorded, but of the
  shared files the package has since gained the types and configuration
  fields of the transient search, and the single-port RAM wrapper a choice of
  macro shape that is off by default.

The hold repair targets were those of the configuration at the time, 30 ps
for the low half of the reorder buffer and 0 or 10 ps for the others.
``KFS_PNR_CORES`` was 6 for ``kfs_ingress`` and 2 to 8 for the others, with
up to five pieces side by side.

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
   * - ``kfs_separate_half:13:HALF=0``
     - 27,045, 33,532
     - 0
     - 1,060.8
     - 1,483.8
     - 54.9
     - 23.4
     - 0
     - 6,477
     - pass, second attempt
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

The worst BC hold paths of ``kfs_filterbank``, ``kfs_integrator`` and the low
half of the reorder buffer are write-data paths into RAM macros. The routed
``kfs_integrator`` netlist of its row passed its netlist tests (Netlist tests
note).

Memory
------

Detailed routing sets the peak memory of a run. The table gives the peak of
the latest run of each piece that recorded one, with either constraint file,
and the threads it ran with. No peak was recorded for the other pieces,
which have fewer than 22,000 cells.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Piece
     - Peak (GB)
     - Threads
   * - ``kfs_dma_ring:13:RING=0``
     - 21.1
     - 8
   * - ``kfs_separate_half:13:HALF=1``
     - 20.9
     - 3
   * - ``kfs_separate_half:13:HALF=0``
     - 18.7
     - 3
   * - ``kfs_fft_sdf_stage:10:STAGE=0,LATENCY=0``
     - 15.2
     - not recorded
   * - ``kfs_pfb_memory:10``
     - 14.7
     - 6
   * - ``kfs_integrator:10``
     - 13.2
     - not recorded
   * - ``kfs_filterbank:10``
     - 12.1
     - 2 or 3
   * - ``kfs_ingress:10``
     - 11.9
     - 6
   * - ``kfs_dma_ring:10:RING=1,BEAT_W=128``
     - 11.6
     - 4
   * - ``kfs_sk_control:10``
     - 12.5
     - 6
   * - ``kfs_fft_sdf_stage:10:STAGE=1,LATENCY=65``
     - 10.1
     - 3
   * - ``kfs_dedisp_walk_frame:10``
     - 9.2
     - 3
   * - ``kfs_dedisp_select:10``
     - 8.8
     - 2 or 3
   * - ``kfs_dedisp_boxcar:10``
     - about 8
     - 2 or 3
   * - ``kfs_ctrl:10``
     - 5.9
     - 3
   * - ``kfs_fft_sdf_stage:10:STAGE=2,LATENCY=101``
     - 6.6
     - 2
   * - ``kfs_fft_sdf_stage`` ``STAGE=3`` to ``6``
     - 3.6 to 5.4 (4.3 and 3.7 in the latest runs of 4 and 6)
     - 2
   * - ``kfs_sk_schedule:10``
     - 3.9
     - 2
   * - ``kfs_dma_axi_write:10``
     - 3.4
     - 2
   * - ``kfs_dedisp_curve:14``
     - 3.3
     - 2
   * - ``kfs_twiddle:10``
     - 2.9
     - 2
   * - ``kfs_fft_frame:10``
     - 2.5
     - 2
   * - ``kfs_dedisp_walk_lane:10``,
       ``kfs_dedisp_port:10``, ``kfs_dedisp_queue:10``, ``kfs_dedisp_run:10``
     - 3.0 or less
     - 2 or 3

The machine has 23 GB, so two runs of 11 GB or more do not fit side by side.
Such a run is held before detailed routing until the one ahead of it has
finished, and ring 0 and the halves of the reorder buffer need the machine to
themselves in detailed routing.

Reorder buffer
--------------

``kfs_separate`` whole at 13 has 42,655 cells, and with the banks in the
macros of least capacity it has 256 ``fakeram7_64x21``. No layout of it
reached the end of detailed routing on this machine of 23 GB:

- With the 2 µm halo at 40% utilization the macro placer found no solution
  (MPL-0040).
- With the 6 µm halo that these macros need for pin access (see
  Configuration), 12% utilization and the narrow M5 straps, detailed routing
  was killed for memory in its first iteration at 24.3 GB, with eight
  threads and with four. At 4 µm and 18% it was killed the same way.
- A half of the reorder buffer with 128 of these macros, at 6 µm and 12%,
  was killed the same way at 24.1 GB. The router counted 7.1 million V1
  shapes in it, against 2.0 million in ``kfs_pfb_memory``.

The unit is therefore laid out as four pieces (see Pieces), and the banks
take the stand-in shape with the fewest macros (``FEWEST_MACROS`` of
``kfs_ram_sp``, Separation note, Memories), one ``fakeram7_128x64`` per bank
at 13 and 32 per half. At full size both rules give the same
``fakeram7_2048x39``, so the SRAM and macro figures of ``make synth`` do not
change.

Not done
--------

- 6 of the 47 pieces have not been laid out with the composed port budgets:
  ``kfs_ingress``, ``kfs_integrator``, ``kfs_filterbank``, lane stage 0 and
  both halves of the reorder buffer. Each needs 12 to 21 GB in detailed
  routing, so they run one or two at a time on this machine.
- 16 rows under Composed port budgets come from the check that timed BC
  without the routed wires. Their runs are not on this machine, so they have
  not been checked again.
- The skew budget between the reference flops of two pieces is not
  measured, because the top level is not laid out. Only ``link_hold`` shows
  on small netlists that the budgets compose within it.
- ``kfs_separate`` whole, ``kfs_top`` and the units above their pieces have
  no layout (see Reorder buffer and Pieces).
- No piece has a sign-off miss outstanding. Every row of both tables
  passes, and the pieces listed above lack a run with the composed budgets
  or with both corners' wires rather than have a failing one.
