Interface
=========

Kalaupapa-FFTS is one block on one clock (``clk``, 384 MHz) with one
active-low asynchronous reset. Samples arrive on two 64-bit lanes, the host
configures the block over APB4, records leave over an AXI4 write master into
two host rings, and a PPS input, a noise-diode output and a level interrupt
complete the pins. This note gives what is seen at those pins and in the
registers. Unit arithmetic is in the unit notes, one per unit.

We number cycles by the clock edge that starts them. A signal "in cycle t" is
its value between the edge that starts t and the edge that ends it. An APB
access cycle is a cycle with PSEL, PENABLE and PREADY high.

Ports
-----

===============  ======  =====  ===============================================================
Port             Dir     Width  Timing and meaning
===============  ======  =====  ===============================================================
``clk``          in      1      384 MHz, every flop is on its rising edge
``rst_n``        in      1      asynchronous assert, released internally two edges later
``adc_x_data``   in      64     eight 8-bit two's complement samples, sample 0 in [7:0]
``adc_x_valid``  in      1      beat of ``adc_x_data`` is valid
``adc_y_data``   in      64     as ``adc_x_data``, polarization Y
``adc_y_valid``  in      1      beat of ``adc_y_data`` is valid
``apb_psel``     in      1      APB4 select
``apb_penable``  in      1      APB4 enable
``apb_pwrite``   in      1      1 for a write
``apb_paddr``    in      16     byte address, bits [1:0] must be 0
``apb_pwdata``   in      32     write data
``apb_pstrb``    in      4      byte strobes, must be 4'hF on writes
``apb_pprot``    in      3      ignored
``apb_prdata``   out     32     read data, valid in the access cycle with PREADY
``apb_pready``   out     1      see APB below
``apb_pslverr``  out     1      error, valid in the access cycle with PREADY
``m_axi_aw*``    out     AXI4   write address channel, ADDR 64 bits, ID 4 bits, see the Output DMA note
``m_axi_w*``     out     AXI4   write data channel, DATA 128 bits, see the Output DMA note
``m_axi_b*``     in/out  AXI4   write response channel, see the Output DMA note
``m_axi_ar*``    out     AXI4   held inactive (ARVALID 0, other outputs 0)
``m_axi_r*``     in/out  AXI4   inputs ignored, RREADY held at 1
``pps``          in      1      PPS, retimed to ``clk`` by the board
``noise_diode``  out     1      noise-diode drive, see the Sample ingress note
``irq``          out     1      level interrupt, high while any enabled status bit is set
===============  ======  =====  ===============================================================

ADC lanes
~~~~~~~~~

The lanes are registered once in the ingress. We call the beat on the pins in
cycle t "pin beat t". A pin beat in which either valid bit is low is replaced
by zeros on both polarizations and counted (the Sample ingress note has the exact
rule). Nothing on the lanes is captured while the internal reset is asserted.

PPS
~~~

``pps`` must reach the block already retimed to ``clk``. It is registered once
with no synchronizer, because a synchronizer's one-cycle uncertainty would
start beams 8 samples apart. Only rising edges matter. If the pin is first
high in cycle T, the edge is seen in cycle T+1, and we call T+1 the edge's
cycle below.

AXI
~~~

The AXI4 master writes only. It uses one AWID (0), INCR bursts of up to 16
beats of 16 bytes that never cross 4 KB, WSTRB all ones, and at most 32 bursts
outstanding. The rules for rings, bursts, responses and errors are in
the Output DMA note. AWVALID and WVALID are low while the internal reset is asserted.
The AXI port shares the block's reset with the interconnect, so a reset
leaves no burst of the block outstanding at the slave. A write response that
breaks AXI4 halts the DMA until reset (STATUS.AXI_HALTED).

APB
~~~

The slave is APB4 with 32-bit data. Register accesses complete in the first
access cycle (no wait state). A read returns the register as it stands in the
access cycle, so a change at the end of the setup cycle is seen, and one at
the end of the access cycle is not. Table data accesses hold PREADY low until
the addressed unit answers, for 65 wait states at most (see Table windows).
PSTRB must be all ones on a write, and a write with any strobe low is refused
with PSLVERR and changes nothing. PSTRB is not looked at on reads. PPROT is
ignored.

PSLVERR is raised, and the access changes nothing, for:

* an unmapped address, including any address with bits [1:0] not zero,
* a write to a read-only register,
* a write to a shadow register while a commit is pending,
* a write to a ring's base or size while that ring is enabled,
* a write to SEARCH_CURVE_COUNT unless the chain is stopped and idle (see
  Transient search),
* a CONTROL write that is refused (see Run control),
* a table access that the addressed unit refuses,
* a table access that the addressed unit does not answer in time.

Reads of write-only registers return 0 without error.

Register map
------------

All registers are 32 bits at byte addresses. Bits not listed read as 0 and
are ignored on writes. A register or field whose reset value is not given is 0
after reset. Access types: RW read and write, RO read only (a write is
refused), WO write only (reads 0), W1C read, and writing 1 clears a bit.

