Long integrator
===============

The integrator (``kfs_integrator``) adds the SK release passes of each channel
into four 32-bit Stokes sums and a flag count, and sends every finished
integration to ring 0 of the DMA. The block schedule of the SK unit (see the
SK unit's specification) decides when each channel block starts a new
integration. The integrator follows the release stream and keeps only the
record state and the header counts.

The RAM is single-buffered. When the first SK block of a new integration is
released, the old word of each channel is read out to the DMA and the new
block is written in its place, in the same read-modify-write. Because the
integration boundary rolls across the 16 channel blocks, a record leaves as 16
dumps spread over 15L/16 spectra.

Ports
-----

=========================  =====  ======================  ================================================
Port                       Dir    Type                    Use
=========================  =====  ======================  ================================================
``clk``                    in     logic
``rst_n``                  in     logic                   asynchronous, active low
``sk_integrator_release``  in     ``kfs_release_t``       release stream from the SK unit
``integrator_dma_ctrl``    out    ``kfs_record_ctrl_t``   ring 0 record control
``integrator_dma_data``    out    ``kfs_dump_data_t``     four channels per beat
``integrator_dma_header``  out    ``kfs_header_t``        held from the last data beat of the record
``integrator_busy``        out    logic                   a record is open or release beats are in flight
=========================  =====  ======================  ================================================

RAM word
--------

Each channel has a 144-bit word with the layout of ``kfs_dump_channel_t``:
XX, YY, Re XY and Im XY sums (32 bits, XX and YY unsigned, XY signed) and a
16-bit flag count. The words sit in one single-port RAM of N/16 words of eight
channels (1,152 bits). Word w holds channels 8w to 8w+7. It is read on the
even beat of a pass and written back on an odd cycle, so the port serves four
channels per cycle.

The sums never overflow. An integration adds at most L <= 65,536 spectra of
16-bit values, and 65,535 x 65,536 < 2^32 for XX and YY, while
-32,768 x 65,536 = -2^31 for XY. The arithmetic is exact, without wrap or
saturation. The flag count is at most L/M = 4,096.

Update in a release pass
------------------------

For each channel of a release beat, with the released sums sign-extended (XY)
or zero-extended (XX, YY) to 32 bits:

* ``integ_first`` = 1: the word is loaded with the released sums, and the flag
  count with ``flagged``. When ``fresh`` = 0 the old word is also dumped.
* ``integ_first`` = 0: each sum adds the released value and the flag count adds
  ``flagged``.

Flagged and blanked channels release zeros, so they add nothing to the sums.
Blanked blocks are not counted as flags (their ``flagged`` bit is 0); they are
counted per channel block in the header instead. After a restart the first
integration of every channel block is written without a dump, so RAM contents
from an earlier run or from power-up never leave the chip.

Every channel therefore integrates exactly

    L - M.(flag_count + blanked_blocks[c])

spectra, where c is its channel block and ``blanked_blocks[c]`` is the
header's ``block_word[c].blanked_blocks``.

Dump and record
---------------

A dump is the old words of one channel block, N/32 channels sent channel 0 of
the block upward, four channels per beat (element 0 of
``integrator_dma_data`` is the lowest channel), on N/128 consecutive cycles.
Each dump beat leaves four cycles after its release beat. At full size a dump is
4,096 channels in 1,024 cycles.

A record is the 16 dumps of one integration r, block 0 first and block 15
last. Its first spectrum is the base B_r, the first spectrum of block 0's
integration r. ``record_start`` is set on the first beat of block 0's dump
and ``record_end`` on the last beat of block 15's dump. The length, given on
``record_start``, is 128 + 18.N/2 bytes (1,179,776 at full size). Between the
dumps of one record the control bus is idle, and dumps of two records never
interleave, because block 15's dump of record r precedes block 0's dump of
record r+1 by at least L/16 spectra.

A restart or a stop ends an open record with a one-cycle ``abort`` (with
``valid`` low), so the DMA drops it whole. The integrator takes this from
the ``restart`` and ``stop`` pulses of the release stream, which come after
every pass of the old run. No record of the new run starts before its own
block 0 dumps a complete integration, so a record never mixes parameter sets
and never holds stale words.

An integration whose block 0 dump has not begun and whose last SK block has
not been released by the restart spectrum A, or by the end of the run, is
incomplete and is discarded without a count. Block 0 begins the dump of record
r with the release pass in spectrum B_r + L + M, and block 15 releases the
last SK block of integration r in the pass of spectrum B_r + 31L/16. For L > M
the dump therefore starts before the record is complete, and a restart or a
stop during the dump aborts it and counts it.

For L = M the record is complete L/16 spectra before its dump begins. The
integrator sets a pending mark at the end of block 15's release pass in
spectrum B_r + 31L/16. Block 0's dump pass that opens the record clears it,
and so does every ``restart`` and ``stop`` pulse, and reset. A pulse that
finds the mark set sends one beat with ``valid``, ``record_start`` and
``abort`` high and the record's length, in place of the record. Pulses pass
through the same control pipeline as release beats, so this beat, like the
abort of an open record, leaves four cycles after the pulse reaches the
integrator port, and at least one cycle after the ``record_end`` of the
previous record. It leaves the header unchanged. The DMA refuses a record
whose first beat carries ``abort`` and counts it once, so the loss appears in
STAT_DROPPED0 and in the ``drop_count`` of the next ring 0 record that
completes after it (Output DMA note, Header), as an aborted record does. This
covers a restart with A from B_r + 31L/16 + 1 to B_r + 2L, and a stop whose
last spectrum is from B_r + 31L/16 to B_r + 2L - 1. For the record with base
67 at L = M = 64, run started at spectrum 3, these are A = 192 to 195. The
mark is never set while a record is open at the release stream, because with L
= M block 15's pass that completes integration r is the last dump pass of
record r - 1.

Header
------

The header is built during the record's 16 dumps. Each dump pass updates it
two cycles before the pass's first dump beat leaves, so it is final two cycles
before block 15's first dump beat and stays unchanged until two cycles before
the first beat of the next dumped record, which reloads it. The beat of a lost
record does not reload it. The DMA samples it on the ``record_end`` beat only,
which always lies inside this interval. Fields the DMA fills (``record_type``,
``version``, ``magic``, ``length``, ``drop_count``) are sent as zero, as are
``format``, ``masked_channels`` and ``reserved_15``.

======================================  ===========================================================
Field                                   Value
======================================  ===========================================================
``first_spectrum_hi``, ``_lo``          B_r, from the tag of spectrum B_r
``pps_count``, ``sample_offset``        of spectrum B_r
``config_count``                        of spectrum B_r
``spectra``                             L
``flags.diode_on``                      ``tag.diode_on`` of spectrum B_r
``flags.zero_filled``                   OR of ``status.zero_filled`` over spectra B_r to B_r+L-1
``flags.diode_transition``              OR of ``status.diode_transition`` over the same spectra
``flags.fft_overflow``                  OR of ``status.fft_overflow`` over the same spectra
``flags.saturation``                    any nonzero ``status.saturation_count`` over the same spectra
``flags.restart``                       1 for record 0 after a restart, else 0
``overflow_spectra``                    spectra B_r to B_r+L-1 with ``status.fft_overflow``
``saturation_count``                    sum of ``status.saturation_count`` over B_r to B_r+L-1
``flagged_blocks``                      sum of the flag counts of all N/2 channels
``blanked_blocks``                      sum of ``block_word[c].blanked_blocks`` over c
``block_word[c].blanked_blocks``        blanked SK blocks in integration r of block c
``block_word[c].diode_on_spectra``      diode-on spectra in the unblanked SK blocks of that integration
``reserved_14``                         channel SK blocks with S2 saturation (unblanked), all channels
======================================  ===========================================================

The per-spectrum counts and flags cover spectra B_r to B_r+L-1, which is
block 0's own integration. The remaining blocks' spectra show up only through
their blanked-block counts.

Calibration with the noise diode
--------------------------------

A record can be split into diode-on and diode-off data with
``block_word[c].diode_on_spectra`` and ``block_word[c].blanked_blocks``. A
channel of block c with flag count f integrated
L - M.(``blanked_blocks[c]`` + f) spectra. When f = 0, ``diode_on_spectra`` of
them had the diode on. When f > 0 the record does not say how many of the
flagged spectra had the diode on, so the channel's diode-on count is at least
``diode_on_spectra`` - M.f and at most ``diode_on_spectra``. It is exact when
every unblanked SK block of the integration saw the same diode state.

For calibration, each diode state should start at a record base and last at
least 2L spectra. Record r spans B_r to B_r + 31L/16 - 1 over its 16 blocks,
so this guarantees records that see one diode state only, apart from the
transition spectra, which blank their SK blocks.

Busy
----

``integrator_busy`` is high while a record is open or a release beat or pulse
is still inside the integrator's pipeline. It falls after the abort of a
stopped run.

Checker
-------

``kfs_integrator_checker`` asserts that every integration of a channel block
gets exactly L/M release passes before its dump (count invariant), that dumps
of one record come in block order 0 to 15 without interleaving (record beat n
carries pass beat n mod N/128 of block floor(128n/N)), that record beats stay
inside record_start and record_end, that abort only ends an open record or
marks a lost record, and that no dump leaves for a fresh integration (every
dump beat comes from an integration whose first release pass the checker saw
in the same run).

The lost record is checked without the integrator's pending mark. In each run
the checker counts the integrations that block 0 has begun and those that
block 15 has completed with L/M passes. When a ``restart`` or ``stop`` pulse
in the input register finds a completed integration for which block 0 has
not begun the next one, the output beat three cycles later must carry
``valid``, ``record_start``, ``abort`` and the record length, without
``record_end``. A beat with ``valid`` and ``abort`` is allowed in that cycle
only.

Tests
-----

``dv/unit/sk_integrator/run.sh`` builds the SK unit and the integrator
together in ``build/sk_integrator`` at LOG2_POINTS 10 (frames of 128 cycles)
and feeds random Stokes frames straight into the SK input. A Python model
written from this specification and the SK unit's one (``sk_model.py``,
numpy) makes the stimulus and the expected output, and compares every ring 0
record (data beats, length, header), every abort and lost record beat in
order, every beat of the filterbank stream (Stokes I and mask) and the total
of ``sk_ctrl_flagged_event``. The simulation starts from random state with
assertions on, and each case has a fixed seed.

