Filterbank (kfs_filterbank)
===========================

The filterbank makes the high-time-resolution output of ring 1. It takes
Stokes I and the kurtosis mask from the SK unit every spectrum, sums C
adjacent channels and S spectra, applies a gain and an offset per output
channel, requantizes to 8, 4 or 2 bits and packs the result into one record
per S spectra. The time sums live in a per-output-channel accumulator RAM, and
the gains and offsets in a host-loaded table RAM. Both are single-port RAMs whose
words hold eight output channels, twice the rate of one cycle, so the
datapath reads each RAM at most every second cycle and the cycles between are
free for the accumulator writes and the host's table accesses.

Ports
-----

================================  =========  =================================================
Port                              Direction  Meaning
================================  =========  =================================================
``cfg``                           in         committed configuration, ``fb_*`` fields used
``sk_filterbank_frame``           in         frame beat from the SK unit
``sk_filterbank_power``           in         Stokes I (17 bits) and mask of four channels
``table_req``                     in         table request broadcast by control
``table_rsp``                     out        answer to requests for ``TABLE_FB_GAIN``
``filterbank_dma_ctrl``           out        ring 1 record control (``kfs_record_ctrl_t``)
``filterbank_dma_data``           out        ring 1 beat of 128 bits
``filterbank_dma_header``         out        record header, valid on ``record_end``
``filterbank_ctrl_config_count``  out        configuration count last loaded
``filterbank_busy``               out        a beat is in the pipeline or a record is open
``filterbank_dedisp_value``       out        output values and run marks for the search
                                             (``kfs_fb_value_t``)
``dedisp_filterbank_overlay``     in         search request into the accumulator
                                             (``kfs_overlay_req_t``)
``filterbank_dedisp_overlay``     out        grant and read data of that request
                                             (``kfs_overlay_rsp_t``)
================================  =========  =================================================

Configuration
-------------

The unit keeps its own copy of the filterbank fields and loads it on a restart
spectrum. A frame_start beat is a restart when it is the first frame_start
after reset, when the input valid was low on the cycle before it (a new run),
or when its ``tag.config_count`` differs from the count last loaded.
``filterbank_ctrl_config_count`` shows the count last loaded and is 0 after
reset. Out-of-range settings are clamped as below.

=====================  ==================================  =====================
Field                  Effective value                     Symbol
=====================  ==================================  =====================
``fb_enable``          0 makes no records                  
``fb_channel_log2``    c = min(value, 6), C = 2^c          c, C
``fb_time_sum``        S = 1 for 0, 256 above 256          S
``fb_bits``            8 bits for 0, 4 for 1, 2 otherwise  b, code 0, 1, 2
``fb_shift``           0 to 31                             sh
=====================  ==================================  =====================

Arithmetic
----------

Input channel n of spectrum j carries I_j[n] = ``stokes_i`` (XX + YY, 0 to
131,070) and its mask bit. A masked channel contributes 0 in place of its
value. There are V = N/(2C) output channels. For output channel o the unit
forms the channel sum and rounds off c low bits half up:

.. math::

   T_j[o] = \sum_{i=0}^{C-1} I_j[oC+i], \qquad
   U_j[o] = \left\lfloor (T_j[o] + 2^{c-1}) / 2^c \right\rfloor \ (c > 0), \quad U_j[o] = T_j[o] \ (c = 0)

U fits 17 bits, so the time sum A[o] of U over the S spectra of a record fits
the 25-bit accumulator for every S. With g the gain and f the offset of output
channel o from the table, the output value is

.. math::

   P = A[o] \cdot g, \qquad
   Q = \left\lfloor (P + 2^{sh-1}) / 2^{sh} \right\rfloor \ (sh > 0), \quad Q = P \ (sh = 0)

.. math::

   y[o] = \mathrm{clip}(Q + f,\ 0,\ 2^b - 1)

so the output is unsigned. Every add is exact, and nothing saturates before
the final clip.

Records
-------

The spectra of a run are numbered from the restart spectrum, and record r
takes spectra rS to rS+S-1 of that numbering. A record is emitted when its
last spectrum has arrived. When a restart or a stop comes before that, the
spectra already summed are discarded and nothing of the record reaches the
DMA. With ``fb_enable`` = 0 no record is made and the RAMs are left alone.

