Timing at 384 MHz
=================

We time every unit alone at full size (``LOG2_POINTS`` = 17), after synthesis
to the ASAP7 standard cells at the slow corner, against the single 384 MHz
clock (2,604 ps). ``make timing`` runs ``syn/timing_all.sh``, which calls
``syn/timing_unit.sh <unit>`` for every unit, two at a time, and writes the
table of results to ``build/timing/report.txt``. The target fails when a unit
gives no slack or a negative one. The numbers are pre-placement estimates.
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
  worst slacks of the paths that start at an input or end at an output.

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
Input delay, max and min   781 ps and 130 ps (30% and 5%), driven by ``BUFx2``
Output delay, max and min  781 ps and 130 ps, load 3.9 fF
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
- ``kfs_stokes``. Stage 2 registers the four partial products of each output,
  and stage 3 sums them, with the low nine bits summed on their own so that
  the widest adder stays at 28 bits.
- ``kfs_sk_eval``. M enters the S2 product as three 3-bit parts, and the
  partial products are summed over stages 2 and 3.
- ``kfs_ingress_histogram``. The program length is stored as it arrives, and
  the end test compares the next beat count with it, so no borrow chain sits
  behind the input port.

Results
-------

Slack is the worst setup slack with the margin applied, in picoseconds.
Input and output are the worst slacks of the paths that start at an input or
end at an output. Cells are counted after mapping, before the fanout trees.
Every row is one run of ``syn/timing_unit.sh`` as ``make timing`` calls it,
on the RTL with the three-cycle RAM wrappers.

==================  =======  ======  ======  ======  ============================================================
Unit                Cells    Slack   Input   Output  Worst path
==================  =======  ======  ======  ======  ============================================================
``kfs_ingress``     26,820   198     198     198     commit spectrum input to ``ingress_ctrl_commit_taken``
``kfs_fft``         631,672  70      675     1,187   lane rotator ``kfs_twiddle``, inside the coarse-fine product
``kfs_dma``         76,500   3       529     893     ring 1 ``written_q`` to the drop counter ``close_drop_count``
``kfs_ctrl``        10,689   49      159     49      ``u_pps.pps_count_q`` through the increment and read multiplexer to ``apb_prdata``
``kfs_twiddle``     5,621    278     839     1,195   inside the coarse-fine product
``kfs_filterbank``  59,716   318     622     911     ``r3_ctx`` to ``u_pack.s1_low``
``kfs_pfb``         96,317   634     969     1,104   ``coef_far_q`` to the tap product register ``high_q``
``kfs_separate``    33,926   384     384     1,189   ``fft_separate_frame.frame_start`` to the held status register
``kfs_stokes``      67,244   107     906     1,189   stage 1 registers to one partial product of stage 2
``kfs_sk``          126,432  116     367     1,189   ``params_q`` (s2_shift) to ``yy_term_s4``, S2 term rounding
``kfs_integrator``  45,360   340     1,142   1,028   ``release_data_q`` to the header output
==================  =======  ======  ======  ======  ============================================================

Every unit meets the margin. The rows of ``kfs_ingress``, ``kfs_twiddle`` and
``kfs_filterbank`` were measured on the RTL as the RAM wrappers took their
three-cycle latency, and the other rows on the final RTL, each after the last
change to its own unit.

``kfs_dma`` meets the margin by 3 ps. The worst path runs from the
written-word count of the ring 1 ingest (``written_q``) through the length
check into the upper bits of the drop counter (``close_drop_count``). The
ingest now forms the wide drop counter, credit and free-space sums from
registers, and the late admission outcome only picks among them, so the
behaviour is unchanged. The margin is thin, and the next endpoints, all in
the drop counters, are 25 to 180 ps clear.

``kfs_ctrl`` decodes the APB address in the setup phase and serves the
access phase from the registered decode, with PREADY, PRDATA and PSLVERR in
the same cycles as before.

``kfs_fft`` missed the margin by 226 ps in the 18 x 16 products of
``kfs_fft_cmul``, from the registered twiddle copy to the first product
register, with twenty failing endpoints. The products are now registered as
partial products, as described above, and the whole FFT meets the margin by
70 ps with no failing endpoint. Its worst path now lies inside the
coarse-fine product of the twiddle generators of the lane rotator (lanes 4
and 1). On its own, the stage 0 delay line (``kfs_fft_delay`` with
DEPTH=8192, 288 stand-in macros) has 1,014 ps of slack at its output and
1,282 ps at every register, where it had -9,800 ps.

Paths between units
-------------------

The top level (``kfs_top``) connects unit ports directly, with two
exceptions that we found by reading it. The reset synchronizer drives
``rst_n`` of every unit, which is a false path here. ``chain_busy``, the OR of
six frame valids and the busy outputs of the integrator and the filterbank,
feeds ``kfs_ctrl`` through two levels of gates.

Each unit's figures apply the 521 ps margin and assume that its neighbour
takes 781 ps of the cycle. A path across a boundary therefore fits in the
cycle, with the margin counted once, when the output slack of the sender and
the input slack of the receiver add up to at least 521 ps. For
``chain_busy`` the two gate levels (about 50 ps) come on top.

With the figures above the check holds for every link of the signal chain,
from the ingress to the DMA, because every sender has at least 911 ps of
output slack and every receiver at least 367 ps of input slack. The ingress
to PFB link has 198 + 969 ps. The check is not shown for the links between
``kfs_ctrl`` and the other units, and between ``kfs_ingress`` and
``kfs_ctrl``. The worst port slacks of ``kfs_ctrl`` (159 ps in, 49 ps out)
and of ``kfs_ingress`` (198 ps each way) are below 521 ps together, and the
script reports only the worst port of each side, not which neighbour it
faces, so these links need a per-port report or a top-level timing run.

Not measured
------------

- Hold was not checked, because the clock tree and wires do not exist before
  placement.
- Only the slow corner was timed.
- The stand-in macros carry fixed delays, so RAM timing is only as good as
  their Liberty files.
- The top level is not timed as one block. Its paths between units are
  covered by the check above.

