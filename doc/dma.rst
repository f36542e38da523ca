Output DMA (kfs_dma)
====================

The DMA moves two record streams into two host ring buffers over the AXI4
write channels. Ring 0 takes the integrator records and ring 1 the filterbank
records. Each stream has its own SRAM FIFO, so the pipeline never waits on the
bus. A record is either published whole or dropped whole and counted.

We count ring space in 16-byte words, the width of one AXI beat. Every address,
length and pointer below that is given in bytes is a multiple of 16 unless
stated otherwise.

Ports
-----

============================  =========  =====================================================
Port                          Direction  Meaning
============================  =========  =====================================================
``ring[r]``                   in         ring settings from control (``kfs_ring_cfg_t``)
``integrator_dma_ctrl``       in         ring 0 record control (``kfs_record_ctrl_t``)
``integrator_dma_data``       in         ring 0 beat, 72 bytes (``kfs_dump_data_t``)
``integrator_dma_header``     in         ring 0 header, sampled on ``record_end``
``filterbank_dma_ctrl``       in         ring 1 record control
``filterbank_dma_data``       in         ring 1 beat, 16 bytes
``filterbank_dma_header``     in         ring 1 header, sampled on ``record_end``
``dma_ctrl_head[r]``          out        head byte offset of ring r
``dma_ctrl_irq[r]``           out        one-cycle interrupt request of ring r
``dma_ctrl_published_event``  out        one-cycle pulse per published record, per ring
``dma_ctrl_dropped_event``    out        one-cycle pulse per dropped record, per ring
``dma_ctrl_axi_error_event``  out        one-cycle pulse per error response or protocol error
``dma_ctrl_axi_halted``       out        high from the cycle after a protocol error until reset
``m_axi_aw*``, ``m_axi_w*``   out/in     AXI4 write address and data channels
``m_axi_b*``                  in/out     AXI4 write response channel
============================  =========  =====================================================

Rings
-----

A ring occupies ``size`` bytes from ``base``. The base is 4 KB aligned and the
size is a multiple of 4 KB, at least 4 KB. Both are changed by the host only
while the ring is disabled. Two offsets, counted in bytes from the base,
describe the contents:

* head, written by the DMA (``dma_ctrl_head``), is the offset at which the
  next record will start. Every byte from tail up to head belongs to published
  records.
* tail, written by the host, is the first byte the host has not consumed. The
  host moves tail forward by whole records. Bits [3:0] of tail are ignored and
  tail must be below size.

The ring is empty when head equals tail. Offsets advance modulo the size, so a
record that reaches the ring end continues at offset 0. A record occupies
``W = ceil(length / 16)`` words from its start, contiguous modulo the size, and
the next record starts right after it. The header is always at the record
start, so it can also be split by the ring end. Nothing is padded at the ring
end.

Internally the DMA keeps a reserve offset R, the end of the last admitted
record. R equals head when no record is admitted and unpublished. The free
space in words is

.. math::

   F = (T - R - 1) \bmod S

where T, R and S are tail, reserve offset and size in words. One word is kept
unused so that a full ring never looks empty, so an idle ring with head equal
to tail offers ``S - 1`` words.

Ring start
~~~~~~~~~~

A ring is *active* from the first cycle in which its ``enable`` is set while
the DMA holds none of its records. On that cycle head and R are loaded from
tail, so the ring starts empty at the host's tail. For an enable write with
access cycle a, a ring that holds no records, outside an AXI error recovery,
reads head equal to tail from cycle a+3. The ring stops being active as soon
as ``enable`` is cleared. Records already admitted when ``enable`` is
cleared carry on and are published normally, and head keeps moving for them.
If ``enable`` is set again before those records are gone, the ring becomes
active once they are, and head and R are loaded from tail at that point. After
reset head is 0 and both rings are inactive.

The DMA keeps its own copy of ``base`` and ``size``, which every burst
address, wrap and free-space sum uses. In every cycle in which the ring is
inactive and holds no record, the copy takes the values on ``ring[r]`` and
holds them from the next cycle. A base or size write with access cycle a
reaches the copy of a ring that holds no record in cycle a+2. Records held
when base or size are written are finished and published at the old base and
size, and the new values act from the next ring start, also when ``enable``
is set again before the held records are gone. Until that start head keeps
its old offset, which may lie beyond a new, smaller size.