=========  =====================  ======  ==============================================
Address    Name                   Access  Contents
=========  =====================  ======  ==============================================
0x0000     ID                     RO      0x4B46_0100
0x0004     BUILD                  RO      [4:0] LOG2_POINTS
0x0008     CONTROL                WO      commands
0x000C     STATUS                 RO      run, commit and PPS state
0x0010     COMMIT_SPECTRUM_LO     RW      commit spectrum A, bits [31:0]
0x0014     COMMIT_SPECTRUM_HI     RW      [15:0] commit spectrum A, bits [47:32]
0x0018     CONFIG_COUNT           RO      [15:0] ingress count, [31:16] filterbank count
0x0020     IRQ_STATUS             W1C     interrupt status
0x0024     IRQ_ENABLE             RW      interrupt enable, same bits
0x0028     FFT_OVERFLOW           W1C     [16:0] sticky overflow per FFT stage
0x0100     FFT_SHIFT              RW      shadow, [16:0] ``fft_shift``
0x0104     STOKES_SHIFT           RW      shadow, [4:0] ``stokes_shift``
0x0108     SK_M                   RW      shadow, [8:0] ``sk_m``
0x010C     SK_S2_SHIFT            RW      shadow, [4:0] ``sk_s2_shift``
0x0110     SK_T_LO                RW      shadow, [15:0] ``sk_t_lo``
0x0114     SK_T_HI                RW      shadow, [15:0] ``sk_t_hi``
0x0118     INTEG_LENGTH           RW      shadow, [16:0] ``integ_length``
0x011C     FB_CONTROL             RW      shadow, filterbank fields
0x0120     FB_TIME_SUM            RW      shadow, [8:0] ``fb_time_sum``
0x0124     DIODE_CONTROL          RW      shadow, diode enable and settle
0x0128     DIODE_PERIOD           RW      shadow, [15:0] ``diode_period``
0x012C     DIODE_ON               RW      shadow, [15:0] ``diode_on``
0x0130     SOURCE_CONTROL         RW      shadow, test source enable and amplitudes
0x0134     SOURCE_TONE_STEP       RW      shadow, [31:0] ``source_tone_step``
0x0138     SEARCH_CONTROL         RW      shadow, transient search settings
0x013C     SEARCH_K0              RW      shadow, [23:0] ``search_k0``
0x0140     SEARCH_DK              RW      shadow, [15:0] ``search_dk``
0x0144     SEARCH_THRESHOLD       RW      shadow, [15:0] ``search_threshold``
0x0200     INGRESS_CONTROL        RW      live ingress settings
0x0204     HISTOGRAM_CYCLES       RW      [31:0] ``histogram_cycles``
0x0208     HISTOGRAM_CONTROL      WO      [0] start a histogram program
0x0300     RING0_CONTROL          RW      [0] enable
0x0304     RING0_BASE_LO          RW      [31:12] base address bits [31:12]
0x0308     RING0_BASE_HI          RW      [31:0] base address bits [63:32]
0x030C     RING0_SIZE             RW      [31:12] size in bytes, multiple of 4 KB
0x0310     RING0_TAIL             RW      [31:0] tail byte offset
0x0314     RING0_HEAD             RO      [31:0] head byte offset from the DMA
0x0318     RING0_IRQ_COUNT        RW      [15:0] records per interrupt request
0x031C     RING0_IRQ_TIMEOUT      RW      [31:0] cycles, 0 disables
0x0340     RING1_*                        as ring 0, at 0x0340 to 0x035C
0x0400     STAT_*                 RO      15 statistics counters, see Statistics
0x0500     PPS_PERIOD             RW      [31:0] expected PPS period in cycles, 0 disables
0x0504     PPS_TOLERANCE          RW      [15:0] tolerance in cycles
0x0508     PPS_LATCH_SPECTRUM_LO  RO      latched spectrum, bits [31:0]
0x050C     PPS_LATCH_SPECTRUM_HI  RO      [15:0] latched spectrum bits [47:32], [31] valid
0x0510     PPS_LATCH_OFFSET       RO      latched sample offset within the spectrum
0x0514     PPS_LATCH_COUNT        RO      PPS count of the latched second
0x0518     PPS_COUNT              RO      PPS count of the current cycle
0x0600     PFB_COEF_INDEX         RW      [19:0] coefficient window index
0x0604     PFB_COEF_DATA          RW      coefficient window data
0x0608     FB_GAIN_INDEX          RW      [19:0] gain and offset window index
0x060C     FB_GAIN_DATA           RW      gain and offset window data
0x0610     HISTOGRAM_INDEX        RW      [19:0] histogram window index
0x0614     HISTOGRAM_DATA         RW      histogram window data (the unit refuses writes)
0x0618     SEARCH_CURVE_INDEX     RW      [19:0] delay curve window index
0x061C     SEARCH_CURVE_DATA      RW      delay curve window data
0x0700     SEARCH_STATUS          RO      transient search state and refusal reason
0x0704     SEARCH_CURVE_COUNT     RW      [12:0] channels the delay curve was loaded for
0x0708     CANDIDATE_LEVEL        RO      [6:0] entries in the candidate queue
0x0710     CANDIDATE_DATA0        RO      head candidate, word 0
0x0714     CANDIDATE_DATA1        RO      head candidate, word 1
0x0718     CANDIDATE_DATA2        RO      head candidate, word 2
0x071C     CANDIDATE_DATA3        RO      head candidate, word 3, the read pops it
=========  =====================  ======  ==============================================

Every address not in this table is unmapped. Within a ring block, offsets
0x20 to 0x3F are unmapped.

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

ID reads 0x4B46_0100: 0x4B46 in [31:16] and version 1.0 in [15:0]. BUILD
reads LOG2_POINTS of the build.

CONTROL takes one command per write. A write with more than one of bits
[3:0] set is refused.

====  ============  ==================================================================
Bit   Name          Action
====  ============  ==================================================================
0     START         start now, or as soon as the chain is idle; refused unless stopped
1     START_PPS     start on the next accepted PPS edge; refused unless stopped, or if
                    PPS_PERIOD is 0
2     STOP          stop the run and cancel a start that is waiting; never refused
3     ARM           arm a commit at COMMIT_SPECTRUM; refused while a commit is pending
                    or START_LOADING is set, and in the start pulse cycle
8     STATS_CLEAR   clear every statistics counter; may be combined with one command
====  ============  ==================================================================

"Stopped" means that STATUS bits 0 to 2 are all 0. A refused CONTROL write
changes nothing, so a STATS_CLEAR that it carries is dropped as well.

STATUS:

====  ==================  =====================================================================
Bit   Name                Meaning
====  ==================  =====================================================================
0     RUN_ACTIVE          a run was started and no STOP has been written since; set from the
                          start pulse cycle of a START, and from the cycle after the start
                          pulse of a START_PPS, in which PPS_START_ARMED still reads 1
1     START_PENDING       START was written and waits for the chain to go idle
2     PPS_START_ARMED     START_PPS was written and waits for an accepted PPS edge
3     INGRESS_RUNNING     ``ingress_ctrl_running``, the ingress is sending frames
4     CHAIN_BUSY          a frame or record is in flight anywhere in the chain
5     COMMIT_PENDING      a commit is armed or taken and not yet complete
6     COMMIT_ARMED        armed, the ingress has not reached spectrum A yet
7     COMMIT_TAKEN        spectrum A has begun, its parameters are on the way
8     LATE_ARM            the last ARM was refused as late; cleared by an accepted ARM
9     PPS_LOCKED          the PPS checker accepts edges
10    AXI_HALTED          the DMA halted on a write response that breaks AXI4; set from the
                          cycle after that response's handshake, cleared only by reset
11    START_LOADING       the start's parameter set has not reached the filterbank yet
====  ==================  =====================================================================

STATUS is 0 after reset.

Shadow registers
~~~~~~~~~~~~~~~~

The shadow registers hold every field of the parameter set ``kfs_cfg_t``. The
units use the committed bank ``cfg``, loaded from the shadows as described in
Commit. Values are not range-checked, and each unit note says how it treats
values outside its range.

=====================  =======  =============================  ===========
Register               Bits     Field                          Reset
=====================  =======  =============================  ===========
FFT_SHIFT              [16:0]   ``fft_shift``, bit s stage s   0x15554
STOKES_SHIFT           [4:0]    ``stokes_shift``               17
SK_M                   [8:0]    ``sk_m``                       64
SK_S2_SHIFT            [4:0]    ``sk_s2_shift``                10
SK_T_LO                [15:0]   ``sk_t_lo``                    0
SK_T_HI                [15:0]   ``sk_t_hi``                    0xFFFF
INTEG_LENGTH           [16:0]   ``integ_length`` (L)           1024
FB_CONTROL             [0]      ``fb_enable``                  0
FB_CONTROL             [6:4]    ``fb_channel_log2``            0
FB_CONTROL             [9:8]    ``fb_bits``                    0
FB_CONTROL             [20:16]  ``fb_shift``                   0
FB_TIME_SUM            [8:0]    ``fb_time_sum`` (S)            1
DIODE_CONTROL          [0]      ``diode_enable``               0
DIODE_CONTROL          [15:8]   ``diode_settle``               0
DIODE_PERIOD           [15:0]   ``diode_period``               64
DIODE_ON               [15:0]   ``diode_on``                   32
SOURCE_CONTROL         [0]      ``source_enable``              0
SOURCE_CONTROL         [15:8]   ``source_tone_amplitude``      0
SOURCE_CONTROL         [23:16]  ``source_noise_amplitude``     0
SOURCE_TONE_STEP       [31:0]   ``source_tone_step``           0
SEARCH_CONTROL         [0]      ``search_enable``              0
SEARCH_CONTROL         [7:4]    ``search_widths`` (W)          8
SEARCH_CONTROL         [11:8]   ``search_shift`` (a)           8
SEARCH_CONTROL         [20:16]  ``search_groups`` (N_DM/16)    4
SEARCH_CONTROL         [31:24]  ``search_hold`` (H_c)          8
SEARCH_K0              [23:0]   ``search_k0``                  0
SEARCH_DK              [15:0]   ``search_dk``                  16
SEARCH_THRESHOLD       [15:0]   ``search_threshold`` (T)       0x0800
=====================  =======  =============================  ===========

