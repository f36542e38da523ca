Reorder and separation (kfs_separate)
=====================================

The separation unit takes the packed complex spectrum Z = X + jY from the FFT
in bit-reversed order and delivers the two real-input spectra X and Y in
natural channel order, four channels of each polarization per cycle. One frame
is held in an in-place buffer of N complex words while the next is written,
so a spectrum leaves the unit one frame after it arrived. The unit has no
parameter from the committed configuration and no host state.

Ports
-----

=========================  =========  ==================================================
Port                       Direction  Meaning
=========================  =========  ==================================================
``fft_separate_frame``     in         frame beat from the FFT (``kfs_frame_t``)
``fft_separate_data``      in         eight complex bins, 18-bit re and im
``separate_stokes_frame``  out        frame beat to the Stokes unit
``separate_stokes_x``      out        X of four channels, channel 4c+i in element i
``separate_stokes_y``      out        Y of the same four channels
``separate_busy``          out        a frame is read out, from the cycle after its last
                                      input beat to its last read
=========================  =========  ==================================================

Input and output order
----------------------

A frame has N/8 beats. At frame cycle t (0 <= t < N/8), input lane l carries
bin rev(8t+l) of Z, where rev reverses the LOG2_POINTS bits of its argument.
At output frame cycle c, element i of both output vectors carries channel
k = 4c+i, so channels 0 to N/2-1 leave in ascending order over N/8 cycles.
Bin N/2 of Z has no channel and is dropped.

Arithmetic
----------

The output for channel k uses Z[k] and its partner P = Z[N-k], where bin 0 is
its own partner (P = Z[0] for k = 0). With a and b for the real and imaginary
parts, the unit forms four sums of two 18-bit values:

===========  ==================
Output       Sum s
===========  ==================
``x.re``     a(Z[k]) + a(P)
``x.im``     b(Z[k]) - b(P)
``y.re``     b(Z[k]) + b(P)
``y.im``     a(P) - a(Z[k])
===========  ==================

These are X[k] = (Z[k] + Z*[N-k]) / 2 and Y[k] = (Z[k] - Z*[N-k]) / 2j before
the halving. Each sum is halved with round half to even and clipped:

.. math::

   r = \mathrm{clip}\left(\mathrm{rne}(s / 2),\ -131071,\ 131071\right)

where rne rounds an exact half to the even neighbour (s = 3 gives 2, s = 5
gives 2, s = -3 gives -2, s = -1 gives 0). The clip only acts when an input
component is -131072, which the FFT never sends. For channel 0 the rule gives
X[0] = (a(Z[0]), 0) and Y[0] = (b(Z[0]), 0).

Timing
------

Input frame F leaves as output frame F. The output frame_start beat of frame F
comes exactly N/8 + 6 cycles after its input frame_start beat, and the output
beats follow on consecutive cycles. While frames arrive back to back, the
output runs back to back as well, one frame behind.

* The tag of frame F is carried on its output frame_start beat unchanged.
* The status of frame F is carried on its output frame_end beat unchanged.
  The unit learns nothing of its own, because the adds cannot overflow.
* The output valid is high on exactly the N/8 beats of every output frame.

When the input valid falls after a frame_end, the unit keeps running until the
last frame it took in has been emitted, then drops its output valid. The first
frame of a run fills the buffer and produces no output until the next frame
starts or the run stops.

A reset drops every frame held in the unit and clears the output valid at
once. After it the unit waits for the frame_start of a new run.

A new run must not begin while the last frame of the previous run is still
being emitted. The PFB warm-up of three frames makes this hold in the chain,
and the unit's checker asserts it.

Buffer organization
-------------------

We keep one buffer of N words of 36 bits, split into a low half (bins 0 to
N/2-1, written from even lanes) and a high half (bins N/2 to N-1, written
from odd lanes). Each half is read four words per cycle while the next frame
is written four words per cycle into the slots just read. The low half is read
in ascending bin order. The high half is read in descending order, so read
position p holds bin N-1-p, and channel k pairs with position k-1. The word at
position 4c+3 is therefore held for one cycle to serve channel 4c+4, and the
last position (bin N/2) is discarded.

With K = LOG2_POINTS-1 address bits per half, the write order within a half is
the bit reversal of the low-half read order. A half therefore alternates
between two address mappings from frame to frame. The low half uses identity
and K-bit reversal, and the high half uses identity and complemented K-bit
reversal. The logical address of a low-half word is its bin, and that of a
high-half word is its bin minus N/2.

Each half has 32 single-port banks of N/64 words. A physical address a lies
in the bank whose bits are given below, at bank word a[K-3:3].