The payload holds y[0] to y[V-1] in b-bit fields. Value o lies in beat
o div (128/b) at bits (o mod (128/b)).b upwards, so output channel 0 is in the
lowest bits of the first beat. A payload shorter than one beat is padded with
zero bits. The record length is 128 + 16.ceil(V.b/128) bytes.

* ``record_start`` is set on the first payload beat and ``length`` holds the
  record length for the whole record.
* ``record_end`` is set on the last payload beat, which may be the first.
* The header is valid from before ``record_end`` until the next record's last
  spectrum ends.
* Payload beats leave while the last spectrum streams in, and the record ends
  a few cycles after that spectrum's frame_end beat.

The chain only stops or restarts between spectra, so a record that has begun
to leave is always completed. A frame that loses its input valid before its
frame_end is broken. If the broken frame is the last spectrum of a record
whose first beat has left, ``abort`` is asserted for one cycle with
``valid`` low, 25 cycles after the first cycle without input valid, and no
beat of that record follows. Otherwise nothing of the record leaves.

The next frame after a broken one must start 25 cycles or more after the
first cycle without input valid. The abort is not tied to the broken record,
so an earlier frame can open a record that the abort then cuts, or, after a
long broken spectrum, start a record before the broken one has ended. The SK
unit never breaks a frame, because the chain stops only between spectra and
both units share the reset, and the checker asserts the rule.

Header
------

The unit fills these fields of ``kfs_header_t`` and drives every other field
with zeros, including the fields that the DMA owns.

============================  ======================================================
Field                         Value
============================  ======================================================
``first_spectrum_*``          ``tag.spectrum`` of the record's first spectrum
``pps_count``                 ``tag.pps_count`` of the first spectrum
``sample_offset``             ``tag.sample_offset`` of the first spectrum
``config_count``              ``tag.config_count`` of the first spectrum
``flags.diode_on``            ``tag.diode_on`` of the first spectrum
``flags.zero_filled``         OR of ``status.zero_filled`` over the S spectra
``flags.diode_transition``    OR of ``status.diode_transition``
``flags.fft_overflow``        OR of ``status.fft_overflow``
``flags.saturation``          set when any ``status.saturation_count`` is nonzero
``flags.restart``             set when the first spectrum is a restart spectrum
``spectra``                   S
``format``                    S-1 in bits [15:8], c in bits [4:2], code in bits [1:0]
``masked_channels``           masked input channels summed over the S spectra
``overflow_spectra``          spectra with ``status.fft_overflow`` set
``saturation_count``          sum of ``status.saturation_count`` over the S spectra
============================  ======================================================

Reset
-----

A reset ends the unit's work at once. Beats in flight and an open record are
dropped without ``abort`` or ``record_end``, because the DMA is reset with the
unit. The loaded configuration returns to ``fb_enable`` = 0 and count 0, so
the first frame_start after the reset is a restart. The table RAM keeps its
contents, but after power-up they are undefined until the host loads them.

Gain and offset table
---------------------

The table has one entry per output channel, index o from 0 to N/2-1. Entry o
serves output channel o at every C.

=========  ======  =============================================
Bits       Field   Meaning
=========  ======  =============================================
[14:0]     g       gain, unsigned integer 0 to 32,767
[15]               ignored on write, 0 on read
[23:16]    f       offset, two's complement, -128 to 127
[31:24]            ignored on write, 0 on read
=========  ======  =============================================

A request is seen in its first valid cycle r and answered with a ``done``
pulse, in cycle r+1 if it is refused, r+5 for a read and r+6 for a write. The
table RAM serves the datapath first. The read of the word and the write back
can each wait one cycle for it, so a read is answered by r+6 and a write by
r+8. The formal table job (Formal proofs note, Table port harnesses) proves
that no answer comes after r+8 in any state of the unit. The unit ignores
``table_req`` in the cycle of its ``done`` pulse, and control must drop
``valid`` in the cycle after it.

* A read returns the entry and is served at any time.
* A write is refused (``error`` = 1, table unchanged) when the loaded
  ``fb_enable`` is 1 and the unit is running, that is, the input valid is
  high or ``filterbank_busy`` is high.
* An index of N/2 or more is refused for reads and writes.

Because the table words hold eight entries and the RAM has no write mask, a
write reads the word and writes it back with one entry changed.

Memory
------