The defaults are the FFT note's schedule, s2_shift = 10 as the smallest safe
shift for M = 64 in the SK note, open SK thresholds, L = 1024, the filterbank
off at C = 1, S = 1 and 8 bits, the diode off and the test source off. The
Stokes shift of 17 puts the mean channel power of 20 LSB rms white noise near
1,000 LSB under the default FFT schedule. The transient search is off, with
W = 8, a = 8, N_DM = 64, H_c = 8, k_0 = 0, dk = 16 and T = 8.0, and the
Transient search note gives the meaning and the clamping of each field.

Live ingress settings
~~~~~~~~~~~~~~~~~~~~~

These are not part of a commit. A write with access cycle a acts from cycle
a+1.

==================  =======  ============================  ==========
Register            Bits     Field                         Reset
==================  =======  ============================  ==========
INGRESS_CONTROL     [0]      ``align_check_enable``        0
INGRESS_CONTROL     [15:8]   ``overrange_level``           127
HISTOGRAM_CYCLES    [31:0]   ``histogram_cycles``          65,536
HISTOGRAM_CONTROL   [0]      ``histogram_start``           WO
==================  =======  ============================  ==========

Writing 1 to HISTOGRAM_CONTROL bit 0 in access cycle t drives
``histogram_start`` high in cycle t+1 only.

Rings
~~~~~

Both rings have the same eight registers. They drive ``kfs_ring_cfg_t`` to
the DMA, whose note defines head, tail, room, coalescing and the enable rule.

==================  =======  ================================  =======
Register            Bits     Field                             Reset
==================  =======  ================================  =======
RINGr_CONTROL       [0]      ``enable``                        0
RINGr_BASE_LO       [31:12]  ``base`` bits [31:12]             0
RINGr_BASE_HI       [31:0]   ``base`` bits [63:32]             0
RINGr_SIZE          [31:12]  ``size`` in bytes                 0
RINGr_TAIL          [31:0]   ``tail``                          0
RINGr_HEAD          [31:0]   ``dma_ctrl_head[r]``, RO          0
RINGr_IRQ_COUNT     [15:0]   ``irq_count``                     1
RINGr_IRQ_TIMEOUT   [31:0]   ``irq_timeout``                   0
==================  =======  ================================  =======

Base and size are refused while the ring's enable bit is set. Written while
it is clear, they act from the ring's next start (Output DMA note, Ring
start). Bits [11:0] of BASE_LO and SIZE read as 0.

IRQ_COUNT and IRQ_TIMEOUT may be written at any time, also while published
records wait for their interrupt request. A write with access cycle a drives
the new value to the DMA from cycle a+1, and the DMA applies it from cycle
a+2 to the records already counted, without restarting the count or its
timer (Output DMA note, Interrupt coalescing). So:

* a count at or below the number of records waiting (0 acts as 1) raises a
  request that pulses ``dma_ctrl_irq[r]`` in cycle a+3 and sets
  IRQ_STATUS.RINGr from cycle a+4,
* a timeout that is not 0 and not above the timer of the waiting records in
  cycle a+2 does the same,
* a larger count or timeout leaves the records waiting for the new limit, and
  a timeout of 0 leaves them for the count alone.

Interrupts
~~~~~~~~~~

IRQ_STATUS bits are set by the events below and cleared by writing 1. If an
event and a clear of the same bit fall in one cycle, the bit stays set.
``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE and follows a status or
enable change in the cycle after the event or the access.

====  ===============  ==============================================================
Bit   Name             Set by
====  ===============  ==============================================================
0     RING0            ``dma_ctrl_irq[0]`` (coalesced in the DMA)
1     RING1            ``dma_ctrl_irq[1]``
2     COMMIT_DONE      a pending commit completes
3     LATE_ARM         an ARM is refused as late
4     PPS_MISSING      the PPS checker finds a missing edge
5     PPS_DOUBLED      the PPS checker finds a doubled edge
6     PPS_ACCEPTED     the PPS checker accepts an edge
7     AXI_ERROR        ``dma_ctrl_axi_error_event``
8     RECORD_DROPPED   ``dma_ctrl_dropped_event`` of either ring
9     FFT_OVERFLOW     any bit of ``fft_ctrl_overflow``
10    SEARCH_REFUSED   ``dedisp_ctrl_refused_event``, a restart refuses the transient search
11    CANDIDATE        ``dedisp_ctrl_candidate_event``, a candidate enters the queue
====  ===============  ==============================================================

FFT_OVERFLOW bit s is set in the cycle after a pulse on
``fft_ctrl_overflow[s]`` and cleared by writing 1, with the same rule when
both meet.

Statistics
~~~~~~~~~~

Each counter is 32 bits, starts at 0 after reset, saturates at 0xFFFF_FFFF
and is not cleared by a read. The events of cycle t are added at the end of
cycle t, so a read with access cycle a returns every event of cycles a-1 and
earlier. The counters run whether a run is active or not. STATS_CLEAR sets
every counter to the increment of its own access cycle, so an event in that
cycle is kept.

=======  ========================  ====================================================================
Address  Name                      Counts
=======  ========================  ====================================================================
0x0400   STAT_SPECTRA              spectra sent by the ingress, the PFB warm-up spectra included
0x0404   STAT_PUBLISHED0           records published on ring 0
0x0408   STAT_PUBLISHED1           records published on ring 1
0x040C   STAT_DROPPED0             records of ring 0 dropped, for any reason
0x0410   STAT_DROPPED1             records of ring 1 dropped, for any reason
0x0414   STAT_AXI_ERRORS           error responses and the protocol error that halts the DMA
0x0418   STAT_ZERO_FILLED          zero-filled pin beats of a run
0x041C   STAT_OVERRANGE            overrange samples, 0 to 16 per beat
0x0420   STAT_PATTERN_ERRORS       pin beats that fail the alignment-pattern check
0x0424   STAT_PPS_MISSING          missing PPS edges
0x0428   STAT_PPS_DOUBLED          doubled PPS edges
0x042C   STAT_FFT_OVERFLOW         spectra in which any FFT stage overflowed
0x0430   STAT_SATURATION           spectra in which the Stokes unit saturated a channel
0x0434   STAT_FLAGGED              channel SK blocks flagged, 0 to 4 per cycle
0x0438   STAT_CANDIDATES_DROPPED   search candidates dropped at a full queue
=======  ========================  ====================================================================

