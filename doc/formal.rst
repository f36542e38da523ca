Formal proofs
=============

We prove the control unit's shadow-register commit and APB progress with
SymbiYosys, and the DMA's record atomicity and outstanding-write tracking in
jobs of their own. For the transient search we prove that the accumulator
overlay leaves the filterbank's accesses and records as they are without it,
and that the candidate queue loses, duplicates and reorders nothing. ``formal/run.sh`` runs every ``formal/*/*.sby`` job,
keeps the work directories in ``build/formal/`` and exits non-zero unless
every task ends as its job expects (PASS, or FAIL for a task marked ``expect
fail``). A task that is undecided or runs past its time limit is a failure.

Jobs
----

========================  ==========  ======================  ==========  ===========  ==================
Job and task              Engine      Kind                    Depth       Time         Result
========================  ==========  ======================  ==========  ===========  ==================
ctrl ``prove``            abc pdr     unbounded proof         none        3 min 10 s   PASS
ctrl ``cover``            smtbmc      reachability            72 cycles   3 min 32 s   PASS, 11 of 11
                          (yices)                                                      reached
dma ``write``             smtbmc      unbounded proof,        none        4 min 30 s   PASS
                          (yices)     4-step induction
dma ``write_cover``       smtbmc      reachability            24 cycles   1 min 9 s    PASS, 6 of 6
                          (yices)                                                      reached
dma ``slot0``             smtbmc      unbounded proof,        none        12 min 7 s   PASS
                          (bitwuzla)  1-step induction, ring
                                      0, at most 7 records
                                      and 7 bursts
dma ``slot1``             smtbmc      as ``slot0``, ring 1    none        10 min 26 s  PASS
                          (bitwuzla)
dma ``system``            abc bmc3    bounded                 28 cycles   6 min 33 s   PASS
record ``chain0``         smtbmc      as ``slot0``, slot      none        5 min 49 s   PASS
                          (bitwuzla)  invariants assumed
record ``chain1``         smtbmc      as ``chain0``, ring 1   none        5 min 21 s   PASS
                          (bitwuzla)
record ``burst0``         smtbmc      as ``chain0``, chain    none        6 min 21 s   PASS
                          (bitwuzla)  assumed
record ``burst1``         smtbmc      as ``burst0``, ring 1   none        5 min 52 s   PASS
                          (bitwuzla)
record ``words0``         smtbmc      as ``burst0``, bursts   none        8 min 18 s   PASS
                          (bitwuzla)  assumed
record ``words1``         smtbmc      as ``words0``, ring 1   none        7 min 41 s   PASS
                          (bitwuzla)
reach ``reach0``          smtbmc      reachability under the  40 cycles   11 min 36 s  PASS, 3 of 3
                          (bitwuzla)  assumptions of                                   reached
                                      ``words0``
reach ``reach1``          smtbmc      as ``reach0``, ring 1   40 cycles   17 min 40 s  PASS, 3 of 3
                          (bitwuzla)                                                   reached
pair ``slot``             smtbmc      unbounded proof,        none        7 min 53 s   PASS
                          (bitwuzla)  1-step induction, both
                                      rings of ``kfs_dma``,
                                      at most 7 records per
                                      ring and 7 bursts
pair ``chain0``           smtbmc      as ``chain0``, both     none        2 min 34 s   PASS
                          (bitwuzla)  rings, ``slot``
                                      assumed
pair ``chain1``           smtbmc      as pair ``chain0``,     none        2 min 50 s   PASS
                          (bitwuzla)  ring 1
pair ``burst0``           smtbmc      as ``burst0``, both     none        50 s         PASS
                          (bitwuzla)  rings, ``slot``
                                      assumed
pair ``burst1``           smtbmc      as pair ``burst0``,     none        42 s         PASS
                          (bitwuzla)  ring 1
pair ``words0``           smtbmc      as ``words0``, both     none        1 min 35 s   PASS
                          (bitwuzla)  rings, ``slot``
                                      assumed
pair ``words1``           smtbmc      as pair ``words0``,     none        1 min 30 s   PASS
                          (bitwuzla)  ring 1
pair ``reach0``           smtbmc      reachability under the  40 cycles   9 min 27 s   PASS, 5 of 5
                          (bitwuzla)  assumptions of pair                              reached
                                      ``words0``
pair ``reach1``           smtbmc      as pair ``reach0``,     40 cycles   6 min 31 s   PASS, 5 of 5
                          (bitwuzla)  ring 1                                           reached
table ``pfb``             abc pdr     unbounded proof         none        3 s          PASS
table ``filterbank``      abc pdr     unbounded proof         none        3 s          PASS
table ``ingress``         abc pdr     unbounded proof         none        4 s          PASS
table ``cover``           smtbmc      reachability, the       16 cycles   7 s          PASS, 14 of 14
                          (yices)     three units on one                               reached
                                      request
table ``curve``           abc pdr     unbounded proof         none        1 s          PASS
table ``curve_cover``     smtbmc      reachability            16 cycles   1 s          PASS, 5 of 5
                          (yices)                                                      reached
dedisp ``port``           abc pdr     unbounded proof         none        6 s          PASS
dedisp ``miter``          abc pdr     unbounded proof, two    none        1 min        PASS
                                      filterbanks
dedisp ``data``           smtbmc      unbounded proof,        none        2 s          PASS
                          (yices)     12-step induction
dedisp ``data_cover``     smtbmc      reachability            170 cycles  1 min 23 s   PASS, 8 of 8
                          (yices)                                                      reached
dedisp ``queue``          smtbmc      unbounded proof,        none        3 s          PASS
                          (bitwuzla)  6-step induction
dedisp ``queue_cover``    smtbmc      reachability            72 cycles   38 s         PASS, 8 of 8
                          (yices)                                                      reached
========================  ==========  ======================  ==========  ===========  ==================

``formal/run.sh`` starts the seven jobs together, each with its own 60-minute
limit, and sby runs at most two processes of one job at a time (``sby -j 2``,
``FORMAL_JOBS``), so the whole run uses at most fourteen. Inside that, sby
stops a task of ``ctrl`` or ``dedisp`` after 30 minutes and one of ``table``
after 10. A task that reaches a limit fails. The limits are set for a loaded
machine, where the ``ctrl`` proof has needed more than 10 minutes and
``pair reach1`` about 44 minutes.

The Result column is that of the last run of ``.ci/run``, on a clean clone
of this tree beside the suite, the mutants and one layout run, in which every
task passed. Its longest tasks were ``pair reach1`` (2,630 s), ``pair
reach0`` (2,570 s) and ``pair words1`` (2,005 s), so the table's times do
not hold on a loaded machine.

The Time column is the elapsed time sby reports for the task, so it
includes building the model and waiting for a slot. The times of ``dma``,
``record``, ``reach`` and ``pair`` were measured before the DMA harnesses let
the host move a disabled ring. Those of ``dma``, ``record`` and ``reach``
come from a run of ``make ci`` in which those jobs and ``ctrl`` ran one
after another (40 minutes 46 seconds), and those of ``pair`` and ``table``
from runs of those jobs alone, given in their sections. The ``ctrl`` times
come from a run of that job alone with ``sby -j 1`` beside layout runs, so
the cover task includes the wait for the proof, which needs about 160 s of
solver time. The ``dedisp`` times and those of the two curve tasks come from
the runs under Transient search harnesses. The ``reach`` tasks take the
longest, because the search unrolls the whole one-ring model 37 times, so
they are a job of their own.

The four jobs ``ctrl``, ``dma``, ``reach`` and ``record``, run one after
another with ``nice -n 10`` while layout runs kept the load average at 13 to
17 on eight cores, took 42 minutes 22 seconds and 47 minutes of CPU time, so
a job keeps little more than one core busy on average. Side by side they
need at most about 6 GB.

======  ===========  ===================================================
Job     Wall time    Peak memory
======  ===========  ===================================================
ctrl    4 min 1 s    0.24 GB per task
dma     10 min 37 s  1.4 GB in the Yosys step of ``system``, 0.2 GB per
                     other task
reach   18 min 44 s  1.9 GB per task
record  8 min 59 s   0.3 GB per task
======  ===========  ===================================================

Each property is also a concurrent assertion in ``rtl/ctrl/kfs_ctrl_checker.sv``
(the twins), which the control unit testbench binds and runs with
``dv/unit/ctrl/run.sh``. The DMA twins are in ``rtl/dma/kfs_dma_checker.sv``,
which the DMA unit testbench and the top-level testbench bind.

Control harness
---------------

``formal/ctrl/kfs_ctrl_formal.sv`` instantiates ``kfs_ctrl`` at LOG2_POINTS
10. Only the PPS checker's sample offset depends on the size, and no property
reads it. The statistics events, FFT overflow, DMA head, interrupt and event
inputs are tied to zero because no property reads the counters or the
interrupt. The inputs from the transient search (queue head and level, the
candidate, drop and refusal events, SEARCHING and REASON) are free instead.
That is the stronger choice and costs nothing, because no property reads
them. Every other input is free, with these assumptions:

* The harness starts in reset. After that ``rst_n`` is free, so a reset can
  fall in any cycle, in the middle of an access or of a commit.
* The APB host follows APB4. PENABLE is high only with PSEL and only after
  a setup cycle or a wait state, a setup cycle is followed by an access
  cycle, address, direction, data and strobes are held from the setup cycle
  until PREADY, and PENABLE is low in the cycle after an access completes.
  The control unit decodes the address in the setup cycle, so an access
  without one is outside APB4 and outside the proof.
* A unit answers only a request with its own table id. It may answer late or
  never. This holds for all four answer ports, the search's
  ``dedisp_ctrl_table_rsp`` for ``TABLE_SEARCH_CURVE`` included.

The chain inputs (``ingress_ctrl_running``, ``ingress_ctrl_spectrum``,
``ingress_ctrl_commit_taken``, both config counts and ``chain_busy``) and the
PPS pin are free and unrelated to each other, so the properties hold for any
ingress, including one that pulses a take while nothing is armed. A property
that compares a value with the cycle before is checked only when the reset
was released in both cycles. The harness counts the data registers of all
four table windows as table data, SEARCH_CURVE data (0x061C) among them, and
its shadow range ends at SEARCH_THRESHOLD (0x0144).

Properties
----------

The take is ``ctrl_ingress_commit_armed`` and ``ingress_ctrl_commit_taken``
high together. The bank tracks the shadows in a cycle where RUN_ACTIVE is 0,
the chain is idle and no start pulse is high. A cancel is COMMIT_PENDING
falling in a cycle without a completion.

=============================  ==============================================  ================================
Formal property                Rule                                            SVA twin
=============================  ==============================================  ================================
reset_holds_pready             PREADY is low while the internal reset is       a_pready_low_in_reset
                               asserted
release_holds_pready           PREADY is low in the first cycle after the      a_pready_low_after_release
                               internal reset is released
register_access_no_wait        every access other than a table data access     a_register_access_no_wait
                               completes in its first access cycle, except
                               in the first cycle after reset
access_bounded                 every access has at most 65 wait states,        a_table_access_bounded,
                               counted from the first cycle after the          a_table_request_follows,
                               internal reset is released                      a_answer_completes,
                                                                               a_timeout_fails
timeout_matches_design         the bound of the harness is the control         none
                               unit's ``TABLE_TIMEOUT``
misaligned_refused             an access with PADDR[1:0] not zero gets         a_misaligned_refused
                               PSLVERR
bank_matches_shadow            while a commit is pending, ``cfg`` equals the   a_bank_matches_shadow
                               shadows
bank_held_while_pending        ``cfg`` does not change while a commit is       a_cfg_frozen_while_pending
                               pending, taken or not
bank_held_while_running        ``cfg`` changes while the ingress runs only     a_cfg_frozen_while_ingress_runs
                               at an accepted ARM
bank_changes_at_arm_or_idle    ``cfg`` changes only at an accepted ARM or      a_cfg_changes_at_arm_or_idle
                               while the bank tracks the shadows
bank_follows_shadow_idle       a cycle in which the bank tracks is followed    a_cfg_follows_shadow_idle
                               by ``cfg`` equal to the shadows
bank_loaded_at_arm             an accepted ARM loads the shadows into ``cfg``  a_cfg_loaded_at_arm
shadow_write_refused           a shadow write while a commit is pending gets   a_shadow_write_refused
                               PSLVERR
shadow_held_while_pending      no shadow register changes while a commit is    a_shadow_frozen_while_pending
                               pending
armed_spectrum_held            ``ctrl_ingress_commit_spectrum`` holds while    a_armed_spectrum_held
                               a commit is pending
armed_only_pending             ``ctrl_ingress_commit_armed`` implies           a_armed_means_pending
                               COMMIT_PENDING
taken_only_pending             COMMIT_TAKEN implies COMMIT_PENDING             a_taken_means_pending
armed_or_taken                 COMMIT_ARMED and COMMIT_TAKEN are never both    a_armed_not_taken
                               set
take_ends_arming               after a take, armed is low and the commit is    a_take_ends_arming
                               taken and pending, also with a STOP write in
                               the take cycle
taken_not_cancelled            a taken commit stays taken and pending until    a_taken_not_cancelled
                               it completes
cancel_untaken                 a commit is cancelled only by a STOP write      a_cancel_needs_stop,
                               while it is armed and not taken                 a_taken_not_cancelled
completion_rule                the commit completes exactly in the cycles      a_completion_rule
                               where it is taken and either the filterbank
                               count equals the count read one cycle after
                               the take, or the chain is idle
done_after_take                a completion has a take before it, after the    a_done_after_take
                               last accepted ARM
done_once_per_arm              at most one completion per accepted ARM         a_done_once_per_arm
arm_one_at_a_time              an ARM is accepted only with no commit          a_arm_needs_no_pending
                               pending
open_commit_count              accepted ARMs minus completions and cancels     a_open_commit_count
                               equals COMMIT_PENDING, so each ARM ends once
=============================  ==============================================  ================================

The wait-state bound holds for any unit, because control drops a request
that has been valid for 64 cycles without an answer and ends the access with
PSLVERR. One wait state comes from registering the table request and 64 from
the cycles in which the request is valid. The twins add the steps: a waiting
access has its request valid from the next cycle, the cycle after an answer
completes the access, and so does the cycle after the timeout, with PSLVERR.

The twins that need signals the testbench bind does not connect (the chain
inputs, the config counts, PSTRB and the completion) read them by upward
reference into the bound ``kfs_ctrl``.

Reachability
------------

The ``cover`` task reaches each of these within 72 cycles: a completion while
the ingress runs and one with the chain idle, a cancel, a take in the cycle of
a STOP write, a table access that completes without error, a refused shadow
write, a table access that times out after the full 65 wait states, and a
change of ``cfg`` while the bank tracks the shadows.

Findings
--------

The proof found one fault of the RTL, through ``misaligned_refused``. A
table data access at an address with bits [1:0] not zero (a write to 0x060E,
for example) went to the table, moved the window index and completed without
PSLVERR when the unit accepted it. The register decode takes the table path
only for aligned addresses, so such an access is unmapped, gets PSLVERR and
changes nothing.

Limits
------

* The proof covers the control unit alone. That the ingress takes the commit
  on spectrum A, and that the filterbank count reaches the new count, are
  left to the ingress and top-level tests.
* The PPS checker, start on PPS, the statistics counters, the interrupt
  logic and the ring registers are not covered by these properties.
* A unit answer that comes after the timeout is ignored while control is
  idle, but one that comes during the next access to the same unit would be
  taken as its answer. The proof does not exclude this. The units answer
  within a few cycles, far inside the bound.

DMA harnesses
-------------

The DMA is proved at LOG2_POINTS 10, the smallest size, so the FIFOs hold 64
and 128 words. The 16 record slots per ring, the 32-entry response queue and
the limit of 32 outstanding bursts do not depend on the size and are built
as they are in the product. The host sets and clears each ring's enable in
any cycle. While a ring's enable is 0, in that cycle and the one before, it
may move the ring between two bases and between 4 KB and 8 KB (256 and 512
words), as the registers allow, and it may write any tail inside the ring.
Ring r lies at 4 KB page 4r+1 or 4r+3, so the rings never overlap. Records
wrap at the ring end and bursts split there.

The AXI slave is free. In the ``slot0``, ``slot1``, ``system`` and ``pair``
tasks, AWREADY, WREADY, BVALID and BRESP may take any value in any cycle, with
two assumptions taken from AXI4:

* a response is given only for a burst whose last data beat the slave has
  taken, and
* a response is held, with its code, until it is taken.

Error responses (SLVERR, DECERR) may come at any time, so the proofs cover
error recovery too.

``formal/dma/kfs_dma_axi_write_formal.sv`` proves the write master alone. Its
burst offers and the rings' recovered flags are free inputs, so the result
holds for whatever the rings offer, including every pattern of records that
free sources can produce. A reset may also fall in any cycle. Its slave has
no assumption at all: BVALID, BID and BRESP are free in every cycle, so it
may answer with nothing waiting, in the cycle of a burst's AW or WLAST
handshake, before WLAST, with BID not 0 or with EXOKAY, and the proof covers
the halt that follows. The harness keeps its own count of accepted and
completed bursts, lowered only by legal responses before the halt, and its
own halt flag.

``formal/dma/kfs_dma_formal.sv`` holds the DMA with free sources. Record
starts, ends, aborts and lengths are free, and lengths are at most 208 bytes,
so a record holds at most 13 words: a ring 0 record has one 72-byte beat at
most and a ring 1 record up to five payload words. Record data and headers are
tied to zero because no property reads them. The harness builds either the
whole DMA (the ``system`` task and the ``pair`` job) or one ring with the
write master (``slot0`` and ``slot1``, through
``formal/dma/kfs_dma_one_ring.sv``), and the record tasks build the same
one-ring model. The harness and the checker read the rings through one view,
``rtl/dma/kfs_dma_ring_view.svh``, which also computes the slot-table, chain
and burst-address invariants that both assert.

Slot proof
~~~~~~~~~~

The slot tasks prove the slot rule for one ring at a time, unbounded, by
1-step induction. The other ring is replaced by free burst offers and a free
recovered flag, which include everything the real ring can offer, so the
ring under proof meets any mix of traffic from the other ring. Three
decisions of the ring are made free values (yosys ``cutpoint``): whether the
free space admits a record, whether a beat fits the FIFO, and how many FIFO
words and words to the next 4 KB boundary a payload burst may take. The
proof then holds for any admission and burst-cut decision, and the host's
tail is left free because only the cut free-space check reads it. The record
tasks below assume in addition that the distance to the boundary is at least
one word and at most the true distance, so a burst may end early but never
crosses the boundary. The cut free-space check lets records be admitted
whatever the tail, which the address properties below do not need, because
they place a record only against head and the records before it.

The induction closes only at small occupancy, so the slot tasks cover every
run in which

* the ring holds at most seven records (``DMA_FORMAL_RECORDS_MAX``), and
* the slave holds at most seven bursts accepted and unanswered
  (``DMA_FORMAL_OUTSTANDING_MAX``). The slave keeps AWREADY low while seven
  are outstanding, which AXI4 allows.

Within these limits every sequence of records, aborts, drops, bus stalls,
responses and error recoveries of any length is covered, and the slot and
response pointers wrap many times. At 208 bytes a good record is cut into at
least two bursts, or into up to 13 when the cut ends bursts early, so seven
outstanding bursts hold one whole record and part of the next when bursts
are long. Seven held records are more than the two header slots, so records
that end aborted for want of a header slot are covered, and so are aborted
records without bursts between good ones, the pattern of
``burstless_abort``. The model keeps all 16 slots and the 32-entry queues,
and the limits bound only how many are in use.

The harness tags every burst when the write master takes its offer with the
ring, the last flag and the publish-order pointer of the record slot it was
cut from (``issue_ptr_q`` of the ring), and keeps the tags in age order
beside the write master's response queue.

DMA properties
~~~~~~~~~~~~~~

The write master is proved against these properties. The count of accepted
bursts is AW handshakes minus B handshakes, kept by the harness.

==========================  ===================================================  ========================
Formal property             Rule                                                 SVA twin
==========================  ===================================================  ========================
outstanding limit           at most 32 bursts are accepted and unanswered, and   a_outstanding_max
                            the internal count never exceeds 32
outstanding count           the internal count equals accepted bursts plus the   a_outstanding_count
                            address being presented
response legality           the write master answers a burst exactly when the    a_answer_legal,
                            harness finds the response legal, and no answer      a_count_positive,
                            lowers a count of zero                               a_stray_publishes_nothing,
                                                                                 a_stray_keeps_count
halt                        after a protocol error the halt flag is set from     a_halt_flag, a_halt_event,
                            the next cycle, the error event pulses exactly       a_halt_no_event,
                            once, nothing is published, no burst is taken from   a_halt_no_publish,
                            a ring, no AWVALID is raised after that cycle, and   a_halt_no_offer,
                            the recovery never ends                              a_halt_no_new_aw
write data order            no WLAST beyond the accepted bursts                  a_w_after_aw, a_wlast
publication answer          a publication of ring r comes with an OKAY           a_publish_last_burst,
                            response to a last burst of ring r                   a_publish_okay
publication after recovery  no publication while an error response has come      a_publish_after_recovery
                            since the last flush
flush drains the bus        at a flush no AW is presented and no burst waits     a_flush_idle
                            for data, and before a halt no response is
                            outstanding either
no burst after an error     no burst is taken from a ring after an error         a_no_offer_after_error
                            response until the flush
==========================  ===================================================  ========================

The slot tasks prove the slot rule and the invariants below, all as asserted
properties. For the slot rule the harness finds the first issued slot that
is not aborted from the slot table by itself and compares the ring's publish
pointer with it.

==========================  ===================================================  ========================
Formal property             Rule                                                 SVA twin
==========================  ===================================================  ========================
slot rule                   a publication takes the first issued slot that is    a_publish_slot0,
                            not aborted, so every slot it passes over is         a_publish_slot1
                            aborted, that slot is closed, and the response is
                            the one to the last burst cut from that slot
write engine                the response queue holds exactly the accepted        a_write_engine,
                            bursts, the bursts without WLAST are those in the    a_write_engine_recovery
                            write queue, the active burst, the read pipeline
                            and the output queue, the last two hold at most
                            eight beats, a beat that leaves its burst open is
                            read only while the burst is active, and nothing
                            is outstanding from the flush until recovery ends
slot window                 at most 16 records are held, and the issue pointer   a_slot_window
                            lies between the publish and allocation pointers
                            except while recovery discards
slot table                  every held slot is closed except the open record's,  a_slot_table,
                            a slot that is not closed is not aborted, a closed   a_open_record
                            good slot has a payload word, and the open record
                            is the newest slot, expects a payload word, is
                            not issued, and its slot holds the words that the
                            ingest still expects plus those it has written
burst former                the state is legal, an offer is valid only in the    a_burst_state,
                            offer state, the former works on a held slot, the    a_burst_sample,
                            sampled closed and aborted flags agree with the      a_header_count,
                            slot, header bursts count up to the eight header     a_payload_last
                            words and only the burst that reaches eight is
                            marked last, and payload bursts are never marked
                            last
recovery states             the write master's error state and each ring's       a_recovery_state
                            recovery state agree, recovery keeps the burst
                            former idle with no open record, and after the
                            discard no slot is held
last bursts in flight       with no error, the ring's last bursts accepted and   a_last_in_flight
                            unanswered (or presented on AW) are exactly one per
                            issued good slot plus the one pending, in slot
                            order, every due slot ahead of one has its last
                            burst further ahead, and a pending last burst waits
                            on AW or is the youngest accepted burst, before
                            its data
ring geometry               the copy of enable follows the register one cycle    a_enable_copy,
                            later, the copies of base and size take the          a_geometry_follow,
                            registers' values of the cycle before while the      a_geometry_held,
                            ring is inactive and holds no record and keep        a_geometry_active
                            their values otherwise, and an active ring's
                            copies equal the registers' values of the cycle
                            before
==========================  ===================================================  ========================

A last burst is pending from its AW offer being taken until the burst
former moves the issue pointer past its slot, two cycles later. The harness
also asserts that its tags follow the write master's response queue, and in
the slot tasks that the slave's throttle holds the outstanding count to its
limit. Neither is a property of the design, so neither has a twin. The
checker keeps its own tag queue, filled from the AW handshakes.

Record proof
~~~~~~~~~~~~

The ``record`` job (``formal/dma/record.sby``) proves record atomicity for
one ring at a time, unbounded, by 1-step induction, on the model of the slot
tasks with the same cutpoints and occupancy limits. Its tasks come in three
steps per ring, and each step takes what the steps before it prove as
assumptions:

* ``chain0`` and ``chain1`` assume the slot tasks' properties and invariants
  (the slot rule included) and prove the slot chain and the publication
  span, with the facts of the harness's own set-up,
* ``burst0`` and ``burst1`` assume these as well and prove the burst
  position and the burst address,
* ``words0`` and ``words1`` assume all of them and prove the record words
  and the publication words.

This is sound because each assumed property is proved, by a task of its own,
in every reachable state of the same design in the same environment or a
looser one, and the record harness only adds registers that watch. The slot
tasks leave the boundary distance wholly free, which includes every choice
that the record tasks allow. ``formal/run.sh`` runs both jobs, and the
``record`` result stands only when the ``dma`` job passes too.

The harness tags every burst of the ring under proof with its record offset
(payload words first, the header after them) and its length, and marks the
tag live until the burst's slot leaves the table. A burst of an aborted
record can outlive its slot, and its tag is then dead, so that a slot used
again never counts it. One slot pointer, a free constant like the watched
word, is followed. Its count holds the record words that returned OKAY since
the slot was allocated, and is cleared at the allocation. The checker keeps
such a count for every slot and marks a tag live while the slot's entry has
not been allocated again and lies in the table.

=============================  ================================================  ========================
Formal property                Rule                                              SVA twin
=============================  ================================================  ========================
burst address                  an offer taken from the ring starts at the ring   a_burst_offer
                               word of its record offset (record start plus 8
                               plus the offset for payload, record start plus
                               the offset for the header), ends inside the
                               payload or the header and does not cross the
                               ring end or a 4 KB boundary, unless its record
                               is aborted
publication span               a publication finds head at the start of the      a_publish_span
                               published record and moves it to the record's
                               end, which is the start plus 8 plus the payload
                               words
publication words              the response that publishes a record completes    a_publish_words,
                               its OKAY count, so every word of the record,      a_record_order
                               payload and header, returned OKAY after the
                               record was admitted, each exactly once and in
                               record order
slot chain                     held records follow each other from head without  a_slot_chain
                               gap, an aborted record taking no space, each
                               good record ends 8 plus its payload words after
                               its start, R is the end of the last, no record
                               is held while R is reloaded, and head lies
                               inside the ring while the ring is active or
                               holds a record (not checked while recovery
                               discards)
burst position                 the burst former's word position is the record    a_burst_position
                               start (header) or start plus 8 (payload) plus
                               the words issued, a record that is not aborted
                               is never cut past its words, and the addresses
                               formed follow the position
record words                   with no error, the live tags of a held record     a_record_words
                               continue its OKAY count in record order, a live
                               tag's slot is issued or being cut, last bursts
                               are live and are exactly those that end the
                               record, and the count plus the words in flight
                               is the whole record for an issued good record,
                               the words cut so far for the record being cut,
                               and zero for a record not yet cut
=============================  ================================================  ========================

An assumption that no reachable state meets would make every induction
pass. The ``reach0`` and ``reach1`` tasks of the ``reach`` job
(``formal/dma/reach.sby``) therefore take every assumption of the ``words``
tasks and search from reset for a publication of the followed slot after
some of its words returned OKAY. Both rings reach it in step 37. They also
search for a publication of a record held across a base or size write, while
the ring's copies differ from the registers (reached in step 37), and for a
ring start of an idle ring whose size was set below its head (step 8).

Together with the slot rule these give record atomicity. A publication takes
the first issued slot that is not aborted (slot rule), head moves over
exactly that record's words (publication span), every one of those words
belongs to exactly one of the record's bursts (burst address), and each of
those bursts returned OKAY after the admission (publication words). The
harness also asserts facts of its own set-up with no twin: the ring size and
base among the host's choices, the tail inside the ring of the cycle before,
the length bound, the state in the first cycle after reset, and a payload of
at most five words for every good record held.

The ``system`` task checks, on the whole DMA, the write-master properties,
the slot rule and these:

* head moves only at a publication or a ring start (``a_head_steady``) and
  stays inside the ring while the ring is active or holds a record,
* a waiting AW keeps its address and length (``a_aw_stable``), and no burst
  crosses 4 KB (``a_aw_4k``),
* the watched-word rule. The harness picks a free word of host memory for
  each ring and follows it by address, so the rule holds across base and
  size changes. When head moves past the word, the ring's latest write of
  the word must have returned OKAY, and that write must have come after the record
  holding the word was admitted and after the word was last published. The
  twin (``a_publish_written``) checks every word of every published record.

Both rings together
~~~~~~~~~~~~~~~~~~~

The ``pair`` job (``formal/dma/pair.sby``) proves the slot rule, the
outstanding-write tracking and record atomicity on ``kfs_dma`` itself, with
both rings and the write master they share, unbounded, by 1-step induction.
Sources, tails and the slave are free as in the slot tasks, and the four
ring decisions that the slot tasks cut (free space, FIFO room, FIFO words
and distance to the boundary) are free values in both rings. The limits are
those of the one-ring tasks: each ring holds at most seven records, and the
slave holds at most seven bursts of the two rings together.

* ``slot`` asserts every property and invariant of the slot tasks for both
  rings in one induction. The response queue then holds the bursts of both
  rings in AW order, each ring's last bursts in flight match its own issued
  slots, and both rings go through an error recovery together.
* ``chain0`` to ``words1`` prove the record properties in the three steps
  of the ``record`` job, for one ring at a time while the other runs beside
  it. Each takes ``slot`` and the steps before it as assumptions, for both
  rings, which is sound for the reason given under Record proof, and assumes
  the boundary distance of the followed ring as the record tasks do.
* ``reach0`` and ``reach1`` take every assumption of ``words0`` and
  ``words1`` and search from reset for a publication of the followed slot
  after some of its words returned OKAY, as the ``reach`` tasks do. They
  also search for a publication of each ring while a burst of the other
  ring is accepted and unanswered, and for the two geometry covers of the
  ``reach`` tasks. Every cover of both tasks is reached in step 37, the ring
  start below head in step 8.

``slot`` also proves the arbitration rule, which the one-ring tasks cannot
state because their other ring is free.

==========================  ===================================================  ========================
Formal property             Rule                                                 SVA twin
==========================  ===================================================  ========================
arbitration                 a burst is taken only from a ring that offers it,    ``a_offer_taken_offered``,
                            from one ring at a time, and when both rings offer,  ``a_offer_alternates``
                            from the ring that was not served by the latest
                            taken offer
==========================  ===================================================  ========================

The one-ring tasks leave the other ring's offers and recovered flag free,
so their results already hold beside any other ring. The ``pair`` job adds
what they do not build: the connections inside ``kfs_dma`` (each ring's
offer, accept, publish and recovered signals, and the recovery signals both
rings share), the invariants of both rings held in one state, and the
arbitration. The induction closes at the same limits because each ring's
invariants already hold against a free other ring.

With the arbitration rule inverted in a copy of the harness (the ring
served last is taken again), a bounded run of the ``slot`` model failed it
at step 20, the first offer that both rings make after ring 1 was served
in step 15. With the harness's OKAY count raised by one for bursts of three
beats, the ``words0`` induction of the job failed on the record words, as
it does in the ``record`` job. The job covers the two publications in separate
runs, because a search for one run in which both rings publish, each beside
a burst of the other, reached none by step 44 in 26 minutes.

The times in the jobs table for the ``pair`` job come from one run of the
job alone with ``nice -n 10 sby -f -j 2`` beside layout runs, at a load
average of about 10. Each is the sum of the task's own yosys and solver
processes, without the wait for a slot, and the whole job took 18 minutes
17 seconds. The job adds two solver processes to the run at
``FORMAL_JOBS`` 2.

Bounded check
~~~~~~~~~~~~~

The ``system`` task is bounded at 28 cycles. Each further step costs about
1.5 times the one before, so a bound that reaches a publication would run far
past the time the formal run allows. In 28 cycles from reset the free
environment can start both rings, admit, abort and drop records, issue
bursts, and take responses and error responses, but it cannot publish a
record. The earliest publication that the ``reach`` tasks find, with free
record lengths and a free slave, comes in step 37. The bound therefore never
reaches the watched-word rule, which on the whole DMA with both rings rests
on its twin in every DMA unit test and every top-level test. The ``pair`` job
proves the slot rule and record atomicity unbounded on the whole DMA with
both rings, within its occupancy limits, so the bound adds runs near reset
without those limits and with the ring decisions computed rather than cut.
We keep the task for that and for the head and AW rules above, which the
``pair`` job does not assert.

Findings
~~~~~~~~

An induction on the whole DMA for the slot rule, not closed, found a fault
of the RTL, which the slot rule mends. Aborted slots leave the slot table
one per cycle, and only in cycles without a publication. An aborted record with no bursts (refused on its first
beat, for example for a full FIFO or a missing header slot) adds no response,
so two such records between two published records, with responses that
return back to back, leave an aborted slot at the publish pointer when the
next record's last response arrives. A publication that took the slot at the
pointer would move head to the aborted record's end, and every later record
of the ring would be published one record late. A publication therefore
takes the first issued slot that is not aborted. The ``burstless_abort`` case
of the DMA unit test plays the pattern with random records and fails on a
ring that takes the slot at the pointer.

The slot proof found no further fault in the RTL. Its counterexamples to
induction were states that no run reaches, and each gave one of the
invariants above: the issue pointer falling behind the publish pointer while
recovery discards, a stale header flag in the wrap state, a read beat left
without its burst, and an internal outstanding count of 33.

The record proof found no fault in the RTL either. Its counterexamples to
induction were again unreachable states: a ring reloading R while it holds a
record, a burst former that had cut a good record past its words (possible
only for an aborted record, because the FIFO counts are cut), and a state
just after reset with the ring settings not yet loaded. Each gave an
invariant. In a trial run with the harness's OKAY count raised by one for
bursts of three beats, the ``words0`` induction failed, as it must, and a
copy of the ring that starts the header one word late fails
``a_burst_position`` in the ``random`` unit test (seed 1).

The checker keeps its response queue in one block, which reads the queue
before taking the answered tag off. A queue changes at once, so with the two
in different blocks the written-word twin would see the next tag whenever
the simulator ran the blocks in the other order, and ``a_publish_written``
would fail while the DMA is right.

The slot table reads itself through the publish offset, which the SMT
memory model takes for a combinational loop, so the slot tasks map memories
to flops. They use bitwuzla, which decides the slot rule in a single state
from the invariants in about ten seconds, where yices gave no answer in over
a minute.

The limit of seven records and seven bursts keeps the slot tasks inside the
time of ``make formal``. The induction step grows steeply with occupancy
(on ring 0 about one minute at five records and five bursts, nearly four at
seven and eight at eight), and at the built capacity of 16 records and 32
bursts neither bitwuzla, yices nor abc pdr gave an answer within several
minutes.

The record properties are proved in three steps, each of which answers in a
few minutes, because one induction of them all gave no answer within a
task's time on the loaded machine.

Limits
~~~~~~

* The slot rule is proved unbounded in time for runs with at most seven
  records held per ring and seven bursts outstanding. In runs with more, and
  for the refusal of a record for want of a slot, the slot rule is checked
  only by its twins in simulation (the ``axi_error`` test reaches 32
  outstanding bursts). The write master's own proof holds at every count.
* Record atomicity is proved unbounded in time within the same limits as
  the slot rule, for one ring beside a free one by the ``record`` job and for
  each ring of the whole DMA by the ``pair`` job. In runs with more records
  or bursts it is checked by the twins in simulation. The record tasks
  assume what the slot tasks and the earlier record tasks prove, and the
  ``pair`` tasks what ``slot`` and their earlier steps prove, so a failure
  of any of those leaves the later results without their ground.
* The arbitration twins in ``rtl/dma/kfs_dma_checker.sv`` keep their own
  record of the ring served last, so they do not check the arbiter's
  priority flag, which only the ``slot`` task of ``pair`` relates to it.
* The proofs place every word of a record and count its OKAY responses, but
  they do not look at the data. The data are tied to zero and the FIFO
  counts are cut, so that a burst carries the record's own words in order
  from the FIFO, and that its words were in the FIFO when it was cut, rest on
  the unit tests and on ``a_claim_in_fifo``. The header's contents are the
  unit tests' to check as well.
* The watched-word rule of the ``system`` task also asks that the word was
  written after it was last published. In the record tasks this follows
  from the chain. Head moves only over the words of the record it publishes,
  and the held records, at most 91 words, never reach round a ring of 256
  words or more to the words of a record that waits, so those words are not
  published between its admission and its own publication. In the
  ``system`` task the rule is checked only within 28 cycles of reset, where
  no record is published, and its twin checks it in simulation.
* The proofs run at rings of 4 KB and 8 KB and records of at most 208 bytes.
  Longer records change only the burst former's counts, which the unit tests
  cover.
* A reset of the whole DMA in mid-traffic is free in the ``write`` task only.
  The ``system``, slot, record and ``pair`` tasks start from reset once,
  and their induction starts from any state that meets the invariants.
* The slot, record, reach, ``pair`` and ``system`` tasks keep an AXI4 slave.
  An AXI4 slave never answers a write with AWLOCK 0 by EXOKAY, which the write
  master takes as a protocol error, so their harness assumes no EXOKAY, and
  the slot tasks prove as invariants that the write master's halt flag stays
  low and that its count of bursts with WLAST taken equals the harness's own.
  The halt itself is proved by the ``write`` task.

Table port harnesses
--------------------

Four units answer the table port: ``kfs_pfb`` for ``TABLE_PFB_COEF``
(``kfs_pfb_memory``), ``kfs_filterbank`` for ``TABLE_FB_GAIN``
(``kfs_filterbank_table``), ``kfs_ingress`` for ``TABLE_HISTOGRAM``
(``kfs_ingress_histogram``) and the transient search for
``TABLE_SEARCH_CURVE`` (``kfs_dedisp_curve``). The ``table`` job proves for
each of them, unbounded, that every request addressed to the unit is answered
once, with its own tag, while it is still on the port and within a fixed
number of cycles. ``formal/table/kfs_table_formal_pfb.sv``,
``kfs_table_formal_filterbank.sv`` and ``kfs_table_formal_ingress.sv`` hold
the whole unit at LOG2_POINTS 10 with every input free (sample and frame
streams, run control, ``cfg``, ``live``, the test source settings and the
search's overlay request), so the unit may be running, stopping, counting a
histogram program, sending a record or serving the search in any cycle of an
access. ``kfs_table_formal_curve.sv`` holds ``kfs_dedisp_curve`` alone at
LOG2_POINTS 10, described below. The request environment and the tag
properties are shared in ``kfs_table_formal_port.sv``. The answer bound and
the single answer are checked by ``rtl/common/kfs_table_answer_checker.sv``,
which the port harness and the four unit checkers instantiate alike, so the
proof and the simulation run the same two assertions.

We count cycles from r, the first cycle in which the request is valid
(cycle a+1 of the APB access a). The bound of each unit is the last cycle
of its answer.

==============  =====  ==========================================================
Unit            Bound  Source of the bound
==============  =====  ==========================================================
kfs_pfb         r+4    Polyphase FIR note, Coefficient table: done comes one to
                       four cycles after the request is accepted, and every
                       request is taken in its first cycle. A write or a
                       refusal is answered in r+1 and a read in r+4.
kfs_filterbank  r+8    Filterbank note, Gain and offset table: no figure, "a few
                       cycles", with one cycle of wait each for the read and the
                       write behind the datapath. The word is read in r+1, taken
                       after the three-cycle RAM latency in r+4 and written back
                       in r+5, so a read is answered in r+5 and a write in r+6,
                       and with both waits by r+6 and r+8. A refusal is
                       answered in r+1.
kfs_ingress     r+4    Sample ingress note, Histogram: no figure. The read is
                       issued in the request's first cycle, and with the
                       three-cycle RAM latency and the registered answer every
                       request, refused or not, is answered in r+4.
kfs_dedisp      r+8    Transient search note, Delay curve table: a refusal in
                       r+1, a read in r+5 and a write in r+6, and with one
                       cycle of wait each for the read and the write behind a
                       curve read of the search, by r+6 and r+8.
==============  =====  ==========================================================

The environment plays control as the Table windows section of the
interface specification describes it:

* The harness starts in reset, and ``rst_n`` is free after that, so a reset
  can cut an access. The request is low while ``rst_n`` is low.
* Table id, direction, index and write data are free. Every field is held
  while the request stays valid.
* A request ends in the cycle after the unit gives done with the request's
  tag, because control takes that answer, and it lasts 64 cycles at most.
  A request for the unit under proof is not withdrawn earlier. A request
  for another table may end in any cycle, because its answer comes from
  another unit.
* A new request carries a tag different from the one before, and it may
  start after a single cycle without a request. Control raises the tag by
  one and leaves at least three cycles between requests, so both rules are
  weaker than the design.

These are the control unit's own rules, which its checker asserts in
simulation (``a_request_held``, ``a_request_drops_after_answer`` and
``a_tag_per_access`` in ``rtl/ctrl/kfs_ctrl_checker.sv``). The control proof
does not cover them.

The curve unit's answer waits only for the search's own curve reads, the
admission scan and the walk. Restarts (``admit_start``), run ends
(``admit_abandon``), the loaded settings, ``stopped`` and the state-write
grant are free, so a scan can start, run or be abandoned in any cycle of an
access. The walk's reads are free too, under the rule of the Transient search
note that the search reads the curve RAM on alternate cycles at most. The
harness assumes that a walk read never follows a curve read of the cycle
before, never comes with a scan read, and is never followed by a scan read.
The scan is the unit's own, so the job proves that it keeps the rule by
itself, and then that the two together do.

==========================  =================================================  ============================
Formal property             Rule                                               SVA twin
==========================  =================================================  ============================
``a_answer_in_bound``       a request with the unit's table id has its done    the same assertion
                            by the unit's bound
``answer_only_own_valid``   done only in a cycle with a valid request for the  ``a_done_own_table``,
                            unit's own table id                                ``a_done_answers_own_request``
``answer_tag``              done carries the tag of the request on the port    ``a_done_tag_current``
``a_answer_once``           at most one done per request                       the same assertion
``scan_alternate``          the admission scan never reads the curve RAM in    ``a_curve_alternate``
                            two cycles running (curve unit only)
``search_alternate``        scan and walk together never read it in two        ``a_curve_alternate``
                            cycles running (curve unit only)
==========================  =================================================  ============================

The twins of the tag properties are in the unit checkers
(``rtl/pfb/kfs_pfb_checker.sv``, ``rtl/filterbank/kfs_filterbank_checker.sv``,
``rtl/ingress/kfs_ingress_checker.sv`` and, for the curve,
``a_curve_done_answers_own_request`` in ``rtl/dedisp/kfs_dedisp_checker.sv``,
which the top-level testbench binds). The shared module writes each of
its rules as a clocked assertion of one expression, because Yosys reads no
implication. The filterbank unit test reaches writes answered in r+7 and
fails if none is. An answer in r+8 needs a frame that starts a few cycles
after a broken one, which the input rule of the Filterbank note (Records)
excludes, so only this job, whose inputs are free, reaches it. With the bound
lowered to r+6 in a scratch copy, the unit test fails on ``a_answer_in_bound``.

Because every answer comes while its request is valid, by r+8, and
control waits for it until r+63, no answer of these units arrives after its
access has timed out, and none can be taken by a later access with the same
tag. The proofs also discharge the assumption of the control harness that a
unit answers only a request with its own table id.

The ``cover`` task puts the three harnesses on one broadcast request, as in
``kfs_top``, and reaches within 16 cycles, for each unit, an answer in the
cycle of its bound, a read and a refusal answered, a write answered without
error (not for the histogram, which refuses every write), and the answer of a
request that starts two cycles after the one before was taken, sooner than
control can send it. The filterbank's answer at r+8 is reached at
step 13. The ``curve_cover`` task reaches the same five points for the curve
alone within 16 cycles, its answer at r+8 at step 9, a write whose read and
write each wait behind a curve read of the search.

Checks that the proofs can fail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the harness bound set to one cycle less than the worst case (r+3, r+7
and r+3), each proof task fails ``a_answer_in_bound``: the PFB on a read
answered in r+4, the histogram on its first request, and the filterbank on a
write whose read and write each wait behind a datapath gain read. We ran two
further trials with the environment weakened and kept neither. Without the
drop after a taken answer, the filterbank answers the same request a second
time (``a_answer_once``), which is why its note asks control to drop the
request in the cycle after done. With a request withdrawn before its answer,
all three units answer after it has gone (``answer_only_own_valid``).
Control withdraws a request early only at a reset, which resets the units
too.

For the curve we ran three more trials in scratch copies, and each failed.
With the bound at r+7, ``a_answer_in_bound`` fails at step 16. With the walk
free to read in the cycle after a curve read, ``search_alternate`` fails at
step 1, and with that property taken out as well, ``a_answer_in_bound``
fails at step 12, so the bound rests on the alternate-cycle rule. With the
scan reading on every cycle of its pass (``scan_read`` without the phase
bit), ``scan_alternate`` fails at step 4.

In a copy of the tree holding only this job, ``formal/run.sh`` printed
``FAIL table filterbank`` and exited with 1 with the filterbank bound at r+7,
and failed the ``cover`` task with its depth cut to 12.

Run time
~~~~~~~~

The times in the jobs table are from ``nice -n 10 sby -f -j 1`` of this job
alone on the development machine at a load average of about 10. The whole
job took 7 seconds and 130 MB. The answer logic depends on little of each
unit, so the model keeps 99 flops for the PFB, 314 for the filterbank and
92 for the ingress, harness included. The RAMs, the datapaths and the
histogram program fall outside it, and only the filterbank's gain-read
schedule, which must never read the table RAM in two cycles running, takes
part in its proof. The times of the ``curve`` and ``curve_cover`` tasks come
from runs of each alone beside simulation builds at a load average of 15 to
20.

Limits
~~~~~~

* The proofs cover when and to which request a unit answers. Read data,
  the choice between done and error, and the table contents are left to the
  unit tests.
* They run at LOG2_POINTS 10. The answer state machines and pipelines do
  not depend on the size, and the filterbank's gain reads leave every second
  cycle free at every size, because a table word holds eight output
  channels and a beat carries at most four.
* The environment keeps control's request protocol. A unit that sees a
  request withdrawn early, other than by a reset, may answer after it.

Transient search harnesses
--------------------------

The ``dedisp`` job (``formal/dedisp/dedisp.sby``) proves the overlay port of
the filterbank accumulator and the candidate queue, at LOG2_POINTS 10. Its
harnesses are ``kfs_dedisp_formal_overlay.sv`` (one filterbank with a free
search requester), ``kfs_dedisp_formal_miter.sv`` (two filterbanks, one with
the requester and one without) and ``kfs_dedisp_formal_queue.sv``. The curve
window of the search is a unit of the ``table`` job (Table port harnesses).
Every harness starts in reset, and ``rst_n`` is free after that.

Overlay port
~~~~~~~~~~~~

In the ``port`` and ``miter`` tasks the requester is free in every field and
every cycle, and so are ``cfg``, the Stokes I values and the table requests.
The ``port`` task keeps one input rule, the frame form of the stream
convention: a frame has N/8 beats with frame_start on the first and frame_end
on the last, valid is high only inside a frame, a frame breaks only by the
loss of valid, and the next frame after a broken one starts 25 cycles or more
after the first cycle without valid (Filterbank note, Records). The
``miter`` task needs no input rule at all.

==========================  =================================================  ================================
Formal property             Rule                                               SVA twin
==========================  =================================================  ================================
``grant_requested``         a grant answers a valid request                    ``a_overlay_requested``
``grant_no_datapath``       no grant in a cycle with a datapath read or write  ``a_overlay_no_datapath_cycle``
                            of the accumulator
``grant_open``              a grant only while the loaded ``fb_enable`` is 1,  ``a_overlay_open``
                            the loaded c is 4 or more and the cycle is not a
                            run end E (settings rebuilt from the input)
``free_cycle_granted``      every request in such a cycle without a datapath   ``a_overlay_free_cycle_granted``
                            access is granted
``port_datapath_read``      a datapath read drives the RAM port with a read    none
                            of the datapath's word
``port_datapath_write``     a datapath write drives it with the datapath's     none
                            word and data
``port_grant``              a grant drives it with the request's direction,    none
                            word and, for a write, data
``port_idle``               the RAM is not enabled in any other cycle          none
``read_data_valid``         ``rdata_valid`` comes exactly three cycles after   ``a_overlay_read_data``
                            a granted read
==========================  =================================================  ================================

The twins are in ``rtl/filterbank/kfs_filterbank_checker.sv``, which the
filterbank unit testbench binds. The checker sees the datapath's read and
write strobes but not the RAM port, so the four port properties have no twin.

The ``miter`` task puts two copies of ``kfs_filterbank`` on the same inputs,
one with the free requester and one with the request tied off, and proves
that in every cycle both make the same accumulator reads and writes at the
same words, the same gain-table accesses at the same words, the same table
answers (done, error and tag), the same record control (valid, start, end,
abort and length), the same control of the value tap (valid, group, record
marks, close, restart, run_end and abort), the same ``filterbank_busy`` and
configuration count, and that the copy without a requester never sees a
grant or read data. Data are left out, because they come out of the RAMs and
the two copies start with RAM contents of their own. The two filterbanks are
not one design, so the miter has no twin.

Search data
~~~~~~~~~~~

The ``data`` task proves that the datapath never reads an accumulator word
whose latest write was a search write, and that no datapath write lands on a
word that the search has written in the current run. The harness follows one
word, a free constant. A granted search write marks it, a datapath write
clears the mark, and ``datapath_reads_own_word`` asserts that no datapath
read of the word comes while it is marked. The word starts unmarked, because
what it holds after power-up is never read, as the invariants below show. A
second mark is set by the same search write and cleared by the next restart
mark, and ``run_word_kept`` asserts that no datapath write of the word comes
while it is set. Besides the frame form of the ``port`` task, the search
keeps two rules of the Transient search note (Overlay port use), which the
harness assumes:

* a request addresses a word from N/256 to N/16 - 1,
* no request comes from the cycle of a restart mark on
  ``filterbank_dedisp_value`` to the seventh cycle after it, that is before
  E_r + 9.

The proof is a 12-step induction with these invariants, all asserted. A
frame of c touches word w when the unit is enabled and w < N/(16C), and its
beat 2C(w + 1) - 1 completes the word.

=============================  ===============================================================
Invariant                      Rule
=============================  ===============================================================
``watched_read_timing``        a datapath read of w comes exactly four cycles after the beat
                               that completes w in a frame that is not the first of its record
``watched_write_timing``       a datapath write of w comes exactly nine cycles after that beat
                               in a frame that is not the last of its record
``later_frame_after_write``    a frame after the first of a record that touches w follows a
                               write beat of w in the same record
``first_frame_after_write``    a frame that touches w and is not the last has passed its write
                               beat once its beat count is past it or the frame has ended
``marked_word_written_soon``   a marked word in a record that has passed its write beat has a
                               datapath write of it on the way
``run_word_untouched``         while the second mark is set, the frames of the run do not touch
                               w, except in the cycle of the restart mark that clears it
``run_word_no_write``          and no datapath write of w is on the way
``restart_writes_clear``       when the frames of the run do not touch w, no write of w is on
                               the way from a beat since the last restart mark
``search_region_only``         only a word of the search region is ever marked
``beat_count``                 the unit's beat counter follows the input's beats
``frame_settings``             the frame context holds the loaded settings
``first_frame``                the context marks the first frame of a record exactly at
                               spectrum index 0
``last_frame``                 and the last exactly at index S - 1
``spectrum_in_record``         the spectrum index stays below S
``channels_clamped``           the loaded c is at most 6
``nothing_loaded``             before the first restart, context and settings are 0
=============================  ===============================================================

The first three are the Filterbank note's claim that a record reads only words
it has written earlier in the same record, so the RAM contents after reset
never reach a record. Together with the ``port`` and ``miter`` tasks they give
the overlay's whole effect on the filterbank: the datapath makes the same
accesses in the same cycles as without the search, each drives the RAM port as
it would alone, and every word it reads was last written by itself. So its
records and table answers are those of a filterbank without the search. The
invariants on the second mark give the other direction: the old run's writes,
which go on to E_r + 8, all land before the first search write of the new run.
No property of this task has a twin, because the search rules and the followed
word live in the harness. The search rules are asserted in simulation by
``a_request_in_region`` and ``a_no_request_before_old_writes_end`` in
``rtl/dedisp/kfs_dedisp_checker.sv``.

The ``data_cover`` task reaches, under the same assumptions and within 170
cycles, a granted write in E_r + 9, the first cycle that the rule allows, the
read data of a granted read, a request refused for a datapath write and one
refused in a cycle E, the datapath writing a word that the search wrote, an
old run's write of a word of the search region in E_r + 8 while the loaded C
is 16 or more (step 137), and a datapath read of a word that the search wrote
earlier and the datapath wrote since (step 153).

Candidate queue
~~~~~~~~~~~~~~~

The queue harness drives ``kfs_dedisp_queue`` with a free push, a free 128-bit
entry and a free pop. The harness assumes that pops never come in two cycles
running, which APB guarantees. A pop is the access cycle of an APB read of
CANDIDATE_DATA3, every APB transfer begins with a setup cycle in which PENABLE
is low, and a register access completes in its first access cycle, so two pops
lie at least two cycles apart even on back-to-back reads. ``a_pops_apart`` in
``kfs_dedisp_checker`` and in ``kfs_ctrl_checker`` checks the assumption in
simulation, and the ctrl unit test makes back-to-back pops. The harness keeps
its own level from the rules of the Transient search note (a push is accepted
when the level is below 64 or a pop comes in the same cycle, a pop needs a
level of 1 or more) and follows one accepted push, chosen freely, with its
entry and its position behind the head. Every pop lowers the position by one,
and the pop at position 0 takes the entry out.

=============================  =================================================  ============================
Formal property                Rule                                               SVA twin
=============================  =================================================  ============================
``level_count``                CANDIDATE_LEVEL equals accepted pushes less pops   ``a_level``
``level_max``                  the level is at most 64                            ``a_level``
``accept_event``               the candidate event marks exactly the accepted     ``a_candidate_event``
                               pushes
``drop_event``                 the drop event marks exactly the refused pushes    ``a_drop_only_full``
``drop_only_full``             a drop comes only with 64 entries and no pop       ``a_drop_with_full_queue``
``empty_head_zero``            the head reads 0 while the queue is empty          ``a_head``
``followed_in_queue``          the followed entry stays in the queue until its    ``a_head``
                               pop
``followed_at_head``           at position 0 the head is the followed entry, in   ``a_head``
                               every cycle
``no_read_of_written_word``    the array is never read at the word written in     none
                               the same cycle, which the macros leave undefined
=============================  =================================================  ============================

Because the followed push may be any accepted push, the k-th pop returns the
k-th accepted push for every k, so the queue loses, duplicates and reorders
nothing. The twins are in ``rtl/dedisp/kfs_dedisp_checker.sv``, whose shadow
queue compares the head with the expected entry in every cycle. The
top-level testbench binds it.

The proof is a 6-step induction. Its invariants place the followed entry in
the array (or on the write port in the cycle after its push), in one of the
three read stages or in its prefetch slot, by the queue's own fetch and bypass
decisions, and relate the pointers: the tail is the head plus the level, the
fetch pointer is the head plus the entries ahead, at most four are ahead and
at least one while the queue holds any, the head entry is always in its slot,
and no read refills a slot that holds the followed entry. They are facts of
the harness and have no twin. With abc pdr and no invariants the task gave
no answer in 15 minutes.

The ``queue_cover`` task reaches within 65 cycles a full queue, a drop, a
push and a pop in one cycle with 64 entries and with one, a pop of an empty
queue, the followed entry popped with four entries prefetched, a followed
entry at position 63, and an entry that came through the array popped by the
second of two pops on consecutive APB accesses.

Checks that the proofs can fail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran each of these in a scratch copy, and none passed.

* Overlay grant without the datapath-write term: ``grant_no_datapath`` and
  ``port_grant`` fail at step 11. Grant without the run-end term:
  ``grant_open`` fails at step 2.
* Accumulator write enable taken from the request without its grant:
  ``port_datapath_read`` fails at step 136, a datapath read turned into a
  write. (Swapping the order of the address multiplexer passes, and is
  equivalent because a grant never meets a datapath read.)
* A granted read that also sets the datapath's r1 valid bit: the miter
  fails ``same_busy_and_count`` at step 6.
* The first frame of a record not writing the accumulator:
  ``watched_write_timing`` fails at step 11.
* The harness mark not cleared by a datapath write: the ``data`` induction
  fails on ``marked_word_written_soon``.
* The rule on restart marks dropped: the ``data`` induction fails on
  ``datapath_reads_own_word``, and a bounded run (abc bmc3, 280 cycles)
  reaches a real failure at step 260 (Findings).
* Requests allowed from E_r + 3 again, or from E_r + 7: the ``data``
  induction fails on ``run_word_kept`` and ``run_word_no_write``. From
  E_r + 8 it passes, because the port refuses a grant in the cycle of the
  old run's last write, so the note's E_r + 9 keeps one cycle in hand.
* The push acceptance without its pop term: the ``queue`` induction fails on
  ``accept_event``, ``drop_event`` and ``drop_only_full``.
* Pops allowed in consecutive cycles: the ``queue`` induction fails on
  ``followed_head_in_slot`` and ``followed_at_head``, and a bounded run of 16
  cycles fails ``followed_head_in_slot`` at step 10.

A failed induction leaves a task UNKNOWN, which ``formal/run.sh`` reports as
a failure like FAIL.

Findings
~~~~~~~~

The proofs found no fault in the filterbank or the queue, but three of the
rules they rest on are worth stating.

* The search's rule against requests in the cycle of a restart mark and in
  the cycle after it is needed, not only convenient. In the bounded run
  without it, a record of C = 4 and S = 2 ends at a commit to C = 16 in cycle
  E (step 257). A search write to word 15 is granted in E + 1, and the old
  record's last frame reads word 15 in E + 3, the fourth cycle after its
  frame_end. A grant in E + 2 would reach the same read. ``a_request_in_run``
  in ``kfs_dedisp_checker`` refuses a request in E + 1, because the run_end
  mark falls there, and ``a_no_request_after_mark`` refuses one in E + 2.
* The run before a restart still writes the accumulator for eight cycles
  after it. A frame that is not the last of its record and ends in
  E_r - 1 has its last write in E_r + 8, and at C below 16 that word may lie
  in the search region. With requests allowed from E_r + 3, ``data_cover``
  reached such an overwrite at step 133 (a commit from C = 1 to C = 16 in
  step 129, a search write of word 61 granted in 132 and the old record's
  write of word 61 in 133). The note lets a run request only from E_r + 9,
  the harness assumes this, ``run_word_kept`` proves that it suffices, and
  ``a_no_request_before_old_writes_end`` asserts it in simulation. The unit
  meets it, because its first write of a run is a value-store write after
  the old run's last value beat or a word A write after the verdict, both
  later than E_r + 12.
* The overlay port needs the frame form of the input. With frames cut short
  by early frame_starts, a datapath read and write of the accumulator meet in
  one cycle and the read is lost, as ``port`` showed at step 11 without that
  input rule. The stream convention excludes it, and the SK unit never sends
  such frames.
* The queue needs pops at least two cycles apart, which APB gives. With pops
  in consecutive cycles an entry fetched from the array becomes the head
  while still in a read stage.

Run time
~~~~~~~~

The times in the jobs table come from single-task runs of ``sby -f -j 1``
on the development machine, beside simulation builds at a load average of
15 to 20. The ``miter`` task, which keeps the control of both filterbanks,
is the longest proof. The ``data`` induction needs no more than 12 steps
because its invariants pin every long-lived state, and the pipeline between
the input and the RAM port is nine cycles deep. The cover tasks take most of
the job's time, because the last cover of ``data_cover`` falls at step 153.
Each task needs less than 0.1 GB.

Limits
~~~~~~

* The proofs run at LOG2_POINTS 10 only. The harness writes its rules and
  invariants in N, C and the word, so they carry over to other sizes, but no
  other size was run.
* The data task follows one word at a time. The word is a free constant, so
  the result holds for every word.
* The search rules are assumptions here. Whether ``kfs_dedisp`` keeps them
  rests on its checker in the top-level tests, which covers the region, both
  marks and the cycles up to E_r + 8.
* The miter compares control and addresses, not data. That the data agree
  rests on the data task and on the RAM wrapper returning the word of each
  read, as its unit test checks.
* The proofs use the flop model of the RAM wrappers with a read latency of
  3. The queue's ``no_read_of_written_word`` shows that the queue does not
  depend on what the register-file macros do for a read of the word written
  in the same cycle.