Admission
---------

The decision is taken on a record's ``record_start`` beat, from the length
sampled on that beat. The record is admitted when all of these hold:

* the ring is active, no AXI error recovery is in progress, and the ring is
  not in the three cycles in which a ring start or a recovery reloads R and F,
* fewer than 16 records of the ring are admitted and not yet published or
  dropped,
* the length is more than 128 bytes, so the record has at least one payload
  word,
* ``W <= F``.

An admitted record reserves its W words at once, so R moves to the record's
end, and later records are checked against the space left. A record that fails
any condition is dropped whole. Its beats are discarded and it is counted once.

F follows tail writes and released reservations with a delay of up to five
cycles. A record start in that window sees the smaller, older value of F, so
the delay can only refuse a record, never overfill the ring.

Input beats
~~~~~~~~~~~

A valid beat without an open record and without ``record_start`` is ignored.
``abort`` ends the open record on the cycle it is asserted, and the data of
that cycle is discarded. A ``record_start`` beat while a record is open
aborts the open record and is dropped itself, so both records are counted,
whether or not it carries ``abort``. A ``record_start`` beat with ``abort``
and no record open is dropped and counted once. The integrator sends such a beat for a
complete record that a restart or a stop discards before its dump begins.
Sources are expected to leave at least one cycle between an abort and the
next record.

Payload and FIFOs
-----------------

The payload is the concatenation of the beats, byte 0 in bits [7:0] of the
first beat. Payload word k holds payload bytes 16k to 16k+15 and is written at
record offset 128 + 16k. A ring 0 beat is 72 bytes, so two beats make nine
words. When a ring 0 record ends after an odd number of beats, its last word
holds 8 payload bytes and 8 zero bytes.

The record must carry exactly ``W - 8`` payload words. A beat that would go
past that count, or a ``record_end`` that leaves it short, aborts the record.

Each stream has its own FIFO of 16-byte words. Both are built from two-port
SRAM (``kfs_ram_1r1w``), so the input side writes and the AXI side reads on
every cycle without conflict.

=====  ===========================  ============================================
Ring   Words                        Organization
=====  ===========================  ============================================
0      ``max(5N/128, 64)``          8 banks of 128-bit words, word k in bank
                                    k mod 8, row k div 8. A 72-byte beat gives
                                    4 or 5 words, which land in distinct banks,
                                    and the AXI side reads one bank per cycle.
1      ``max(N/128, 128)``          one bank of 128-bit words
=====  ===========================  ============================================

At LOG2_POINTS 17 this is 80 KB and 16 KB. The ring 0 FIFO holds one
channel-block dump (``9N/16`` bytes) with ``N/16`` bytes to spare, because the
integrator delivers a dump at 72 bytes per cycle and the bus takes at most 16.
The floors keep at least four full bursts at the smallest sizes.

A beat whose words do not fit in the FIFO aborts its record (FIFO overflow).
Words are freed as their W beats are sent, not when the response returns,
because a record that fails on the bus is discarded rather than sent again.

Aborted records
~~~~~~~~~~~~~~~

A record ends aborted on source ``abort``, on FIFO overflow, on a length
mismatch, on a ``record_start`` while it is open, and when no header slot is
free at its ``record_end`` (two headers per ring wait for the bus). An aborted
record is dropped and counted. Words of it that are already in the FIFO are
still written to the ring, because its bursts may already be on the bus, but
they land in space that is no longer reserved and that the host does not own.
R moves back to the aborted record's start, so the next record takes its
place, and its header is never written. Write order on one AXI ID keeps the
later record's data after the aborted one's.

Header
------

The source's ``kfs_header_t`` is sampled on the ``record_end`` beat. The DMA
replaces these fields and keeps the rest as given:

==================  ===========================================================
Field               Value
==================  ===========================================================
``record_type``     0 on ring 0, 1 on ring 1
``version``         1
``magic``           ``16'h4B46``
``length``          the length sampled on ``record_start``, zero-extended
``drop_count``      records of this ring dropped since the previous record of
                    this ring whose header was taken, see below
==================  ===========================================================