The events are these, with t the cycle of the start pulse and pin beat u a
beat of the run:

* STAT_SPECTRA adds 1 when the frame_end beat of a spectrum leaves the
  ingress. Spectrum s leaves in cycle t + (s+1)N/8 + 7, and every spectrum of
  a run is sent whole, the last one after a STOP included.
* STAT_PUBLISHEDr adds 1 per published record, in the cycle in which head
  first shows the record's end. STAT_DROPPEDr adds 1 per record that began on
  the stream of ring r and is not published. This includes a refusal at
  admission (for example an inactive or full ring), an abort (FIFO overflow,
  length mismatch, a stop or commit at the source), the discard after an AXI
  error and every record lost to a halt. Once the chain is idle and every
  response has returned, the two counters of a ring add up to the records
  begun on it. After a halt they do so once the W channel has sent the data of
  every accepted burst (Output DMA note, Protocol error and halt). A drop can
  be counted a few cycles after its cause, because the DMA queues drops and
  reports one per cycle (Output DMA note, Events).
* STAT_AXI_ERRORS adds 1 per ``dma_ctrl_axi_error_event`` pulse, which comes
  in the cycle after the B handshake. That is one per legal SLVERR or DECERR
  response, also during recovery, and one for the protocol error that halts
  the DMA. After the halt no response adds anything (Output DMA note, Write
  responses).
* STAT_ZERO_FILLED adds 1 per pin beat u of a run with ``adc_x_valid`` or
  ``adc_y_valid`` low while the test source is off, in cycle u+8. A beat with
  both lanes low counts once.
* STAT_OVERRANGE adds, in cycle u+9, the number of samples of pin beat u over
  both polarizations whose magnitude is at or above ``overrange_level`` as
  it stands in cycle u+8. Zero-filled beats add nothing, and with the test
  source on its samples are checked.
* STAT_PATTERN_ERRORS adds 1 in cycle u+2 for a pin beat u, in a run or not,
  in which either polarization fails the check of the Sample ingress note.
  Both polarizations failing in one beat count once.
* STAT_PPS_MISSING and STAT_PPS_DOUBLED add 1 in the cycle in which the PPS
  checker decides a missing or doubled edge (see Checker). While the pin stays
  low, a locked checker counts one missing edge every P cycles.
* STAT_SATURATION adds 1 per spectrum that saturated at least one channel in
  the Stokes unit, when its frame_end beat leaves that unit.
* STAT_FLAGGED adds the number of channels with ``flagged`` set in each
  release pass of the SK unit (SK note, Release pass), flagged by either
  polarization or by S2 saturation. Blanked blocks add nothing. A pass counts
  whether or not the record that takes it is published.
* STAT_CANDIDATES_DROPPED adds 1 per ``dedisp_ctrl_dropped_event``, a push
  that finds the candidate queue full with no pop in the same cycle.

STAT_FFT_OVERFLOW counts spectra, not stage pulses. A spectrum counts once
when any FFT stage, or the multiply after it, clipped a result computed from
that spectrum's own frame, which is the spectrum's ``status.fft_overflow`` of
the FFT note. The event is the cycle in which the spectrum's frame_end beat
leaves the FFT. The stages overlap frames, so in one cycle a late stage can
clip spectrum s while an early stage clips spectrum s+1. Each clip counts
against the frame whose points it combined, so s and s+1 each count once,
and a spectrum with clips in several stages or cycles still counts once.
Spectra that never leave the FFT add nothing. Those are the PFB warm-up
spectra and frames cut by a reset. The header field ``overflow_spectra``
counts the same bit over the spectra of a record. FFT_OVERFLOW and
IRQ_STATUS.FFT_OVERFLOW follow the per-stage pulses of
``fft_ctrl_overflow``.

Transient search
~~~~~~~~~~~~~~~~

The search settings are shadow registers (see Shadow registers). The
registers below act at once, and the Transient search note defines the
search, its admission and its queue.

The chain is stopped and idle in a cycle in which STATUS bits 0 to 4 are all
0, that is, no run is active, no start waits, the ingress sends nothing and
CHAIN_BUSY is low. The search is then idle as well, because its run ends with
the filterbank's. SEARCH_CURVE_COUNT and the SEARCH_CURVE table accept writes
only when the chain is stopped and idle in the access cycle. Other writes are
refused with PSLVERR and change nothing.

SEARCH_STATUS:

=======  ==========  ======================================================================
Bits     Name        Meaning
=======  ==========  ======================================================================
0        SEARCHING   the current run was admitted
1        REFUSED     the current or last run was refused, REASON is not 0
[6:4]    REASON      first failed check of that run's admission (Transient search note,
                     Admission)
=======  ==========  ======================================================================

The three fields are cleared at every restart and set only by a verdict. A
restart mark in cycle r clears them from cycle r + 1, and a verdict in cycle v
sets SEARCHING, or REFUSED with REASON, from cycle v + 1. The run_end mark in
cycle E + 1 clears SEARCHING from cycle E + 2, while REFUSED and REASON hold
until the next restart mark (Transient search note, Run end). A run that ends
before its verdict raises no event and reads 0 until the next run's verdict,
and so does a run with ``search_enable`` = 0. After reset all fields read 0.
The codes are those of ``kfs_search_reason_e``: 1 FILTERBANK, 2 CHANNELS,
3 CURVE, 4 DIODE, 5 DELAY, 6 FIT and 7 RATE.

SEARCH_CURVE_COUNT [12:0] holds the number of output channels that the curve
was loaded for, 0 after reset. The search is refused at a restart unless it
equals V.

CANDIDATE_LEVEL [6:0] reads the entries in the candidate queue, 0 to 64.
CANDIDATE_DATA0 to CANDIDATE_DATA3 read the head entry, and all four read 0
when the queue is empty.

=================  =======  ========================================================
Register           Bits     Field
=================  =======  ========================================================
CANDIDATE_DATA0    [31:0]   spectrum number of the boxcar's first sample, bits [31:0]
CANDIDATE_DATA1    [15:0]   spectrum number, bits [47:32]
CANDIDATE_DATA1    [23:16]  trial d
CANDIDATE_DATA1    [31:24]  time samples merged, saturating at 255
CANDIDATE_DATA2    [31:0]   score s, units of 2^-8
CANDIDATE_DATA3    [27:0]   spread sigma, units of 2^-8
CANDIDATE_DATA3    [30:28]  width index k, the boxcar is 2^k samples
=================  =======  ========================================================

A read of CANDIDATE_DATA3 with access cycle a pops the head when the queue is
not empty. It returns word 3 of the popped entry, and CANDIDATE_LEVEL and the
data registers show the next entry from cycle a+1. Reading the other words
pops nothing. A push in cycle p is counted in CANDIDATE_LEVEL from cycle p+1
and sets IRQ_STATUS.CANDIDATE. A push into a full queue without a pop in the
same cycle is dropped and counted in STAT_CANDIDATES_DROPPED. A reset empties
the queue, and stops and restarts keep it.

