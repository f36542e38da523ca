Timing at 384 MHz
=================

We time every unit alone at full size (``LOG2_POINTS`` = 17), after synthesis
to the ASAP7 standard cells at the slow corner, against the single 384 MHz
clock (2,604 ps). ``make timing`` runs ``syn/timing_all.sh``, which calls
``syn/timing_unit.sh <unit>`` for every unit, two at a time, and writes the
table of results to ``build/timing/report.txt``. The target fails when a unit
gives no slack or a negative one, or when a path between units does not fit
(``build/timing/links.txt``). The numbers are pre-placement estimates.
Placement, wires and clock skew are covered by a fixed margin rather than
measured.

Method
------

The script reads the unit's own lines of ``rtl/kfs.f`` with the package and
the RAM wrappers, and runs three steps.

- Yosys reads the SystemVerilog with ``read_slang``, flattens the unit and maps
  it with ``dfflibmap`` and ABC (delay target 2,604 ps) to the RVT cells of the
  slow-corner NLDM Liberty files (``AO``, ``INVBUF``, ``OA``, ``SEQ`` and
  ``SIMPLE``, SS). The cells the layout flow excludes are excluded here too.
- OpenROAD removes the buffers ABC inserted and rebuilds the fanout trees with
  ``repair_design`` at a maximum fanout of 16 and zero wire length. Without
  this step a macro address or a wide select sits on one driver and reads as
  tens of nanoseconds, which says nothing about the logic.
- OpenSTA in the same run reports the worst paths, the worst slack and the
  worst slacks of the paths that start at an input or end at an output. It
  also writes the port figures for the check of paths between units
  (``port_slack.txt``), described below.

The RAM wrappers are built with ``KFS_ASAP7_MACROS``, so every array over
4,096 bits becomes the stand-in macros that the layout flow uses, with their
own Liberty timing (218 ps clock to output, 50 ps setup). Smaller arrays,
including the flop delay lines of the FFT, are flops. The twiddle generator
(``kfs_twiddle``) is timed alone as well as inside ``kfs_fft``.
``KFS_TIMING_RAMS=flops`` with a smaller ``KFS_LOG2_POINTS`` keeps the arrays
in flops, which is useful for a quick look at the logic but not for the
figures. ``KFS_TIMING_STA_ONLY=1`` repeats the timing step on the last
netlist.

Constraints and margin
----------------------

``syn/timing_unit.sdc`` holds the constraints.

=========================  ==========================================================
Item                       Setting
=========================  ==========================================================
Clock                      ``clk``, 2,604 ps
Setup uncertainty          521 ps (20% of the period)
Input delay, max and min   781 ps and 0 ps, driven by ``BUFx2``
Output delay, max and min  781 ps and -26 ps, load 3.9 fF
``pps`` input delay        1,302 ps and 260 ps, as in ``syn/constraint.sdc``
``rst_n``                  false path
=========================  ==========================================================

Wire load is not modelled before placement, so we hold back a fifth of the
period as setup uncertainty. A path with zero slack has about 2,080 ps of cell
delay plus the setup time of its endpoint. The reset net is left untimed here
because its buffer tree only exists after placement, and the layout flow times
it. No clock is relaxed and no other path is excepted.

Timing measures in the RTL
--------------------------

The measures below were taken in the RTL where a unit missed the margin. Each
keeps the behaviour and the latency at the unit's ports.

- RAM wrappers. The address, enables and write data of a large RAM drove up
  to 288 macro pins from one register, and the row select fed a 32-to-1
  multiplexer over 576 bits in the cycle after the read, which put the FFT's
  stage 0 delay line 9.8 ns over the limit. The wrappers now register their
  ports once per block of at most 32 macros, hold a one-hot row select per 32
  bits of read data and register the multiplexer output. The read latency is
  three cycles, and every unit absorbs the two extra cycles inside, as its
  own note describes.