Each ring has a drop counter. Every dropped record adds one. When an admitted
record completes, its header takes the counter value and the counter restarts
from zero. When an AXI error discards a record whose header was taken, the
counter gets back that header's count plus one for the record itself. So the
drop counts of the published headers plus the counter always add up to the
number of dropped records of the ring. The counter is not cleared when a ring
stops.

The header is written as its own bursts after every payload burst of the
record, into the first 128 bytes of the record's space (8 words, word 0 is
bits [127:0] of the header).

AXI write master
----------------

=================  ========================================================
Signal             Value
=================  ========================================================
``m_axi_awid``     0
``m_axi_awlen``    burst beats minus 1, 0 to 15
``m_axi_awsize``   4 (16 bytes)
``m_axi_awburst``  1 (INCR)
``m_axi_awlock``   0
``m_axi_awcache``  ``4'b0010`` (normal, non-cacheable, non-bufferable)
``m_axi_awprot``   ``3'b010`` (unprivileged, non-secure, data)
``m_axi_awqos``    0
``m_axi_wstrb``    all ones
``m_axi_bready``   0 during reset and in the first cycle after it, then 1
=================  ========================================================

The non-bufferable cache attribute makes the response come from the memory
itself, which publication relies on.

Bursts are cut from each record's words in order, payload first and the header
last. A burst starts at the current word and takes the smallest of 16 words,
the words left in the payload or header, and the words left before the next
4 KB boundary of the ring offset. Because the base is 4 KB aligned and the
size is a multiple of 4 KB, the ring end is such a boundary too, and the next
burst restarts at offset 0. A payload burst is offered only when all of its
words are in the FIFO, and a header burst only once the record has ended. The
last payload burst of an aborted record takes the words the FIFO has for it.

The two rings offer bursts to one arbiter, which grants round-robin at burst
granularity. At most 32 bursts are outstanding (AW accepted, B not yet
received). An AW is issued only while fewer than three accepted bursts have
write data beyond the next eight W beats. Without this limit a ring with a full
FIFO would take every outstanding slot within a few cycles, and the other ring
would wait a whole response latency for its next burst. Write data for a burst
are sent only after its AW handshake, in AW order, with ``m_axi_wlast`` on beat
``awlen``. Responses return in AW order because one ID is used, and every
response is checked against the burst it answers (see Write responses).

Publication
-----------

A record is published when the response to its last header burst returns
OKAY. Every earlier response of the record has returned OKAY by then, because
any error response starts recovery first. With the B handshake of its last
header burst in cycle b, head reads the record's end and
``dma_ctrl_published_event[r]`` pulses once, in cycle b+1. Records of a ring
publish in order.

An aborted record keeps its slot until the publish pointer passes it, and the
pointer passes one aborted slot per cycle without a publication. Aborted
records without any burst can therefore still be ahead of a record whose last
response arrives. A publication takes the oldest issued slot that is not
aborted and frees the aborted slots before it in the same cycle.

Write responses
---------------

Every accepted burst (AW handshake done) waits for exactly one response. A B
handshake in cycle t is matched to the oldest accepted burst that has no
response yet, and a burst whose AW handshake is in cycle t itself counts as
accepted. The response is legal when all of these hold:

* such a burst exists,
* that burst's AW handshake and its WLAST handshake both came in cycles
  before t, because AXI4 lets a slave raise BVALID only after both,
* ``m_axi_bid`` is 0, the only AWID used,
* ``m_axi_bresp`` is OKAY (0), SLVERR (2) or DECERR (3).

A legal OKAY answers its burst, and on a record's last header burst it
publishes the record. A legal SLVERR or DECERR answers its burst and is an
error response (see AXI error). Every other response is a protocol error of
the slave (see Protocol error and halt). EXOKAY is one of them, because it
answers only an exclusive access and AWLOCK is 0.

AXI error
---------

With an error response in cycle t, for either ring, the DMA:

1. pulses ``dma_ctrl_axi_error_event`` in cycle t+1, once for every error
   response, also for one that comes during recovery,
2. takes no burst from the rings from cycle t+1, holds a presented AW until
   its handshake, sends the write data of every accepted burst (the presented
   one included, once accepted), and waits until each of them has its
   response,
3. aborts the record open at each stream's input in cycle t+1 and refuses
   every record that starts during recovery,
