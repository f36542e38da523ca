Spectral kurtosis and block schedule
====================================

The SK unit (``kfs_sk``) sits between Stokes and the two back-end consumers.
Every spectrum it adds each channel's Stokes values into block sub-sums held in
a per-channel RAM word, and at the end of every SK block of M spectra it runs
the kurtosis test and releases the block to the integrator. Every spectrum it
also passes Stokes I and the latest kurtosis mask to the filterbank. One
schedule module (``kfs_sk_schedule``) owns the 16 channel-block phase
counters and decides, for every channel block and spectrum, what the RAM
update, the release and the integrator must do.

We use N = 2^LOG2_POINTS, F = N/8 cycles per frame, N/2 channels, and 16
channel blocks of N/32 channels. Beat b of a frame (b = 0 to F-1) carries
channels 4b to 4b+3, channel 4b+i in element i of ``stokes_sk_data``. Channel
block c is beats c.N/128 to (c+1).N/128 - 1, and we call these beats the pass
of block c.

Structure
---------

``kfs_sk`` has no logic of its own. It connects these submodules:

=====================  =========  ==========================================================
Module                 Instances  Contents
=====================  =========  ==========================================================
``kfs_sk_control``     1          input frame delay and beat count, SK and mask RAMs with
                                  their addressing, schedule pipeline, mask update, release
                                  pass queue and the output registers
``kfs_sk_schedule``    1          channel-block phase counters, restart and stop
``kfs_sk_channel``     4          one channel of the beat: S2 terms, Stokes I, old word
                                  pipeline and sub-sum update
``kfs_sk_eval``        8          kurtosis test of one channel and polarization
=====================  =========  ==========================================================

Every signal between them leaves a register, so each submodule can be laid
out on its own. For this reason the stage 1 beat number that the schedule
reads is a register in ``kfs_sk_control`` rather than an increment of the
previous beat.

Ports
-----

=========================  =====  ==========================  =========================================
Port                       Dir    Type                        Use
=========================  =====  ==========================  =========================================
``clk``                    in     logic
``rst_n``                  in     logic                       asynchronous, active low
``cfg``                    in     ``kfs_cfg_t``               ``sk_m``, ``sk_s2_shift``, ``sk_t_lo``,
                                                              ``sk_t_hi``, ``integ_length``
``stokes_sk_frame``        in     ``kfs_frame_t``             frame stream from Stokes
``stokes_sk_data``         in     ``kfs_stokes_channels_t``   four channels per beat
``sk_integrator_release``  out    ``kfs_release_t``           release stream to the integrator
``sk_filterbank_frame``    out    ``kfs_frame_t``             input frame stream, delayed
``sk_filterbank_power``    out    ``kfs_power_channels_t``    Stokes I and mask per channel
``sk_ctrl_flagged_event``  out    logic [4:0]                 channels flagged in this release beat
=========================  =====  ==========================  =========================================

Both outputs follow the input by a fixed latency of 14 cycles. The filterbank
frame is the input frame unchanged (tag, status and flags), and
``sk_filterbank_power`` belongs to the beat it travels with.

Parameters and restart
----------------------

The unit loads M, s2_shift, T_lo, T_hi and L from ``cfg`` on a restart. A
restart is a ``frame_start`` beat that is either the first beat of a run (the
input ``valid`` was low on the previous cycle or the unit was reset) or carries
a ``tag.config_count`` different from the one last loaded. The spectrum of that
frame is the restart spectrum A. A commit armed at a PFB warm-up spectrum is
therefore taken at the first frame that reaches the unit with the new count.

The unit expects M between 16 and 256, L a multiple of 16 and of M with
64 <= L <= 65,536, and s2_shift between 0 and 31. Other values give undefined
schedules.

Block schedule
--------------