========  ===============
Bank bit  Address bits
========  ===============
0         a[0] XOR a[K-3]
1         a[1]
2         a[K-2]
3         a[K-1]
4         a[2]
========  ===============

The four reads of read positions 4c to 4c+3 are issued one cycle after input
beat c arrives, and the new frame's words for the same slots are written one
cycle later. In both mappings and across every frame boundary, the four reads
and four writes that meet in one cycle fall on eight different banks of their
half. No bank is asked for two accesses in a cycle, so the buffer needs no
stall and no write queue. The bank function follows from three constraints:

* Bits a[1:0] tell the lanes of one beat apart in the identity mapping, and
  a[K-1:K-2] in the reversed ones, so both pairs get bank bits of their own.
* Consecutive beats differ in the lowest position bits, which are a[2] in the
  identity mapping and a[K-3] in the reversed ones. Bank bit 4 and the a[K-3]
  term put the reads of one beat and the writes of the beat before on
  different banks.
* At a frame boundary the reads use one mapping and the writes the other. In
  the high half they share the forwarded slot, so the two pairs of lane bits
  must drive four independent bank bits. In the low half they share no slot,
  and bank bit 4 tells them apart.

Fewer banks do not work. With 8 banks per half every bank is busy in every
cycle, so any clash would cost a stall, and no bank bit can change between
consecutive beats in both mappings, because it would have to be a[2] in one and
a[K-3] in the other. With 16 banks, no XOR bank function keeps the reads and
writes apart at the frame boundaries of both halves. At full size one bank is
one macro, so the 32 banks cost no more macros than 8 banks of four macros
each.

A slot is written one cycle after it is read, with one exception. Bin N-1 is
the last word written in a frame (lane 7 of its last beat) and the first word
read from the high half, and both accesses meet on one slot in one cycle. We
skip that read and forward the word from a register, which holds it for
RAM_READ_LATENCY + 1 cycles, until the read of the other three lanes returns.

The checker asserts, on every cycle:

* the enabled reads of a half and the writes of a half each use distinct banks,
* no bank reads and writes in the same cycle,
* only the first high-half read of a frame is skipped, and its slot is the one
  written in that cycle,
* the forward register is never reloaded before it is used, and it holds its
  word for at most RAM_READ_LATENCY + 1 cycles.

Submodules
----------

``kfs_separate`` only connects four submodules, so that the layout can take
the unit piece by piece. The cut follows the pipeline registers that the unit
already had, and the timing above is unchanged.

=======================  =========  ================================================
Module                   Instances  Contents
=======================  =========  ================================================
``kfs_separate_frame``   1          frame phase, read run, mapping parities, tag
                                    and status, stage 1 and 2 control, the reads
                                    in flight and the output frame beat
``kfs_separate_half``    2          data registers of four lanes, slot mapping, 32
                                    banks with their read and write steering, and
                                    the registers of the returned words
``kfs_separate_pair``    1          hold register, partner choice, separation and
                                    the X and Y output registers
=======================  =========  ================================================

The halves are ``u_low`` (``HALF`` = 0, even FFT lanes) and ``u_high``
(``HALF`` = 1, odd lanes). Only the high half complements its identity
mapping, skips the first read of a frame and holds the forward register. The
low half leaves the inputs for these unused. The checker reads the bank
accesses and the frame control inside the submodules through these instance
names.

When the unit was cut into these submodules, Yosys ``eqy`` compared the new
RTL against the single module it replaced, at ``LOG2_POINTS`` 10, 13 and 17,
with the RAM wrapper kept as a black box on both sides (its source was the
same file). All 499 partitions were proved equivalent by induction of depth 5
or less, and two deliberately changed copies of the new RTL were reported as
different. The check compares two versions of the source, so it was a one-time
run at the cut and its scripts are not part of the tree. The unit test, the
top-level suite and the mutant rows of the unit ran on the new RTL as they do
in every CI run.

Memory
------

===================  ============  ==============
Array                Words x bits  Type
===================  ============  ==============
low half, 32 banks   N/64 x 36     kfs_ram_sp
high half, 32 banks  N/64 x 36     kfs_ram_sp
===================  ============  ==============

At LOG2_POINTS = 17 each bank is one fakeram7_2048x39 macro, 64 in all. Up to
LOG2_POINTS = 12 a bank holds at most 4,096 bits and stays in flops. The banks
choose the stand-in shape with the fewest macros (``FEWEST_MACROS`` of
``kfs_ram_sp``), where other RAMs choose the least capacity. At 17 both rules
give fakeram7_2048x39. At 13, the size of the layout, a bank is one
fakeram7_128x64 rather than four fakeram7_64x21, because detailed routing of
a half with 128 of the small macros grew past the 23 GB of the layout
machine (see the note on layout).