4. discards every admitted, unpublished record of both rings, one per cycle,
5. empties both FIFOs and header slots, moves R back to head and recomputes F,
6. resumes with the next record start.

A burst taken from a ring in cycle t is presented from cycle t+1 and is
carried like any presented AW. AXI4 requires a presented AW to stay until its
handshake, so recovery never withdraws one and does not end while AWVALID is
high.

The steps have these cycles. Let d be the first cycle after t in which
AWVALID is low and every burst whose AW handshake came before d has had its
WLAST handshake and its response before d. The FIFOs and header slots are
emptied in cycle d+1. From cycle d+2 each ring passes the record slots it
holds in order, one per cycle, so with m the larger number of slots held by
a ring, the discards end in cycle d+1+m. The slots held are every record
admitted and not yet published or passed over, aborted ones included. Both
rings then reload R and F, and a record whose start beat reaches the input in
cycle d+8+m or later is admitted again under the usual rules.

Records published before cycle t stay published. From cycle t on, no record
is published until recovery ends, even if the responses to its own bursts
are OKAY, so every record that was unpublished at the error is discarded.
Each lost record is counted as dropped exactly once:

* the record open in cycle t+1, in the cycle it is aborted (t+1),
* a record refused during recovery, in the cycle after its start beat,
* an admitted record that had ended before the error, in the cycle its slot
  is discarded. A slot already aborted (by the source, a FIFO overflow, a
  length mismatch or step 3) was counted then and is passed over without a
  count.

A record is open in cycle t+1 when its start beat reached the input before
cycle t and its end beat did not, so a record whose end beat comes in cycle t
is aborted and one whose end beat came in cycle t-1 is discarded later.

The host sees the error through the event, which control counts and turns
into an interrupt.

Protocol error and halt
-----------------------

After a protocol error the response stream can no longer be trusted. The DMA
cannot tell an early response from a stray one whose real twin is still to
come, so any later match could credit a response to the wrong burst and
publish a record before its last words are written. The DMA therefore halts
until reset. With the protocol error's B handshake in cycle t:

* ``dma_ctrl_axi_error_event`` pulses once, in cycle t+1, and
  ``dma_ctrl_axi_halted`` is high from cycle t+1 until reset,
* the response answers no burst, and from cycle t on no response lowers the
  count of bursts waiting, so the count is exact up to the halt and never
  goes below zero,
* from cycle t+1 no burst is taken from the rings, so AWVALID rises in
  cycle t+1 at the latest (for a burst taken in cycle t). A presented AW is
  held until its handshake, and the write data of every accepted burst is
  sent in order, so the W channel ends on a WLAST,
* BREADY stays high, and every later response is taken and ignored. It
  answers no burst, publishes nothing and gives no event,
* no record is published from cycle t on, and head never moves again,
* every record of either ring that was not published before cycle t is
  dropped, and so is every record that starts later,
* ring disable and enable do not end the halt. Only reset does.

The drops follow the steps of the AXI error recovery, and each record is
counted once, at the same step and cycle as there:

1. the record open at each stream's input in cycle t+1 is aborted in that
   cycle,
2. every record whose start beat reaches the input in cycle t or later is
   refused in the cycle after its start beat,
3. let d be the first cycle after t in which AWVALID is low and every burst
   whose AW handshake came before d has had its WLAST handshake before d.
   Responses are not waited for. The FIFOs and header slots are emptied in
   cycle d+1, and from cycle d+2 each ring passes its held slots in order,
   one per cycle, and counts every slot that is not already aborted,
4. both rings then reload R and F and go on refusing every record.

If the slave never takes a presented AW, d never comes and the records of
step 3 stay held, neither published nor counted.

A protocol error during the recovery from an error response halts the DMA
the same way. If it comes before that recovery's FIFOs are emptied, d is the
first cycle that meets the condition of the recovery, or the first cycle
after the protocol error that meets the condition of step 3, whichever comes
first. If it comes in the cycle in which they are emptied or later, the
recovery's discards are those of step 3, and recovery never resumes. Only the protocol error gives an
event of its own. Error responses before it each gave theirs, and none after
it does.

Records published before cycle t keep their interrupt requests, so a count
or timeout reached after the halt still pulses ``dma_ctrl_irq[r]``.