- ``kfs_fft_cmul``. One twiddle generator serves the eight lanes of a rotator,
  so each twiddle bit drove 16 multipliers. Each complex multiplier registers
  its own copy of the twiddle, kept apart by a ``keep`` attribute because
  Yosys would merge the equal registers, and the rotators form their twiddle
  index one cycle earlier. The first cycle registers each 18 x 16 product as
  two 18 x 8 partial products, which the second cycle adds into its split
  sums, so the latency stays at three cycles.
- ``kfs_fft_delay``. The output half select of a RAM delay line is held in
  eight copies of 36 bits each, and the hold register loads on every cycle.
- ``kfs_stokes_channel``. Stage 2 registers the four partial products of
  each output, and stage 3 sums them, with the low nine bits summed on their
  own so that the widest adder stays at 28 bits.
- ``kfs_sk_eval``. M enters the S2 product as three 3-bit parts, and the
  partial products are summed over stages 2 and 3.
- ``kfs_ingress_histogram``. The program length is stored as it arrives, and
  the end test compares the next beat count with it, so no borrow chain sits
  behind the input port.
- ``kfs_ctrl`` read data. A register that only an APB write changes is read
  in the setup phase into a held word, because no write completes between
  setup and access. Status, interrupt status, counters, the PPS latch and
  count, the table answer and the values of other units can change in that
  cycle, so they are selected in the access cycle by a one-hot select that
  is registered at setup. PRDATA is the OR of the two. The checker asserts
  that the held word and the select equal the setup decode of the access
  cycle.
- ``kfs_ctrl`` PPS count. ABC mapped the increment of the PPS count as a
  ripple of OR3 gates in front of PRDATA and ``ctrl_ingress_pps_count``.
  ``kfs_ctrl_pps`` now keeps the count and the count plus one in two
  registers (``u_pps.pps_count_q`` and ``u_pps.pps_count_next_q``), which
  advance together on an accepted or missing edge. The time port and PRDATA
  read one select between the two, made on the accept decision of the cycle,
  so neither waits on a carry. The checker asserts that the second register
  stays one above the first.
- ``kfs_ctrl`` start gating. A STOP and a PPS_PERIOD write act on the start
  pulse and the PPS checker in their access cycle. APB4 follows every setup
  phase with its access phase, and a register access completes in its first
  access cycle, so both strobes are taken from the registered setup and not
  from PSEL and PENABLE. With PSEL in front of the PPS accept, ABC had folded
  the accept into the carry chains of the PPS count copy and of the
  statistics counters. The checker asserts that these strobes fall in a
  completing access cycle.
- ``kfs_dma`` ingest. The words that the open record still expects are kept
  in a register (``remaining_q``), and the FIFO level is compared against a
  constant for every beat size, so the close decision in front of the drop
  counter (``close_drop_count``) holds no wide adder.
- ``kfs_dedisp_curve``. The curve order ``decreasing`` is a register loaded
  from the curve ends, which are known a few cycles into the admission scan.
  The walk starts only after an admitting verdict, so no user sees the
  register before it has settled. The 16-bit compare has left the walk's
  value address and the overlay request.

Results
-------

Slack is the worst setup slack with the margin applied, in picoseconds.
Input and output are the worst slacks of the paths that start at an input or
end at an output. Cells are counted after mapping, before the fanout trees.
The units were timed one or two at a time, on different commits. Each row is
one run of ``syn/timing_unit.sh`` as ``make timing`` calls it, on the RTL of
the commit in the RTL column.