The host must read CANDIDATE_LEVEL first and read an entry, CANDIDATE_DATA0
to CANDIDATE_DATA3 in that order, only while the level it read is 1 or more.
A level of n allows n entries to be read without reading it again. Only the
host's own CANDIDATE_DATA3 read removes the head, so the four words come from
one entry. The head is not latched, and a read begun with the queue empty can
mix two states (see Requests that meet).

Run control
-----------

Start
~~~~~

The chain is idle in a cycle where ``chain_busy`` and
``ingress_ctrl_running`` are both low. ``ctrl_ingress_start`` is a one-cycle
pulse, and a pulse in cycle t makes pin beat t sample 0 of spectrum 0.

* Immediate start. For a START write whose access cycle is a, let i be the
  first cycle at or after a in which the chain is idle. The start pulse is in
  cycle i+1, so pin beat i+1 is sample 0. With an idle chain this is pin beat
  a+1. While the chain is still draining, STATUS shows START_PENDING.
* Start on PPS. For a START_PPS write whose access cycle is a, the run
  starts on the first edge that the checker accepts in a cycle after a in
  which the chain is idle and was idle in the cycle before. With the pin first
  high in cycle T, the edge's cycle is T+1, the start pulse is in cycle T+1,
  and pin beat T+1 is sample 0 of spectrum 0. Its tag carries the PPS count
  of that edge and sample offset 0.

The edges that do not start a waiting run are these:

* an accepted edge in cycle a itself, which is too early, so the run starts
  on the next accepted edge, about one period later,
* an accepted edge that finds the chain busy,
* any edge that the checker does not accept, including every edge before it
  locks and every doubled edge,
* an accepted edge in the access cycle of a STOP write, because the STOP
  cancels the waiting start first.

A missing edge starts nothing. The flywheel moves the reference one period
on, so the next good edge is accepted and starts the run.

Stop
~~~~

A STOP write with access cycle a pulses ``ctrl_ingress_stop`` in cycle a+1.
The ingress ends the run after the spectrum that holds pin beat a+1, frames in
flight drain, and the integrator and filterbank abort their open records, which
the DMA drops whole. With L = M a complete ring 0 record whose dump has not
begun is counted as dropped (see Commit). A STOP also cancels a waiting START or START_PPS and an
untaken commit (see Commit). A STOP while stopped still pulses the output,
which the ingress ignores.

The transient search ends its run in the cycle after the frame_end beat of
the run's last spectrum at the filterbank input and pushes its held candidate
two cycles later, while the filterbank is still busy (Transient search note,
Run end). The search adds nothing to ``chain_busy``, so D and B below hold
with the search running.

The drain is fixed by the last pin beat p of the run, that is the last beat
of the spectrum that holds pin beat a+1. With M = N/8 and m = LOG2_POINTS - 3,
a run of four spectra or more leaves the chain first idle in cycle p + D, with

.. math::

   D = 2M + m + 3\lfloor (m-1)/2 \rfloor + 52 + d

The first terms are the path of the last pin beat to the filterbank input:
ingress 8, PFB 7, FFT M + m + 3 floor((m-1)/2) + 10, separation M + 6,
Stokes 7 and SK 14 cycles. The tail d is set by the filterbank settings with
which the run's last spectrum was made:

=====  ================================================================
d      Case
=====  ================================================================
15     ``fb_enable`` is 1 and the last spectrum completes the S spectra
       of a filterbank record
9      ``fb_enable`` is 1 and the last spectrum leaves its record
       incomplete
6      ``fb_enable`` is 0
=====  ================================================================

A run of three spectra or fewer sends nothing past the PFB, because the PFB
withholds the first three spectra of a run, and the chain is first idle in
cycle p + 9. ``chain_busy`` also covers a frame held inside the FFT or the
separation, where no stream valid shows it, so a run of four spectra, whose
one frame passes the FFT alone, drains like a longer run.

Pin beat a+1 lies at most M - 1 beats before p, so the chain is idle in
cycle a + B at the latest, with

.. math::

   B = 3M + m + 3\lfloor (m-1)/2 \rfloor + 67

B is reached when pin beat a+1 is the first beat of a spectrum and d is 15.
A START whose access cycle is a + B or later, with no run started since the
STOP, starts at once, with its start pulse in the cycle after its access
cycle.

==============  ========  ========  ========  ========
LOG2_POINTS     10        11        12        17
==============  ========  ========  ========  ========
D with d = 15   339       596       1,112     32,867
B               467       852       1,624     49,251
==============  ========  ========  ========  ========

Commit
------

``ctrl_units_cfg`` is the committed bank. Every unit reloads the fields it
uses on the first frame_start whose ``tag.config_count`` differs from the
count it loaded last, so a spectrum is processed with one parameter set from
end to end, and a change of count restarts the block schedule and the
filterbank at that spectrum.

``cfg`` is loaded from the shadows at these points:

* While RUN_ACTIVE is 0, the chain is idle and no start pulse is high, ``cfg``
  follows the shadows, so a shadow write with access cycle a shows in ``cfg``
  from cycle a+1. In the start pulse cycle and during the run ``cfg`` holds.
* An accepted ARM with access cycle a loads every shadow into ``cfg`` at the
  end of cycle a.

An ARM is a commit at spectrum A = {COMMIT_SPECTRUM_HI, COMMIT_SPECTRUM_LO},
read in the access cycle. Let s be ``ingress_ctrl_spectrum`` in the access
cycle a, the first spectrum whose commit decision the ingress makes in cycle
a+1 or later.

* If ``ingress_ctrl_running`` is high and s > A, the arm is late. It completes
  without error, changes nothing else, sets STATUS.LATE_ARM and
  IRQ_STATUS.LATE_ARM.
* Otherwise ``ctrl_ingress_commit_armed`` is high from cycle a+1 with
  ``ctrl_ingress_commit_spectrum`` = A, COMMIT_PENDING and COMMIT_ARMED are
  set, and LATE_ARM is cleared.

Arming while the ingress is not running (STATUS.INGRESS_RUNNING is 0) is
allowed for any A. After a STOP the ingress still takes pin beats to the end
of its spectrum, and up to the cycle after its last pin beat p the late rule
above applies. From cycle p+2 s is 0, so an ARM is accepted for any A,
although INGRESS_RUNNING stays 1 until the last frame has left the ingress. A commit
that the run does not take is taken on spectrum A of the next run, including
A = 0, and an A inside the PFB warm-up also works because each unit switches
on the first frame it sees with a new count.

The ingress takes the commit in the cycle it decides spectrum A and pulses
``ingress_ctrl_commit_taken``. From the next cycle ``commit_armed`` is low,
COMMIT_TAKEN is set, and the new count is read from
``ingress_ctrl_config_count`` one cycle after the take. The commit then stays
pending until either ``filterbank_ctrl_config_count`` equals that count (the
filterbank is the last point that uses parameters), or the chain is idle
because the run ended before spectrum A reached the filterbank. The commit
completes in the cycle this holds. IRQ_STATUS.COMMIT_DONE, COMMIT_PENDING and
COMMIT_TAKEN show it from the next cycle.