============  =============  ==========
Array         Words x bits   Type
============  =============  ==========
accumulator   N/16 x 200     kfs_ram_sp
gain table    N/16 x 184     kfs_ram_sp
============  =============  ==========

The datapath reads an accumulator word in one cycle and writes it back five
cycles later. The first spectrum of a record does not read it and the last
does not write it, so its contents after reset are never used.
Output channel o uses word floor(o/8), so the datapath touches words 0 to
V/8 - 1 only. The other words serve the transient search while the loaded C
is 16 or more (see Accumulator overlay).

Search tap
----------

Every record's output values go to the transient search on
``filterbank_dedisp_value``. A value beat carries y[4g] to y[4g+3] of group g
in ``value[0]`` to ``value[3]``, b bits zero-extended to 8, taken after the
offset and clip and before packing, in the cycle in which the packer places
them. Beats come in channel order for every record made with ``fb_enable``
set, whether or not the DMA admits the record, two beats in consecutive
cycles for each word that leaves the read-modify-write pipeline.

==================  ==================================================================
Field               Meaning
==================  ==================================================================
``valid``           the beat carries four values
``group``           g, the beat holds output channels 4g to 4g+3
``value``           y[4g+i] in element i
``record_start``    the beat of the record's first group
``record_end``      the beat of the record's last group
``first_spectrum``  the record's first spectrum number, as in the header, valid with
                    ``record_end``
``record_abort``    the packer cuts an open record after a broken frame, one cycle
                    before ``filterbank_dma_ctrl.abort``
``close``           the input carried the frame_end beat of a record's last spectrum in
                    the cycle before
``restart``         the input carried a restart frame_start in the cycle before
``run_end``         the run ended at the input in the cycle before
``enable``,         the loaded ``fb_enable``, c, S - 1 and output code, in every cycle,
``channel_log2``,   changing in the cycle of ``restart``
``time_sum_m1``,
``bits``
==================  ==================================================================

With c the cycle in which the frame_end beat of a record's last spectrum is at
the input, ``close`` is in cycle c + 1 and the beat with ``record_end`` is in
cycle c + 13. A restart frame_start at the input in cycle e gives ``restart``
in cycle e + 1 for every restart, whatever ``fb_enable``. The run ends in a
cycle E in which the input carries a restart frame_start while the input valid
was high in the cycle before (a commit), or in which the input valid is low
after a cycle with it high (the end of a run or a broken frame), and
``run_end`` is in cycle E + 1.

At a commit E = e, so ``restart`` and ``run_end`` come in the same cycle,
and the value beats of the record that closed in E - 1 go on to cycle E + 12,
after both marks. No field of a beat names its run, so the search takes a
run's values from the first ``record_start`` beat after its ``restart``
(Transient search note, Runs and time samples).

Accumulator overlay
-------------------

The search reaches the accumulator through a port of lowest priority,
``dedisp_filterbank_overlay`` and ``filterbank_dedisp_overlay``. The unit
grants the request of a cycle when all of these hold in that cycle:

* the datapath neither reads nor writes the accumulator,
* the loaded ``fb_enable`` is 1 and the loaded c is 4 or more (C >= 16),
* the cycle is not a run end E.

``grant`` is high in the request's own cycle. A granted write is performed in
that cycle, and the word of a granted read is on ``rdata`` with
``rdata_valid`` three cycles later (RAM_READ_LATENCY). A request that is not
granted is not remembered. The unit does not check the address, and the search
keeps to words N/256 to N/16 - 1. After reset the loaded ``fb_enable`` is 0, so
nothing is granted until a run with the filterbank enabled has begun.

The datapath keeps its cycles, so the records do not change with the search.
The table port reads and writes the gain table only, which the search never
reaches, so its answer bounds of r + 6 and r + 8 hold as before. With C of 16
or more the datapath handles one word every 2C >= 32 cycles. It reads the
word except in a record's first spectrum and writes it five cycles later
except in the last, so any 32 consecutive cycles hold at most one read and
one write of the datapath, and the remaining cycles are offered to the
search.

When a restart brings C below 16 the datapath takes the whole accumulator
again. The restart of a commit is itself a run end, which the port refuses,
and a restart after a stop comes after the stop's run end. The search makes
no request after a run end, so its last write was performed before the
restart. The datapath's first access of the new run comes five cycles or more
after the restart, and it reads no word that it has not written in the same
record, so no search data reaches a record.