=====================  ===================================================================
Case                   What it checks
=====================  ===================================================================
``release``            M = 16, L = 64, noisy, steady and bursty channels, tainted spectra
                       and diode switching: flagged and blanked release passes, header
                       fields, diode-on counts
``m256``               M = 256, L = 1,024, s2_shift at its minimum of 12
``restart``            commits change M, L, s2_shift and thresholds while running (16 to
                       256 and back), with a commit at a spectrum that aborts a dump:
                       no record mixes parameter sets, records never interleave, the mask
                       is unmasked until each block's first evaluation
``stop``               stop during a dump, a short gap, restart: the open record is
                       aborted and the first records after the restart hold no stale data
``s2sat``              s2_shift below s_min at M = 256 and M = 16 with loud input: S2
                       saturates, channels flag, and ``reserved_14`` counts them
``count``              Im XY = 1 on every channel: each channel's Im XY sum equals
                       L - M.(flag count + blanked blocks) in every record
``long``               L = 65,536, M = 256 (two full records), the same count check
``lost_restart``       L = M = 64, commits ending runs of 124, 125, 128, 129, 188, 189, 192
                       and 193 spectra, which put A on both edges of the lost-record window
                       of records 0 and 1: A = B + 31L/16 finds the record incomplete and
                       counts nothing for it, A from B + 31L/16 + 1 to B + 2L sends one
                       refused start beat, and A = B + 2L + 1 aborts the open record.
                       Also L = M = 128 inside the window, and L = 2M where no record is
                       lost
``lost_stop``          the same runs ended by a stop and a gap of 1 to 7 cycles, the last
                       one by the end of the input with its last spectrum in the window
=====================  ===================================================================