One case stays undetected. A slave that answers one burst twice, while a
later burst has already had its WLAST handshake in an earlier cycle, gives a
duplicate that is taken as the later burst's legal response, because
responses on one AXI ID carry no name. Every following response is then
matched one burst early until one is illegal (at the latest one that finds no
burst waiting), and a record published in that window may be published
before its last words are written. No AXI4 master with one ID can tell these
cases apart.

Interrupt coalescing
--------------------

Each ring counts the records published since its last request. A record
enters the count in the cycle of its ``dma_ctrl_published_event`` pulse. A
one-cycle pulse on ``dma_ctrl_irq[r]`` is raised when that count reaches
``max(irq_count, 1)``, or when ``irq_timeout`` is not zero and ``irq_timeout``
cycles have passed since the first record the count holds. The pulse comes one
cycle after the condition, and the count and timer restart then. A record whose
event pulse falls in the cycle of the interrupt pulse starts the next count.

The timer of a count reads 0 in the cycle of the ``dma_ctrl_published_event``
pulse of its first record and rises by one per cycle, whether or not a timeout
is set. It wraps at 2^32. With first record f and timeout T, the condition
holds from cycle f+T and the pulse is in cycle f+T+1.

The DMA keeps a copy of ``irq_count`` and ``irq_timeout`` that follows
``ring[r]`` one cycle later, and the condition is evaluated on that copy in
every cycle, also for records already counted. A new value on ``ring[r]`` from
cycle w acts from cycle w+1, and neither the count nor its timer restarts. So
a count lowered to the number of records waiting or below (0 acts as 1), or a
timeout lowered to the timer's value in cycle w+1 or below, gives a pulse in
cycle w+2 while at least one record waits. A raised count or timeout leaves
the records waiting for the new limit, and a timeout written 0 leaves them for
the count alone.

Events
------

``dma_ctrl_published_event[r]`` pulses once per published record, in the cycle
in which head first shows the record's end. Dropped records are queued in a
small counter and leave as one pulse per cycle on
``dma_ctrl_dropped_event[r]``, because an error can discard several records at
once. A drop counted in cycle c enters the queue at the end of c, and the queue
gives a pulse in every cycle from c+2 while it holds drops, so a drop counted
with the queue empty pulses in c+2. A refused or aborted record is counted in
the cycle after the beat that decides it, because the input is registered once.
Every record that begins on a stream is either published or dropped, exactly
once, except the held records of a halt whose AW is never taken (see Protocol
error and halt).

Reset
-----

Reset abandons every record that is not yet published, and clears the FIFOs,
the outstanding count, the drop counters, head and a halt. The AXI port
shares this reset with the interconnect, so the slave restarts with no burst
of the DMA outstanding. While the internal reset is
asserted ``m_axi_awvalid`` and ``m_axi_wvalid`` are low, because they come
straight from reset flops. After reset both rings are inactive until the host
enables them.

Verification
------------

The unit testbench (``dv/unit/dma/run.sh``) drives both streams with records
from its own generator, each carrying a serial number in
``first_spectrum_lo``. An AXI4 memory slave holds AWREADY and WREADY low on
40% of cycles at random and answers each burst in order, 0 to 768 cycles after
its last beat. A host model follows head, checks every published record word
by word against the generator (header fields filled by the DMA included), and
writes tail. The slave also flags any write into published, unconsumed bytes.
Every test checks that the records sent equal the records published plus the
dropped events, that each header's ``drop_count`` equals the serial gap to
the previous published record of its ring, and that every accepted burst sent
all its write data. A case that halts the DMA takes the halt cycle t from the
B handshake of the response its slave broke, and checks the halt flag from
t+1, the last error event in t+1, no publication from t on, no AWVALID raised
after t+1, and a drop pulse three cycles after the start beat of every record
that starts 1,000 cycles or more after t. The bound checker
(``kfs_dma_checker``) runs in every test.

====================  ==========================================================
Test                  What it adds
====================  ==========================================================
``random``            moderate random traffic on both rings, 16 KB and 8 KB
                      rings, so records wrap and bursts split at 4 KB and at the
                      ring end; no drop allowed
``overload``          more traffic than the bus carries; drops are required
``ring_full``         the host holds tail for 60,000 cycles, so both rings stay
                      full across many records, then frees them