==================  =======  ======  =======  =======  =======  ==================================================================================
Unit                Cells    Slack   Input    Output   RTL      Worst path
==================  =======  ======  =======  =======  =======  ==================================================================================
``kfs_ingress``     26,769   179.5   179.5    179.5    024f19b  commit spectrum input to ``ingress_ctrl_commit_taken``
``kfs_fft``         631,537  161.4   726.2    1,095.4  8ed317a  lane rotator ``kfs_twiddle`` (lane 4), inside the coarse-fine product
``kfs_dma``         77,137   221.0   563.9    937.6    670768f  ring 0 ``publish_ptr_q`` to the drop counter ``close_drop_count``
``kfs_ctrl``        12,170   193.8   193.8    193.8    670768f  ``ingress_ctrl_running`` through the write checks to ``apb_pslverr``
``kfs_twiddle``     5,732    555.7   839.1    1,194.6  067f04a  inside the coarse-fine product
``kfs_filterbank``  60,260   2.8     2.8      2.8      024f19b  ``sk_filterbank_frame`` through the run end and launch decode to the overlay grant
``kfs_dedisp``      103,157  174.0   174.0    174.0    024f19b  ``filterbank_dedisp_value`` through the run end to the overlay request
``kfs_pfb``         96,282   665.4   859.5    1,104.5  067f04a  coefficient from the memory module to the tap product register ``high_q``
``kfs_separate``    33,891   409.4   409.4    1,174.3  6860f54  ``fft_separate_frame`` to the held status register
``kfs_stokes``      67,313   112.8   883.8    1,188.8  067f04a  stage 1 registers to one partial product of stage 2
``kfs_sk``          127,737  234.4   445.4    1,188.8  067f04a  ``s2_shift_s3`` to ``yy_term_s4``, S2 term rounding
``kfs_integrator``  45,430   456.1   1,142.3  1,083.4  6b530dc  ``release_data_q`` to the header output
==================  =======  ======  =======  =======  =======  ==================================================================================

Since the commits of the RTL column, the units' RTL has changed only as the
Synthesis note lists under Results. The reorder banks of ``kfs_separate``
choose their macro shape by count, which gives the same macros at full size.
The other changes are in checkers, a renamed local parameter, a RAM wrapper
parameter whose default keeps the old shape, and package additions that the
units do not read. No row was measured again after them. The rows of ``kfs_ingress``,
``kfs_filterbank``, ``kfs_dedisp``, ``kfs_dma`` and ``kfs_ctrl`` are on the
RTL of this tree, and these runs gave the same cells and slacks as the
earlier runs of the same units.
``syn/timing_unit.sh`` now reads ``rtl/common/kfs_rst_sync.sv`` with the
other common files, because the walk frame of ``kfs_dedisp`` instantiates it.

Every unit meets the margin. The filterbank's worst path runs from its
frame input to the grant of the overlay port and leaves 2.8 ps. Its worst
path between registers is ``r3_ctx`` to ``u_pack.s1_low``, with 317.8 ps.
The next smallest slacks are those of ``kfs_stokes``, in its stage 2
partial products, and ``kfs_fft``. The overlay request of ``kfs_dedisp``
leaves 244.2 ps from a register and 174.0 ps from the value input through
the run end, and the recovery checks of its walk frame, whose reset is
released from local flops, leave 1,918.2 ps. In ``kfs_ctrl`` the path from
the PPS phase (``u_pps.check_phase_q``) through the window end compare and
the count select leaves 432.9 ps at ``ctrl_ingress_pps_count`` and 378.7 ps
at ``apb_prdata``, and its worst path between registers, into
``u_pps.pps_count_next_q``, leaves 319.9 ps.

Slack moves by tens of picoseconds or more from one synthesis to the next,
even on a path whose RTL did not change. The boxcar running sums of
``kfs_dedisp`` (``u_boxcar.slot_running_q``) show it most. In the row's run
they do not set the unit's slack, so they have 174.0 ps or more. On the RTL
of commit 3c9053f, with the same boxcar RTL, they had 64.5 ps, and a copy of
that tree with the run control still inside ``kfs_dedisp`` gave 35.9 ps.
Earlier forms of the search RTL gave from -22.6 to 51.3 ps there.

Paths between units
-------------------

The top level (``kfs_top``) connects unit ports directly, with three
exceptions. The reset synchronizer drives ``rst_n`` of every unit, which is a
false path here. ``chain_busy``, the OR of six frame valids and the busy
outputs of the integrator and the filterbank, feeds ``kfs_ctrl`` through two
levels of gates, and ``fft_ctrl_spectrum_overflow`` is an AND of three fields
of the FFT output frame.