The transient search loads its fields one cycle after the filterbank, while
the commit is still pending, so it works under the same set. A commit
restarts the search at spectrum A even when it changes no search field. The
search's run ends in the cycle in which the frame_start of spectrum A is at
the filterbank input, the held candidate is pushed two cycles later, and
buffers, baselines and warm-up begin again with spectrum A (Transient search
note, Run end).

On ring 0 the commit aborts the record whose dump is open when spectrum A
reaches the integrator, and the DMA counts it in STAT_DROPPED0 and in the
``drop_count`` of the next ring 0 record that completes after the abort.
Integrations whose block 0 dump
has not begun by A and whose last SK block has not been released are
incomplete and are discarded without a count. For L > M an integration whose
dump has not begun is never complete. For L = M the dump of the record with
base B begins in spectrum B + 2L, while the record is complete after
spectrum B + 31L/16. A commit with A from B + 31L/16 + 1 to B + 2L therefore
discards that complete record, and it is counted once in STAT_DROPPED0 and in
the ``drop_count`` of the next ring 0 record that completes after the loss,
as an aborted record is (Long integrator note, Dump and record). The record
before it, whose last dump pass ends just before A at the lower edge of the
window, completes and is published as usual. A STOP whose last spectrum is from
B + 31L/16 to B + 2L - 1 loses and counts the record in the same way.

While COMMIT_PENDING is set, every shadow write is refused and a further ARM
is refused. COMMIT_SPECTRUM may still be written, and it has no effect on the
pending commit.

A start needs the same protection, because the units load ``cfg`` when the
start's count first reaches them, and an ARM accepted before then would give
the start's spectra the armed values under the start's count. Let t be a cycle
in which ``ctrl_ingress_start`` is high. The chain is idle in cycle t, so the
ingress count c0 and the filterbank count f0 are stable. START_LOADING is set
from cycle t+1 and clears at the end of the first cycle c after t in which
either

* ``filterbank_ctrl_config_count`` differs from f0, because the filterbank has
  loaded the count of the first spectrum that leaves the PFB warm-up, or
* the chain is idle (CHAIN_BUSY and INGRESS_RUNNING both 0) and
  ``ingress_ctrl_config_count`` differs from c0, because the run ended before
  any of its spectra reached the filterbank.

The first frame of a run carries c0+1, also when a commit armed before the
start is taken on spectrum 0. A commit armed before the start with A from 1
to 3 is taken in the PFB warm-up, so the first spectrum that reaches the
filterbank carries c0+2. The flag therefore waits for the counts to move
rather than for c0+1.

STATUS.START_LOADING reads 0 from cycle c+1, and reset clears it. An ARM with
access cycle t, or with an access cycle from t+1 to c, is refused with PSLVERR
and changes nothing (no LATE_ARM, ``cfg`` unchanged, no commit armed). From
cycle c+1 an ARM follows the rules above. Shadow writes are not affected,
because ``cfg`` holds through the run and until the chain is idle. No
interrupt marks the end of START_LOADING, so software that commits soon after
a start polls STATUS until START_LOADING and COMMIT_PENDING are both 0. At
full size START_LOADING lasts about five frames after the start, so the
earliest spectrum that can be armed after a start is about 6.

A STOP write while the commit is armed and not taken cancels it:
``commit_armed`` falls in the next cycle, COMMIT_PENDING clears, and no
COMMIT_DONE is raised. A taken commit is never cancelled and completes as
described. If the take and the STOP write fall in the same cycle, the take
wins. ``cfg`` keeps the armed values after a cancel, and the next start
reloads it from the shadows, which could not change meanwhile.

PPS and time base
-----------------

Checker
~~~~~~~

With P = PPS_PERIOD and T = PPS_TOLERANCE, an edge is good when it comes
between P-T and P+T cycles, both included, after the reference point. The
reference point is the last accepted edge, or the last expected edge when
one was missing. T should stay below P/2.

* After reset, and after every PPS_PERIOD write, the checker is unlocked. The
  first edge becomes the reference. Each later edge that is not good becomes
  the new reference and starts the count again. If no edge comes by the
  reference plus P+T, the checker waits for a new first edge.
* The second consecutive good edge is the first accepted edge, and the
  checker is locked from then on. STATUS.PPS_LOCKED reads 1 from the cycle
  after that edge.
* Locked, a good edge is accepted and becomes the reference. An edge before
  P-T is doubled: it is counted, raises PPS_DOUBLED and is otherwise ignored.
  If no edge has come when the window ends (see below), the edge is missing.
  It is counted in that cycle and raises PPS_MISSING, and the reference
  moves to reference plus P, so the next edge is measured against the
  flywheel's expectation.
* P = 0 disables the checker. No edge is accepted or flagged, START_PPS is
  refused, and the time base runs free.

A locked checker never unlocks or relocks by itself. After a phase jump of
the pin by more than T (and less than P-T) every edge falls outside the
window, so each period brings one missing edge, decided at reference plus
P+T, and one doubled edge, decided in the edge's cycle. The checker stays
locked, and the time base keeps the old phase, one second per P cycles. The
host relocks on the new phase by writing PPS_PERIOD, even with its current
value. For a write with access cycle a the checker decides nothing in cycle
a: an edge in that cycle is ignored, and a window that ends in that cycle
counts no missing edge. STATUS.PPS_LOCKED is 0 from cycle a+1. The first
edge from cycle a+1 on becomes the reference, and the checker locks as it does after reset, so on a steady
pin the third edge is the first accepted. While the checker is unlocked, no
edge is missing, the PPS count holds and the sample offset keeps counting 8
samples per cycle.

A PPS_TOLERANCE write with access cycle a sets the window from cycle a+2 on,
locked or unlocked. A window ends in the first cycle at or past reference plus
P+T, with the T of that cycle. When a lowered T puts reference plus P+T
before cycle a+2, the window therefore ends in cycle a+2. A locked checker
decides the edge missing in that cycle, and an edge in that cycle is doubled,
because it comes before P-T of the moved reference. T does not enter the
flywheel, so the reference and the time base after a missing edge do not
depend on the cycle in which it is decided.

Time base
~~~~~~~~~

``ctrl_ingress_pps_count`` and ``ctrl_ingress_sample_offset`` give the time of
pin beat t in cycle t. The count starts at 0 after reset, and the offset is 0
for pin beat R+2 (see Reset) and counts 8 samples per cycle and wraps at 2^32.

* In the cycle of an accepted edge the count rises by one and the offset is 0
  (that pin beat starts the new second).
* For a missing edge the second is taken to have begun at the expected edge
  (the old reference plus P). In the cycle after the missing decision the
  count rises by one and the offset counts 8 samples per cycle from the
  expected edge, which is 8(T+1) for a decision at reference plus P+T, so the
  next expected edge is one period later.
* Doubled or unaccepted edges do not touch the time base.

PPS_COUNT reads the count of the access cycle.

Latch
~~~~~

