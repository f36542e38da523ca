Timing of the FFT and twiddle generator
=======================================

FFT
---

We time ``kfs_fft`` and ``kfs_twiddle`` alone after synthesis, against the
384 MHz clock (2,604 ps) at the ASAP7 slow corner. Each unit is read with
``read_slang``, synthesized flat by Yosys, mapped by ABC to the RVT SS
standard cells with a 2,604 ps delay target, and timed by OpenSTA. The run is
``syn/timing_fft.sh <unit> <size>``, with the constraints in
``syn/timing_fft.sdc``, and it leaves its netlist and reports in
``build/timing/<unit>/``.

Constraints
~~~~~~~~~~~

* The clock ``clk`` has a period of 2,604 ps.
* Every data input has an input delay of 781 ps (30% of the period) and is
  driven by a ``BUFx2``. Every output has an output delay of 781 ps and a load
  of 3.9 fF.
* ``rst_n`` is not timed, because the reset tree is only buffered in layout.
* Wire load and clock skew are not known before placement, so 504 ps of setup
  uncertainty is held back. A path therefore fails once its cell delay
  exceeds about 2,100 ps, which is a margin of 20% of the period, and the
  slacks below are measured against that limit.

Sizes
~~~~~

By default the RAM wrappers are flop arrays. The flat FFT at LOG2_POINTS=10
already has about 470,000 cells and takes about 20 minutes on a shared
machine, so the flop runs stop at LOG2_POINTS=10. At that size every delay line
is shorter than 128 words and stays in flops, so the RAM branch of
``kfs_fft_delay`` is not exercised. To cover it and the full size,
``KFS_TIMING_RAMS=macros`` maps the RAM wrappers to the ASAP7 stand-in macros
with their own Liberty timing, as the layout flow does. We time the FFT at
LOG2_POINTS=17 that way (about 35 minutes), and the delay line of lane stage 0
at that size (``kfs_fft_delay`` with DEPTH=8192) alone in about a minute. The
twiddle generator has no RAM and is timed at LOG2_POINTS=17.

Results
~~~~~~~

Slack is the worst setup slack in ps against the 2,100 ps limit, and TNS is
the total negative slack. Every row is one run of ``syn/timing_fft.sh``.
"Before" is the same script run on a copy of the RTL as it was handed over.

=============  ===================  ======  ==================  ===================
Unit           Size                 RAMs    Before              After
=============  ===================  ======  ==================  ===================
kfs_twiddle    LOG2_POINTS=17       none    +398                +398 (no change)
kfs_fft        LOG2_POINTS=10       flops   -93 (TNS -4,962)    +72 (TNS 0)
kfs_fft        LOG2_POINTS=17       macros  not run             -9,798, see below
kfs_fft_delay  DEPTH=8192           macros  -9,913              -9,800, see below
=============  ===================  ======  ==================  ===================

Convergent rounding
~~~~~~~~~~~~~~~~~~~

Rounding half to even changed the last cycle of ``kfs_fft_cmul`` and the carry
into each butterfly adder. We timed one multiplier alone
(``syn/timing_fft.sh kfs_fft_cmul``) on a copy of the RTL before the change and
on the RTL after it, and read the worst flop-to-flop slack of each cycle from
the same netlists. The whole-unit figure is set by the products from the data
input, which carries the 781 ps input delay that a multiplier inside the FFT
does not see, so it is left out.

================================  ==========  ==========
Cycle of ``kfs_fft_cmul``         Before      After
================================  ==========  ==========
products, from the twiddle copy   +228        +156
rounding and saturation           +1,130      +1,000
================================  ==========  ==========

The products are the same RTL in both runs, so their 72 ps difference is
ABC's mapping varying between runs. The rounding cycle keeps 1,000 ps of
slack, so the products were not split and the FFT latency is unchanged. The
FFT as a whole has not been timed again since the change.

The LOG2_POINTS=17 row is the final RTL. A full endpoint report was made only
on an earlier run with the multiplier fix and without the delay line fix. In
that run the worst slack outside the delay RAMs was +72 ps, again in the
rotator multipliers, the flop delay lines of the short stages had +442 ps, and
every failing endpoint belonged to the RAM interface of the delay lines of 128
words and more.

Fixes
~~~~~

At LOG2_POINTS=10 every failing path was in the rotators that follow the odd
lane stages. One
twiddle generator serves all eight lanes of a rotator, so each twiddle bit
drove 16 multipliers (about 300 gate inputs). ABC buffered that net as a
chain, which spent about 1 ns before the multiply started. Each complex
multiplier now registers its own copy of the twiddle, and the rotators form
their twiddle index one cycle earlier (eight cycles ahead of the data instead
of seven), so the data path and the latency of the FFT are unchanged. The copy
carries a ``keep`` attribute, because Yosys otherwise merges the eight equal
registers back into one. The cross-lane rotations by W_8^1 and W_8^3 use
constant twiddles and take no copy.

In the RAM delay lines one register (``odd_q``) selected the output half for
all 288 bits, enabled the hold register for 288 more and drove the write
enable of every macro. The output select is now held in eight copies of 36
bits each, again kept apart from ``odd_q``, and the hold register loads on
every cycle, because only the word taken on an even cycle is ever written.
The path from the select to the stage's butterfly went from -4,636 ps to
+980 ps on the delay line alone (measured to its output port).

Both fixes keep the arithmetic and the latency at the ports exactly as
``doc/fft.rst`` specifies, and the unit tests pass unchanged.

Notes
~~~~~

The remaining worst paths at every size are the 18 x 16 products in
``kfs_fft_cmul``. ABC maps them as an array with a ripple-carry final adder of
about 1.7 ns, which leaves 70 to 100 ps against the 2,100 ps limit. If layout
shows a deficit there, the products can be split over two cycles, at the cost
of one cycle per rotator and a new FFT latency.

The failures that are left sit at the stand-in macros. The wrapper tiles the
stage 0 delay RAM at LOG2_POINTS=17 (4,095 words of 576 bits) as 288 macros of
128 x 64, so the address, the write enable and the row select each drive 288
macro pins or a 32-to-1 row multiplexer over 576 bits. ABC does not buffer
nets that end on macro pins, so those nets show several nanoseconds of
delay. These paths must be judged after layout buffering, and the row select
fanout can be cut in the RAM wrapper itself, which is shared code.

Not measured
~~~~~~~~~~~~

* Hold timing, which needs the clock tree from layout.
* The fast corner.
* Wires and placement. The 504 ps margin stands in for them until the layout
  flow times the placed design.
* The other units of the chain, which are timed on their own in the timing
  note for the rest of the design.