Each unit's run applies the 521 ps margin and assumes that every neighbour
takes 781 ps of the cycle at a port. A path that crosses k links between
units therefore fits in the cycle, with the margin counted once, when the
slacks of its pieces in each unit add up to at least k x 521 ps, plus about
25 ps per gate level of the top level. For a path across one link that is
the output slack of the sender plus the input slack of the receiver. A path
that enters or leaves at a pin of ``kfs_top`` keeps the 781 ps of the pin
constraint, so it needs nothing more.

Every unit run writes, per port of the unit:

- the worst slack from the input port to a register,
- the worst slack from a register to the output port,
- the worst slack from the input port to each output port it reaches
  without a register.

``syn/timing_links.py`` reads the instances and assigns of ``kfs_top``, joins
those figures along every path that starts at a register or a pin of
``kfs_top``, crosses at least one link and ends at a register or a pin, and
lists for each link the worst path that crosses it first, with its margin
(the sum of slacks less k x 521 ps and the gates). ``make timing`` runs it
after the units and fails on a negative margin or on a unit of ``kfs_top``
without figures in ``build/timing``. A unit left out of a run counts with its
last figures there.

The search stops a path where it comes back to a port that it has already
passed. Such a path would be a combinational loop, which ``make elab`` rules
out, so every real path is still followed. A path may cross one unit twice
through different ports, as a real path can.

``--bound unit=input,output`` enters a unit without figures from its worst
input and output slack. Every port takes the worst figure of its side, and
every input is taken to reach every output at the larger of the two. No real
path through the unit can have less slack, because both worst figures
include the paths through it. A path through a unit has at most 521 ps of
slack, at zero delay, so a unit whose larger figure reaches 521 ps has no
such path and its bound assumes none. A link whose worst path has a negative
margin and takes any figure from a bound is listed as not proven and fails
the check like a link that fails on real figures. The search also fails
after a million steps, which bounds on ``kfs_ctrl`` and the units around it
can reach.

Two units have paths from an input port to an output port:

- ``kfs_ctrl``: ``apb_psel`` and ``apb_penable`` to ``apb_pslverr``;
  ``ingress_ctrl_running`` and ``chain_busy`` to ``ctrl_ingress_start`` and
  ``apb_pslverr``; ``chain_busy``, ``ingress_ctrl_running``,
  ``ingress_ctrl_config_count``, ``filterbank_ctrl_config_count``,
  ``dma_ctrl_head`` and ``dma_ctrl_axi_halted`` to ``apb_prdata``. In the
  RTL of the first table below, whose STOP and PPS_PERIOD strobes were still
  formed from PSEL and PENABLE, ``apb_psel`` and ``apb_penable`` also reached
  ``ctrl_ingress_start``, ``ctrl_ingress_pps_count`` and
  ``ctrl_ingress_sample_offset``.
- ``kfs_ingress``: ``ctrl_ingress_commit_spectrum`` and
  ``ctrl_ingress_commit_armed`` to ``ingress_ctrl_commit_taken``.

So some paths cross two links within one cycle, from ``kfs_ingress`` through
``kfs_ctrl`` back into ``kfs_ingress`` (the run state gating the start) and
from ``kfs_ctrl`` through ``kfs_ingress`` back into ``kfs_ctrl`` (the commit
match). The check follows them as described.

The transient search adds 16 links and these paths from an input port to an
output port:

- ``kfs_filterbank``: ``dedisp_filterbank_overlay`` and
  ``sk_filterbank_frame`` to ``filterbank_dedisp_overlay``, because a
  request is granted in its own cycle.
- ``kfs_dedisp``: ``filterbank_dedisp_value`` to
  ``dedisp_filterbank_overlay`` (the run end withdraws a request in its own
  cycle), and ``ctrl_dedisp_pop`` to ``dedisp_ctrl_candidate_event`` and
  ``dedisp_ctrl_dropped_event`` (a push that meets a pop).
- ``kfs_ctrl``: ``apb_psel`` and ``apb_penable`` to ``ctrl_dedisp_pop``, and
  the search status inputs to ``apb_prdata``.