In the cycle of each accepted edge the block latches the run position of that
cycle's pin beat. The position counts from the last start pulse: pin beat t+k
after a start pulse in cycle t is spectrum floor(k / (N/8)) at sample offset
8 (k mod N/8) within it.

=====================  =================================================================================================================
Register               Value latched at an accepted edge
=====================  =================================================================================================================
PPS_LATCH_SPECTRUM_LO  spectrum number, bits [31:0]
PPS_LATCH_SPECTRUM_HI  [15:0] spectrum number bits [47:32], [31] 1 when a run is active (a start pulse in this cycle, or RUN_ACTIVE set)
PPS_LATCH_OFFSET       sample offset within that spectrum
PPS_LATCH_COUNT        the new PPS count
=====================  =================================================================================================================

A read with access cycle t returns the latch of the last accepted edge
before cycle t, so the values of an edge read from the cycle after it. For a
start on PPS the latch reads spectrum 0, offset 0 and valid. The latch is
also taken at accepted edges while no run is active, with bit 31 clear.
Before the first start after reset the position counts as if a start pulse
had come in cycle R+2, the cycle in which the internal reset is released (see
Reset).

Table windows
-------------

Each window has an index register and a data register. A data access sends
one request on the table port with the window's table id, a tag, the index
and, for writes, PWDATA. With the access cycle a, the request is on the port
from cycle a+1 and is held until the addressed unit answers with done. With
done in cycle d the access completes in cycle d+1, with the unit's read data
and PSLVERR set if the unit set error. The request is low again from cycle
d+1.

Control broadcasts one request to every unit, and each unit answers on its
own response port. Both are packed structs of ``kfs_pkg``.

============================  =====  ====================================================
Field                         Width  Meaning
============================  =====  ====================================================
``kfs_table_req_t.valid``     1      a request is on the port, held until the access ends
``kfs_table_req_t.write``     1      1 for a write
``kfs_table_req_t.table_id``  2      ``kfs_table_id_e`` of the window
``kfs_table_req_t.tag``       4      ``TABLE_TAG_W`` bits, new for every request
``kfs_table_req_t.index``     20     window index
``kfs_table_req_t.wdata``     32     PWDATA of a write
``kfs_table_rsp_t.done``      1      one-cycle answer to the request on the port
``kfs_table_rsp_t.error``     1      the unit refuses the access, valid with done
``kfs_table_rsp_t.tag``       4      tag of the request that done answers
``kfs_table_rsp_t.rdata``     32     read data, valid with done
============================  =====  ====================================================

The tag rises by one, modulo 16, with every request, whatever the window, and
the first request after reset carries tag 1. A unit returns the tag of the
request it answers, and it answers only the request on the port, in a cycle
in which that request is still valid. Control takes a done only
when its tag equals the tag of the request on the port. A done with another
tag is ignored, and the access goes on waiting.

Control bounds the wait. If no done with the access's tag comes in cycles a+1
to a+64, control drops the request in cycle a+65 and completes the access in
that cycle with PSLVERR and read data 0. A table access thus completes in
cycle a+65 at the latest, running, stopped or just after reset. For an access
that is already waiting when the internal reset is released, a is R+3 (see
Reset). Each unit answers within a fixed number of cycles in every state.
The unit notes give each bound and the formal table job proves it, so the
wait bound is reached only when a unit fails to answer.
A done with the access's tag in cycle a+64 still completes the access
normally. A write that ends with the timeout may or may not have taken
effect in the unit.

No unit answers after its access has timed out, because every answer comes
within the unit's bound. A done that came that late would carry the old
access's tag, which the next 15 requests ignore but the 16th would not.

After an access without error the index rises by one, so a table can be
streamed. A refused or timed-out access leaves the index.

===============  ============  ====================================================
Window           Table id      Index and data
===============  ============  ====================================================
PFB_COEF         PFB_COEF      coefficient n of h[n], 0 to 2N-1, of the stored half;
                               18-bit two's complement in [17:0]; staging, order
                               and refusal while running in the Polyphase FIR note
FB_GAIN          FB_GAIN       output channel; gain and offset layout and the
                               write rule in the Filterbank note
HISTOGRAM        HISTOGRAM     pol*256 + bin, 32-bit count, read only, see
                               the Sample ingress note
SEARCH_CURVE     SEARCH_CURVE  output channel o, 0 to N/32-1, 16-bit delay u(o)
                               in [15:0]; written only while the chain is stopped
                               and idle, see the Transient search note
===============  ============  ====================================================

Record formats
--------------

A record in host memory is the 128-byte header followed by the payload, the
whole rounded up to 16 bytes. Word w of the header is bytes 4w to 4w+3, little
endian, so word 0 is bits [31:0] of ``kfs_header_t``. Ring 0 carries
integrator records (type 0), ring 1 filterbank records (type 1).

====  =======  ==========================  ================================================================  =========
Word  Bits     Field                       Meaning                                                           Filled by
====  =======  ==========================  ================================================================  =========
0     [7:0]    ``record_type``             0 integrator, 1 filterbank                                        DMA
0     [15:8]   ``version``                 1                                                                 DMA
0     [31:16]  ``magic``                   0x4B46                                                            DMA
1     [31:0]   ``length``                  bytes with the header                                             DMA
2     [31:0]   ``first_spectrum_lo``       first spectrum, bits [31:0]                                       source
3     [15:0]   ``first_spectrum_hi``       first spectrum, bits [47:32]                                      source
3     [16]     ``flags.diode_on``          diode state at the first spectrum                                 source
3     [17]     ``flags.zero_filled``       any zero-filled spectrum                                          source
3     [18]     ``flags.diode_transition``  any diode transition spectrum                                     source
3     [19]     ``flags.fft_overflow``      any FFT overflow                                                  source
3     [20]     ``flags.saturation``        any Stokes saturation                                             source
3     [21]     ``flags.restart``           first record after a start or commit                              source
3     [31:22]  reserved                    0                                                                 source
4     [31:0]   ``pps_count``               PPS count of the first spectrum                                   source
5     [31:0]   ``sample_offset``           sample offset of the first spectrum                               source
6     [15:0]   ``config_count``            parameter set of the record                                       source
6     [31:16]  ``format``                  filterbank format, 0 for ring 0                                   source
7     [31:0]   ``drop_count``              records of this ring dropped since its previous published record  DMA
8     [31:0]   ``overflow_spectra``        spectra with FFT overflow                                         source
9     [31:0]   ``saturation_count``        Stokes saturations                                                source
10    [31:0]   ``flagged_blocks``          channel SK blocks flagged                                         source
11    [31:0]   ``blanked_blocks``          SK blocks blanked, all channel blocks                             source
12    [31:0]   ``spectra``                 L (ring 0) or S (ring 1)                                          source
13    [31:0]   ``masked_channels``         masked channels, 0 for ring 0                                     source
14    [31:0]   ``reserved_14``             ring 0 S2 saturations, ring 1 zero                                source
15    [31:0]   ``reserved_15``             0                                                                 source
16+c  [16:0]   ``block_word[c]``           diode-on spectra, channel block c                                 source
16+c  [31:17]  ``block_word[c]``           blanked SK blocks, channel block c                                source
====  =======  ==========================  ================================================================  =========