Record r has base B_r = A + r.L. Channel
block c integrates spectra B_r + c.L/16 to B_r + c.L/16 + L - 1 in its
integration r. Before A + c.L/16 block c is in its lead-in: its spectra are
skipped, they enter no sum and belong to no record. SK blocks of M spectra
tile each integration from its first spectrum, so SK block k of integration r
of block c holds spectra B_r + c.L/16 + k.M to B_r + c.L/16 + k.M + M - 1.

The schedule keeps per channel block an active flag, the position in the SK
block (0 to M-1) and the position in the integration (0 to L-1). The lead-in
is counted by one shared counter that enables block c+1 every L/16 spectra, so
no multiply of c by L/16 is needed. Each block's state is read and advanced
at the first beat of its pass. The schedule counts frames, so within a run
the spectrum number must rise by one per frame, which the checker asserts.

A spectrum is tainted when its status has ``zero_filled`` or
``diode_transition`` set. An SK block that contains a tainted spectrum is
blanked.

Because status arrives on the ``frame_end`` beat, the last spectrum of an SK
block is known to be tainted only after its passes are over. We therefore
release an SK block during the pass of the next spectrum, s_end + 1, where
s_end is the block's last spectrum. That pass evaluates the completed block,
releases it and overwrites the sums with the first spectrum of the next SK
block. Blocks that are still open when a restart or a stop happens are never
released, so a record never holds spectra from two parameter sets.

SK RAM word
-----------

The per-channel word is 153 bits. The sums part (152 bits) sits in one
single-port RAM of N/16 words of eight channels (1,216 bits), and the mask
bits sit in a second single-port RAM of N/16 words of 8 bits, so a mask write
never rewrites the sums. Both are read on even beats (word b/2) and written
on odd cycles, so one port serves four channels per cycle.

==============  ====  ===========  ===============================================
Field           Bits  Type         Update
==============  ====  ===========  ===============================================
``xx_sum``      24    unsigned     sum of XX over the SK block so far
``yy_sum``      24    unsigned     sum of YY
``xy_re_sum``   24    signed       sum of Re XY
``xy_im_sum``   24    signed       sum of Im XY
``s2_x``        28    unsigned     sum of round(XX^2 / 2^s2_shift), saturating
``s2_y``        28    unsigned     sum of round(YY^2 / 2^s2_shift), saturating
``mask``        1     bit          flag of the latest evaluation
==============  ====  ===========  ===============================================

XX and YY are 16-bit unsigned and Re XY and Im XY 16-bit signed, so for
M <= 256 the four sub-sums are exact and can neither wrap nor saturate
(255 x 65,535 + 65,535 < 2^24, and -32,768 x 256 = -2^23).

The S2 term is round(P^2 / 2^s) = (P^2 + 2^(s-1)) >> s for s >= 1 and P^2 for
s = 0, with P the 16-bit XX or YY. The S2 sum saturates at 2^28 - 1. The
smallest s2_shift that can never saturate is

    s_min(M) = ceil(log2 M) + 4

(8 for M = 16, 12 for M = 256), because M.round(65,535^2 / 2^s_min) stays
below 2^28. A larger shift is legal and costs resolution on weak channels.

For a channel of an active block at spectrum s, with sk_pos its position in
the SK block:

* sk_pos = 0: the sums are loaded with this spectrum's values and each S2 with
  its term, limited to 2^28 - 1, ignoring the RAM contents, so stale or random
  RAM never reaches a result.
* otherwise: each sum adds this spectrum's value, and each S2 adds its term and
  saturates.

Spectra in the lead-in leave the sums unchanged. The mask bit is rewritten on
every release pass with the new flag and kept otherwise.

Kurtosis test
-------------

A release pass evaluates the completed block, for X with S1 = ``xx_sum`` and
S2 = ``s2_x``, and likewise for Y with ``yy_sum`` and ``s2_y``. Let s be
s2_shift. When S1 = 0 the polarization is not flagged. Otherwise:

* b is the bit length of S1 (1 to 24) and e = b - 16 (-15 to 8).
* m = S1 / 2^e, exact because for e > 0 it is a right shift that keeps the 16
  leading bits (truncation) and for e <= 0 a left shift. So 2^15 <= m < 2^16.
* q = floor(m^2 / 2^16), so 2^14 <= q < 2^16 and S1^2 is taken as
  q.2^(16 + 2e).
* V = M.S2 (37 bits).

The polarization is flagged high when T_hi is not 65,535 and
V.2^(s + 12) > T_hi.q.2^(16 + 2e), and flagged low when
V.2^(s + 12) < T_lo.q.2^(16 + 2e). Both sides are exact integers (multiply
both by 2^32 when e is negative), so a model can compare them with arbitrary
precision. The hardware compares V.2^d with T.q for d = s - 4 - 2e, shifting
whichever side needs it, and clamps both sides at 2^38, which leaves every
outcome unchanged.

T_lo and T_hi are therefore the limits of R = M.S2/S1^2 in unsigned Q4.12 (R
times 4,096). A channel is flagged when X or Y is flagged high or low, or when
``s2_x`` or ``s2_y`` equals 2^28 - 1 (S2 saturated). Open thresholds, T_lo = 0
and T_hi = 65,535, disable the test, because V is never negative and the
upper test is off. Saturated S2 still flags with open thresholds.

Thresholds from a false-alarm rate
----------------------------------

The host sets the thresholds from the wanted fraction p of channel SK blocks
flagged on Gaussian noise, with X and Y independent. Each polarization gets
p_pol = 1 - sqrt(1 - p), split equally over the two tails. The standard
estimator

    SK = (M + 1)/(M - 1) . (M.S2/S1^2 - 1)

has mean 1 and a variance near 4/M on noise, but its distribution is too
skewed at small M for a normal or three-moment fit (both miss the rate by more
than 25% at M = 16 to 256). We take its quantiles numerically instead:

1. Draw 2^20 blocks of M samples from ``numpy.random.default_rng(20260)``
   with ``standard_exponential``, one block per row (an array of shape
   (2^20, M), which may be drawn in row chunks in order).
2. Compute SK for every block with S1 and S2 the row sums of P and P^2.
3. SK_lo = ``numpy.quantile(SK, p_pol/2)`` and
   SK_hi = ``numpy.quantile(SK, 1 - p_pol/2)``.
4. R_x = 1 + SK_x.(M - 1)/(M + 1), then T_lo = max(0, round(4096.R_lo)) and
   T_hi = min(65,534, round(4096.R_hi)).

The 16-bit Stokes rounding and the truncation of S1 to 16 bits move the rate
by much less than the 25% tolerance at channel powers above 100 LSB.

Release pass
------------

Every SK block end produces a release pass for its channel block, one spectrum
later as described above, whatever the result. The pass has N/128 beats in
channel order, four channels per beat, at the same pace as the input pass.
For each channel:

* blanked block: the four sums are zero, ``flagged`` and ``s2_saturated`` are
  0, and the pass carries ``blanked`` = 1;
* flagged channel: the four sums are zero and ``flagged`` = 1
  (``s2_saturated`` tells whether S2 saturation caused or joined the flag);
* otherwise: the four 24-bit sub-sums, ``flagged`` = 0.

``sk_ctrl_flagged_event`` is the number of channels with ``flagged`` = 1 in the
current release beat (0 to 4), and is 0 on other cycles.

The release pass of an SK block belongs to spectrum s_end + 1. When that
spectrum is the restart spectrum A, or lies past the last spectrum of the run,
the block is not released, although all its spectra were summed. Its
integration is lost with the other open ones of the old run, and the
integrator counts nothing for it. Because a record is dumped only by the
first release of the next integration, with L = M a complete record can be
lost before its dump. The integrator counts that loss as a dropped ring 0
record (Long integrator note, Dump and record).

Release stream
--------------