So the overlay request crosses two links in one cycle, from a search register
through the filterbank's grant back into a search register.

The check below is from ``syn/timing_links.py`` on the rows of ``kfs_ctrl``,
``kfs_dma``, ``kfs_ingress``, ``kfs_filterbank`` and ``kfs_dedisp``, which
are on the RTL of this tree. The other six units enter by ``--bound`` from
their rows. Each of them has a larger worst figure than the 521 ps that a
path through a unit can keep, so their bounds assume no path from an input
to an output:

.. code-block:: sh

   python3 syn/timing_links.py --bound kfs_pfb=859.5,1104.5 \
     --bound kfs_fft=726.2,1095.4 --bound kfs_separate=409.4,1174.3 \
     --bound kfs_stokes=883.8,1188.8 --bound kfs_sk=445.4,1188.8 \
     --bound kfs_integrator=1142.3,1083.4

It checked all 85 links of ``kfs_top``, and every one passes on real
figures or on bounds (none is left not proven). The table gives the worst
link of each group.

==================================================  =======  ==========================================================================================
Links                                               Margin   Worst path
==================================================  =======  ==========================================================================================
Overlay request, ``kfs_dedisp`` to the filterbank   185.1    search register, request, filterbank grant, a search register
``chain_busy`` from eight units                     476.8    ``filterbank_busy`` register, two gate levels, ``kfs_ctrl`` to ``apb_pslverr``
Queue pop, ``kfs_ctrl`` to ``kfs_dedisp``           490.5    ``apb_psel``, ``ctrl_dedisp_pop``, drop decision, a ``kfs_ctrl`` counter
Value tap, the filterbank to ``kfs_dedisp``         570.8    value register, run end, request, filterbank grant, a search register
Status and counts read by control                   676.5    ``dedisp_ctrl_head`` register, ``kfs_ctrl`` read multiplexer to ``apb_prdata``
Ingress status to control                           710.6    ``ingress_ctrl_running`` register, ``kfs_ctrl`` to ``apb_pslverr``
``sk_filterbank_frame`` to the filterbank           746.0    ``kfs_sk`` bound, filterbank grant, a search register
Overlay answer, the filterbank to ``kfs_dedisp``    770.7    ``filterbank_dedisp_overlay`` register to a search register
Start, stop, commit and time base to the ingress    872.7    ``ctrl_ingress_commit_spectrum`` register to an ingress register
Configuration to every unit                         968.1    ``ctrl_ingress_live`` register to an ingress register
Signal chain, ingress to DMA                        984.0    ``fft_separate_frame`` (bound) to a ``kfs_separate`` register (bound)
Events to the statistics counters                   1,046.8  ``sk_ctrl_flagged_event`` (bound) to a ``kfs_ctrl`` register
Table answers                                       1,432.0  PFB ``table_rsp`` (bound) to a ``kfs_ctrl`` register
Table requests                                      1,494.5  ``ctrl_units_table_req`` register to a PFB register (bound)
==================================================  =======  ==========================================================================================

Of the links of ``kfs_ctrl`` and ``kfs_dma``, the worst between the two is
878.5 ps (``dma_ctrl_head`` through the ``kfs_ctrl`` read multiplexer to
``apb_prdata``), and the worst from the DMA to control is 1,004.5 ps
(``dma_ctrl_axi_halted``). The worst path over two or more links is the
overlay request above, 185.1 ps. The start pulse and the PPS count to the
ingress have 1,169.2 and 1,193.7 ps.

Not measured
------------

- Hold was not checked, because the clock tree and wires do not exist before
  placement.
- Only the slow corner was timed.
- The stand-in macros carry fixed delays, so RAM timing is only as good as
  their Liberty files.
- The top level is not timed as one block. Its paths between units are
  checked as above, with an estimate of 25 ps per gate level for the logic
  of ``kfs_top`` and with bounds for six units.
- ``make timing`` has not run over every unit on one commit (see the RTL
  column of Results).