``fifo_overflow``     AWREADY held low for 10,000 cycles while long records
                      arrive at full beat rate
``source_abort``      30% of records aborted by the source at a random beat
``refused_start``     lone start beats with ``abort`` on both rings, with room,
                      on a full ring, on a disabled ring, right after
                      ``record_end`` and inside an open or a refused record;
                      every drop pulse is checked to its cycle and no data of
                      the beat may reach memory
``axi_error``         two SLVERR responses, each on a burst accepted with 32
                      bursts outstanding from both rings
``reset``             reset in mid-traffic, AXI valids checked low during reset
                      and in the first cycle after it, then both rings restarted
``stray_response``    two OKAY responses while no burst is outstanding, with
                      AWREADY low in their cycle; the first halts the DMA, the
                      second is ignored
``aw_cycle``          an OKAY in the cycle of the AW handshake of the only
                      burst, which halts the DMA; the burst's data is still
                      sent
``wlast_cycle``       an OKAY in the cycle of the WLAST handshake of the only
                      burst waiting, which halts the DMA
``before_wlast``      an OKAY while the only burst waiting has its WLAST still
                      to send, which halts the DMA
``exokay``            EXOKAY on a burst at its legal time, which halts the DMA
``bid``               BID 1 on a burst at its legal time, which halts the DMA
``recovery_fault``    an EXOKAY while the recovery from a SLVERR at 32 bursts
                      outstanding waits for its responses
``presented_error``   a SLVERR while an AW is presented and AWREADY stays low
                      for 300 cycles; the AW is taken, its data sent and its
                      response awaited before any new AW
``presented_halt``    as ``presented_error`` with EXOKAY, which halts the DMA
                      with the AW presented
``irq_settings``      records wait under a count of 1000 and no timeout, then the
                      count is lowered, the timeout lowered and raised, the count
                      raised and written 0; every pulse is checked to its cycle
``geometry_held``     ring 1 records wait behind a low AWREADY, the first of
                      them across the end of the 64 KB ring, while the host
                      disables the ring and writes a new base, size and tail;
                      they must be published in the old ring, and the ring
                      must start at the new tail in the new ring
``geometry_early``    as ``geometry_held``, with enable set again before
                      AWREADY is released, so the ring start waits for the
                      held records
``size_below_head``   ring 0 restarted at tail 0xC000 of 64 KB publishes
                      records, then, disabled and idle, takes a size of
                      0xA000, below head, and a new tail; it must start at
                      that tail and wrap at the new end
``throughput``        LOG2_POINTS 14, ring 1 at 4 bytes per cycle and ring 0
                      integrator dumps at L = 64, with 40% ready-low and late
                      responses; no drop allowed
====================  ==========================================================

The run on fixed seeds gives these results (LOG2_POINTS 10 unless stated).

=================================  ==================  ================  ===========
Test and seed                      Published (0 / 1)   Dropped (0 / 1)   Outstanding
=================================  ==================  ================  ===========
``random`` 1                       60 / 120            0 / 0             up to 16
``axi_error`` 8                    64 / 130            236 / 470         32 at both errors
``stray_response`` 14              4 / 7               36 / 73           0 at both responses
``throughput`` 10, LOG2_POINTS 14  2 / 128             0 / 0             up to 32
=================================  ==================  ================  ===========

The ``axi_error`` load exceeds what the bus carries, so that 32 bursts are
outstanding when the errors are injected, and most of its drops are FIFO
overflows.

The formal jobs in ``formal/dma`` prove outstanding-write tracking and
record atomicity with a free AXI slave and free sources. Their harnesses,
properties, depths and results are in Formal proofs, section DMA harnesses.
The same rules are concurrent assertions in the checker.

Timing
------

Pointer arithmetic is 28 bits wide in words, and the 64-bit AW address is
formed over two register stages, low half first. RAM outputs are registered
before the bank select. The free-space register is the only loop that admits a
record in one cycle. The decision is one 28-bit compare, and the update adds
the pending credit in the same three-operand sum. The response check reads
two registered flags (a burst waits for a response, and the oldest such burst
has had its WLAST handshake) and compares BID and BRESP, so no pointer or
count is compared in the response cycle.
