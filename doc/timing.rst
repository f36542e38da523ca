Unit timing at 384 MHz
======================

We time the front and back units of the chain one at a time, after synthesis
to the ASAP7 standard cells at the slow corner, against the single 384 MHz
clock (2,604 ps). Each figure below comes from ``syn/timing_unit.sh <unit>``,
which synthesizes the unit alone, builds fanout trees and runs static timing.
The numbers are pre-placement estimates. Placement, wires and clock skew are
covered by a fixed margin rather than measured.

Method
------

The script reads the unit's own lines of ``rtl/kfs.f`` with the package and the
RAM wrappers, and runs three steps.

- Yosys reads the SystemVerilog with ``read_slang``, flattens the unit and maps
  it with ``dfflibmap`` and ABC (delay target 2,604 ps) to the RVT cells of the
  slow-corner NLDM Liberty files (``AO``, ``INVBUF``, ``OA``, ``SEQ`` and
  ``SIMPLE``, SS). The cells the layout flow excludes are excluded here too.
- OpenROAD removes the buffers ABC inserted and rebuilds the fanout trees with
  ``repair_design`` at a maximum fanout of 16 and zero wire length. Without this step a RAM tile address or a
  wide select sits on one driver and reads as tens of nanoseconds, which says
  nothing about the logic. The resizer also buffers the carry nodes of long
  adders, so adders read somewhat slower than they will after placement.
- OpenSTA in the same run reports the worst paths with the constraints of
  ``syn/timing_unit.sdc``.

The RAM wrappers are built with ``KFS_ASAP7_MACROS``, so every array over
4,096 bits becomes the stand-in macros that the layout flow uses, with their
own Liberty timing (218 ps clock to output, 50 ps setup). This keeps the
synthesis small enough to run at full size, LOG2_POINTS=17, and every figure
below is at that size. ``KFS_TIMING_RAMS=flops`` with a smaller
``KFS_LOG2_POINTS`` keeps the arrays in flops instead, which is useful for a
quick look at the logic around a RAM but not for the figures, because the
read multiplexer of a flop array is not the path the macros have.
``KFS_TIMING_STA_ONLY=1`` repeats the timing step on the last netlist.

Constraints and margin
----------------------

=========================  ==========================================================
Item                       Setting
=========================  ==========================================================
Clock                      ``clk``, 2,604 ps
Setup uncertainty          521 ps (20% of the period)
Input delay, max and min   781 ps and 130 ps (30% and 5%), driven by ``BUFx2``
Output delay, max and min  781 ps and 130 ps, load 3.9 fF
``rst_n``                  false path
=========================  ==========================================================

Wire load is not modelled before placement, so we hold back a fifth of the
period as setup uncertainty. A path with zero slack in the tables has about
2,080 ps of cell delay plus the setup time of its endpoint, and every path
over about 2,100 ps fails. The reset net is left untimed here because its
buffer tree only exists after placement, and the layout flow times it. The
port budgets assume that a neighbouring unit spends at most 30% of the cycle
on either side of a unit port.

Results
-------

Slack is the worst setup slack with the margin applied, in picoseconds.
Before is the RTL as it was handed over and after is the RTL with the
changes below. The worst path is named by the register or port at each end.

==================  =======  ======  =====  ============================================================
Unit                Cells    Before  After  Worst path after the changes
==================  =======  ======  =====  ============================================================
``kfs_ingress``     25,903   -73     200    commit spectrum input to ``ingress_ctrl_commit_taken``
``kfs_pfb``         137,699  654     654    frame valid input to the coefficient RAM enable
``kfs_separate``    33,926   384     384    ``fft_separate_frame.frame_start`` to ``last_status_q``
``kfs_stokes``      67,244   -25     107    stage 1 registers to one 18 x 10 partial product (stage 2)
``kfs_sk``          233,109  -63     98     ``params_q`` (s2_shift) to ``xx_term_s4``, S2 term rounding
``kfs_integrator``  145,875  329     329    ``release_data_q`` to the header output
``kfs_filterbank``  111,850  332     332    ``r3_ctx`` to ``u_pack.s1_high``
==================  =======  ======  =====  ============================================================

Cells are counted after mapping, before the fanout trees are built, for the
RTL after the changes.

The ``kfs_separate`` row is for its single-port reorder buffer with the
three-cycle RAM wrappers. That unit needed no timing change.

Changes
-------

Three units failed the margin. Every change keeps the behaviour and latency
at the unit's ports, so the unit tests and documents stand unchanged.

- ``kfs_stokes``: stage 2 formed both 18 x 9 partial products of an output
  and summed them in the same cycle (2,099 ps). Stage 2 now registers the
  four partial products of each output, and stage 3 sums them. The low nine
  bits are summed on their own and their carry joins the upper sum, so the
  widest adder stays at 28 bits.
- ``kfs_sk_eval``: stage 1 multiplied S2 by the upper four bits of M (2,137 ps,
  including the fanout of M to all eight evaluators). M now enters as three
  3-bit parts, and the partial products are summed over stages 2 and 3. The
  product is not used before stage 6, so no stage was added.
- ``kfs_ingress_histogram``: the program length from ``live.histogram_cycles``
  was decremented on its way into a register, which put a 32-bit borrow chain
  behind the input port (2,122 ps). The length is now stored as it arrives,
  and the end test compares the next beat count with it.

Not measured
------------

- The FFT, twiddle generator, DMA, control and the top level were not timed
  with this script.
- Hold was not checked, because the clock tree and wires do not exist before
  placement.
- Only the slow corner was timed.
- The stand-in macros carry fixed delays, so RAM timing is only as good as
  their Liberty files.
- Paths between units are covered only by the 30% port budgets, not timed
  across the boundary.