The source is the integrator for ring 0 and the filterbank for ring 1. The
exact value of each source field is in the Long integrator note and
the Filterbank note, and the Output DMA note gives the drop count rule.

Ring 0 payload. Each beat carries four channels of ``kfs_dump_channel_t`` in
memory order from the LSB, so the payload is 18 bytes per channel, channel 0
first: XX, YY, Re XY and Im XY as 32-bit little-endian words, then the 16-bit
flag count. Re XY and Im XY are two's complement. A record holds all N/2
channels of one integration.

Ring 1 payload. 128-bit beats, byte 0 in bits [7:0], concatenated. The packing
of output channels and the padding of the last beat are in
the Filterbank note.

Reset
-----

The block has one reset domain. ``rst_n`` resets everything asynchronously,
and the block uses its synchronized copy, which rises on the second clock edge
after ``rst_n`` rises. With ``rst_n`` high from cycle R:

* the internal reset is released in cycle R+2,
* PREADY is low in every cycle before R+3, so an access started in cycle R or
  later completes in cycle R+3 at the earliest, and a write in that access is
  kept,
* AWVALID and WVALID are low and ADC beats are ignored until the internal
  reset is released.

After reset the block is stopped, both rings are disabled, no commit is
pending, the PPS checker is unlocked, the candidate queue is empty, and every
register holds the value given above. A reset in mid-traffic ends the run at
once. Frames in flight and records not yet published are abandoned (the host
sees no partial record because head only moves past published records), table
requests are dropped, and an APB access in progress is lost and must be
repeated. RAM contents are never relied on after reset.

Requests that meet
------------------

=========================================  =========================================================
Case                                       Outcome
=========================================  =========================================================
Table access while the chain runs          decided by the unit (PFB refuses while running, the
                                           filterbank while enabled, the histogram while a program
                                           runs, the search curve writes unless the chain is
                                           stopped and idle); a refusal gives PSLVERR and no change
SEARCH_CURVE write while the chain is not  refused with PSLVERR, curve and index unchanged
stopped and idle
SEARCH_CURVE_COUNT write while the chain   refused with PSLVERR, count unchanged
is not stopped and idle
SEARCH_CURVE read while the search walks   answered within the curve's bound, because the search
or scans the curve                         reads the curve RAM on alternate cycles at most
FB_GAIN, PFB_COEF or HISTOGRAM access      as without the search, because the search uses only the
while the search runs                      accumulator and its own arrays
Candidate push and a pop (CANDIDATE_DATA3  the pop comes first and the push is accepted: a full
read) in one cycle                         queue stays at 64 and drops nothing, an empty queue
                                           returns 0 to the read and holds the new entry
Read of CANDIDATE_DATA0 to 3 with the      returns 0, pops nothing, no error
queue empty
Candidate push into a full queue with no   entry dropped, STAT_CANDIDATES_DROPPED adds 1, no
pop in that cycle                          IRQ_STATUS.CANDIDATE, the queue unchanged
Candidate read begun with the queue empty  CANDIDATE_DATA0 returns 0, the later reads return
and a push before its CANDIDATE_DATA3      words 1 to 3 of the new entry, and the CANDIDATE_DATA3
read                                       read pops it. The host rule of Transient search
                                           avoids this.
STOP, commit or broken frame during a      the walk and its time sample are abandoned, the held
search walk                                candidate is pushed two cycles after the run end
STOP or commit right after the last        the search merges the record's result and pushes
spectrum of a record (every one at S = 1)  at most one candidate per cycle (Transient search
                                           note, Run end)
Commit that changes no search field        the search restarts at A and warms up again
Reset with candidates queued               the queue is emptied, nothing is counted
Shadow write while a commit is pending     refused with PSLVERR, shadow unchanged
Shadow write during a run, none pending    accepted, reaches ``cfg`` at the next ARM or start
ARM in the cycle the ingress decides A     late (the ingress decides A in a cycle where
                                           ``ingress_ctrl_spectrum`` already exceeds A); an ARM
                                           one cycle earlier is taken on spectrum A
ARM while a commit is pending              refused with PSLVERR
ARM in the start pulse cycle or while      refused with PSLVERR, nothing changes
START_LOADING is set
Host tail write against the DMA's head     independent registers; the DMA applies the new tail
update                                     as the Output DMA note states, order is free
STOP against an untaken commit             commit cancelled
STOP against a taken commit                commit completes when A reaches the filterbank or the
                                           chain is idle
STOP in the cycle the commit is taken      take wins, commit completes
STOP against an open record                the record is aborted and dropped whole by the DMA
STOP or commit against a complete ring 0   with L = M, the record is lost and counted once in
record whose dump has not begun            STAT_DROPPED0 and the next completed ring 0 header
START while draining                       held (START_PENDING) until the chain is idle, which
                                           is at most B cycles after the STOP's access cycle
                                           (see Stop)
START while running                        refused with PSLVERR
START_PPS and an accepted edge with the    edge skipped, the start waits for the next accepted edge
chain busy
START_PPS in the cycle of an accepted      edge too early, the start waits for the next accepted
edge                                       edge
STOP in the cycle of the accepted edge     STOP wins, no start pulse, STATUS bits 0 to 2 clear
that would start a waiting run
Table access that no unit answers          PSLVERR in cycle a+65, index unchanged
Table answer after its access timed out,   ignored, because its tag is not the current one; the
during a later access                      access waits for its own answer or fails in a+65
Write response that breaks AXI4: no burst  protocol error of the slave; the DMA halts until
waiting, before its burst's AW or WLAST    reset (Output DMA note, Protocol error and halt):
handshake, BID not 0, or BRESP EXOKAY      one count in STAT_AXI_ERRORS and IRQ_STATUS.AXI_ERROR,
                                           STATUS.AXI_HALTED from the next cycle, nothing
                                           published again, every unpublished and later record
                                           dropped and counted once
Write response after a halt                taken (BREADY high) and ignored, no count
Protocol error during AXI error recovery   halts as above; records the recovery discards are
                                           counted once, and recovery never resumes
AW presented when an error response or a   held until its handshake and its data sent;
protocol error comes                       recovery waits for it
Ring disable and enable while halted       no effect on the halt; every record is dropped
RINGr_IRQ_COUNT or RINGr_IRQ_TIMEOUT       applied from cycle a+2 to the records already
written while records wait for their       counted; a limit already reached pulses
interrupt                                  ``dma_ctrl_irq[r]`` in cycle a+3 (see Rings)
PPS phase jump against a locked checker    the checker stays locked, flags one missing and one
                                           doubled edge per period and relocks only after a
                                           PPS_PERIOD write (see Checker)
W1C against an event on the same bit       event wins, the bit stays set
STATS_CLEAR against an event               counter restarts at that cycle's increment
Base or size write with the ring enabled   refused with PSLVERR
Base or size write with the ring           accepted; held records finish at the old base and
disabled and records still held            size, and the new values act from the next ring start
                                           (Output DMA note, Ring start)
PPS_TOLERANCE lowered so that reference    the window ends in cycle a+2, where a locked checker
plus P+T lies before cycle a+2             decides the edge missing (see Checker)
=========================================  =========================================================