``kfs_release_t`` (in ``kfs_pkg``) carries one beat per cycle.

==================  =====  ====================================================
Field               Bits   Meaning
==================  =====  ====================================================
``valid``           1      a release beat of four channels
``pass_start``      1      first beat of a pass
``pass_end``        1      last beat of a pass
``block``           4      channel block c of the pass
``integ_first``     1      the released SK block is the first of its integration
``fresh``           1      that integration is the first after a restart
``blanked``         1      the released SK block is blanked
``restart``         1      pulse, the schedule restarted (no beat on that cycle)
``stop``            1      pulse, the input stream stopped (no beat on that cycle)
``sk_m``            9      M of the pass
``integ_length``    17     L of the pass
``first_tag``       129    tag of the SK block's first spectrum (block 0 only)
``stats``           46     per-block counts, below
``channel[i]``      4x98   per channel: ``flagged``, ``s2_saturated``, sums
==================  =====  ====================================================

Pass fields are constant over a pass. Only block 0 keeps the tag of its SK
block's first spectrum, because only the record base needs it, so
``first_tag`` on the passes of other blocks repeats block 0's latest one and
is ignored. ``stats`` counts over the M spectra of the released SK block,
blanked or not:

======================  ====  ===================================================
Field                   Bits  Meaning
======================  ====  ===================================================
``diode_on_spectra``    9     spectra with ``tag.diode_on``
``overflow_spectra``    9     spectra with ``status.fft_overflow``
``saturation_count``    24    sum of ``status.saturation_count``
``zero_filled``         1     OR of ``status.zero_filled``
``diode_transition``    1     OR of ``status.diode_transition``
``fft_overflow``        1     OR of ``status.fft_overflow``
``saturation``          1     any spectrum with a nonzero saturation count
======================  ====  ===================================================

The ``restart`` pulse marks the position of spectrum A's first beat in the
release stream and the ``stop`` pulse the cycle after the last input beat of a
run, both delayed like the beats, so every pass before them has been emitted.

Mask to the filterbank
----------------------

``sk_filterbank_power.stokes_i[i]`` is XX + YY of the channel as a 17-bit
unsigned value. ``masked[i]`` is the channel's mask bit after any evaluation in
this spectrum's pass, ANDed with the mask-valid flop of its channel block. On a
release pass it is therefore the flag just computed, and on other passes the
flag of the latest SK block released.

There is one mask-valid flop per channel block. It is cleared at every restart
spectrum A and set at the first release pass of that block after it. While it
is clear, every channel of the block goes to the filterbank unmasked, so mask
bits left in the RAM by an earlier run or by power-up are never used. Note
that a blanked block still rewrites the mask with its flag, because zero-filled
data are best kept out of the filterbank too.

Stop and RAM hazards
--------------------

When the input ``valid`` falls, open SK blocks are abandoned and the unit
emits the ``stop`` pulse. A new run restarts the schedule. The RAM writes of
the last words of a run land a few cycles after its last beat. If the next run
starts so soon that such a write meets a read of the new run, the read is
served and the write dropped. The dropped word belonged to blocks that the
restart discards, and the new run overwrites every sum at its SK block start.

Checker
-------

``kfs_sk_checker`` is bound to ``kfs_sk_control`` in the testbench and
asserts that every spectrum reaches each channel block exactly once and in
order within a run (per block, spectrum numbers of consecutive passes differ
by 1), that passes come in block order with N/128 beats each, that release
passes are whole, in block order and never overlap, that the write slots of
the sum RAM and the mask RAM never meet a read within a run, and that the
pass queue never overflows. The release checks watch the control at the last
stage before the output register, and the RAM checks compare the stage and
beat parity of each write slot with the reads.

Tests
-----

The SK and integrator are tested together by ``dv/unit/sk_integrator/run.sh``
at LOG2_POINTS 10, feeding random Stokes frames directly. The cases and what
they check are listed in the Long integrator note.
