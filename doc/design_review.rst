Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second reading of the plan added the cases in
the second table. Each row gives the failing case, its severity, the fix now in
the design, and the test or run that covers it. Test names are those of the
suite, and top-level cases are scenarios of the top-level test.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - A feedforward multi-path commutator on the PFB's lane order needs
       1.5N-8 delay words, which puts the SRAM total at 46.2 Mbit.
     - serious
     - Eight radix-2² delay-feedback lanes of N/8 points, a lane rotator
       W_N^(l·k1) and a cross-lane 8-point stage. Exactly N-8 delay words and
       output order rev(8t+l).
     - FFT unit test at LOG2_POINTS 10, 11 and 12 against the bit-exact
       model and NumPy, output order checked (``fft_unit``). At 2^17 the FFT
       is checked through ``full_size`` against the model and the white-noise
       target against NumPy (``make targets``), which also runs the FFT unit
       test at 2^17 (``dv/unit/fft/run_full.sh``, six frames bit-exact,
       -74.0 dB against NumPy). SRAM report of
       ``make synth``.
   * - A blanked SK block released nothing, so a channel block missed a dump
       and the next record held two integrations.
     - serious
     - Every SK block end is a release pass. Flagged or blanked channels
       release zeros with a mark, so the integrator dumps on schedule.
     - SK and integrator unit test with blanked and flagged blocks
       (``sk_integrator_unit``). Top-level cases ``taint_first_block`` and
       ``taint_every_block`` (L = M = 64 with a diode switch in every SK
       block, so every record is blanked and still published on schedule).
   * - Parameters switched at different spectra (M at the record base,
       thresholds at the armed spectrum), mixing scales inside one block.
     - serious
     - A commit restarts the block schedule and the filterbank at the armed
       spectrum. Integrations that would mix parameter sets are discarded and
       the record being dumped is aborted.
     - SK and integrator unit test with a restart changing M, L, s2_shift and
       thresholds (``sk_integrator_unit``). Top-level cases
       ``commit_running`` (every group in one commit, M 16 to 64 and back
       with L), ``commit_m_range`` (M 16 to 256 and back with L unchanged,
       each commit inside a ring 0 dump) and ``commit_each`` (one group per
       commit).
   * - A delay-feedback FFT stage finishing frame S-1 with the new shift gives
       even and odd bins different gains.
     - serious
     - Each pipeline point loads its parameters on the first frame that
       carries the new configuration count, and a delay-feedback stage treats
       all results of one frame with one setting.
     - FFT unit test with stage 0's shift changed between back-to-back
       frames (``fft_unit``). Top-level cases ``commit_running``, where every
       stage bit changes, and ``commit_each``.
   * - An asynchronous PPS through a synchronizer starts beams 8 samples
       apart.
     - serious
     - PPS arrives retimed to the sample clock and is registered once, with
       input delays in the SDC.
     - Control unit test of the start cycle after a PPS edge
       (``ctrl_unit``). Top-level cases ``pps_start_early``,
       ``pps_start_late``, ``pps_start_missing``, ``pps_start_busy`` and
       ``pps_start_edge_cycle``, where the noise-diode pin and the PPS latch
       fix the start cycle. The PPS input delay is in the SDC of
       ``make synth``.
   * - A stop left records open, a pending commit that never completed and
       stale RAM contents dumped at the next start.
     - serious
     - Stop aborts open records and cancels a commit that the ingress has not
       taken. After any restart each channel block's first integration is
       written without a dump.
     - SK and integrator unit test with a stop during a dump
       (``sk_integrator_unit``). Control unit test of stop against a pending
       commit (``ctrl_unit``). Top-level cases ``stop_restart`` and
       ``start_held_dump`` (stop during a dump, no stale or partial record
       after the restart), and ``stop_take_cycle`` (stop against a pending
       commit, shadows writable again at once).
   * - An APB write just after rst_n rises completed into a register still in
       reset.
     - serious
     - PREADY, the AXI valids and ADC capture follow the synchronized reset.
     - Control unit test with accesses in the first cycle after rst_n rises
       and after the internal reset releases (``ctrl_unit``). Top-level
       reset probe and case ``reset_first_cycle``, each with an access in
       the first cycle after rst_n rises and one in the first cycle after
       the internal reset releases. Case ``reset_mid_spectrum`` resets with
       samples arriving.
   * - The reorder buffer cannot be single-port with four banks per half,
       because reads and writes hit every bank in every cycle.
     - serious
     - Single-port banks, one stand-in macro each, 32 per half. The bank
       function puts the four reads and four writes of every cycle on eight
       different banks in both mappings and at every frame boundary. The one
       slot read and written in the same cycle (bin N-1) is forwarded.
     - Reorder and separation unit test over both mapping parities, with the
       checker's bank and forward assertions (``separate_unit``). Macro count
       from ``make synth``.
   * - The filterbank accumulator overflows at C=64 and S=256.
     - serious
     - log2 C low bits are rounded off after the channel sum.
     - Filterbank unit test at C=64, S=256 with full-scale input
       (``filterbank_unit``). Top-level case ``fb_wide``.
   * - A steady tone cannot be read to 0.2 dB from 16-bit powers without
       saturating the strong tone, and a steady tone reads SK near 0.
     - serious
     - The two-tone test sets the Stokes shift for the weak channel, lets the
       strong channels saturate and opens the SK thresholds.
     - Two-tone and white-noise targets on the model (``make model``) and
       on the RTL at 2^17 (``make targets``).
   * - A doubled PPS could start a run early, and the first edge after reset
       was unchecked.
     - minor
     - Start only on an edge the checker accepts, after two good edges.
     - Control unit test (``ctrl_unit``). Top-level cases ``pps_doubled``
       and ``pps_start_missing``, and ``pps_start_early`` (armed before the
       checker locks, the third edge starts).
   * - Saturating to -2^17 lets a later negation wrap.
     - minor
     - Saturate to ±(2^17-1).
     - FFT unit test with a full-scale square wave (``fft_unit``).
       Top-level case ``square_overflow``.
   * - Status known only late in a frame could not reach that spectrum's tag.
     - minor
     - Status travels on the frame-end beat and is merged at the next tag
       queue.
     - Ingress unit test with a valid drop late in a frame
       (``ingress_unit``). Top-level case ``valid_drop``.
   * - S2 wraps at M=256 with a small s2_shift.
     - minor
     - S2 saturates and the smallest safe shift per M is specified.
     - SK and integrator unit test below the smallest safe shift
       (``sk_integrator_unit``). Top-level case ``s2_saturation``.
   * - The histogram's single-port RAM cannot read and write every cycle.
     - minor
     - One sample every second cycle, with forwarding on a repeated bin.
     - Ingress unit test with runs of equal samples (``ingress_unit``).
       Top-level case ``histogram``.
   * - The SK comparison at full width costs about 74 multiplier equivalents.
     - minor
     - S1 is normalized to a 16-bit mantissa and a shift, with 16-bit
       thresholds.
     - SK false-alarm target on the model (``make model``) and the RTL
       (``make targets``). Area per unit from ``make synth``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - With the diode toggling at record bases, the rolling boundaries put
       diode-on and diode-off spectra into one record under one diode state.
     - serious
     - The header carries, per channel block, the count of unblanked
       diode-on spectra integrated. For calibration each diode state starts
       at a record base and lasts at least 2L.
     - SK and integrator unit test of the diode-on count
       (``sk_integrator_unit``). Top-level case ``taint_first_block``.
   * - A stop while the commit spectrum is between the FFT and Stokes leaves
       the pipeline with two parameter sets.
     - serious
     - Stop cancels a commit only before the ingress has taken it. A taken
       commit completes as its spectrum drains, and every unit reloads the
       committed set at the next start.
     - Control unit test of stop before and after the commit is taken
       (``ctrl_unit``). Top-level case ``stop_during_commit``.
   * - After one missing PPS edge, every later edge is rejected, because it is
       measured from the last accepted edge.
     - serious
     - Edges are measured against the flywheel's expected edge, which
       advances by one period when an edge is missing.
     - Control unit test of a missing edge followed by good edges
       (``ctrl_unit``). Top-level cases ``pps_missing`` and
       ``pps_start_missing``.
   * - After a start or commit the filterbank uses old or random mask bits
       until each channel block's first evaluation.
     - serious
     - One mask-valid flop per channel block, cleared at the restart spectrum
       and set after that block's first evaluation. While it is clear, no
       channel of the block is masked.
     - SK and integrator unit test of the mask after a restart
       (``sk_integrator_unit``). Top-level case ``commit_running`` (masked
       channel counts of the filterbank records around the first commit).
   * - A commit armed at spectrum 0, 1 or 2 never completes, because the PFB
       does not emit the warm-up spectra.
     - serious
     - Units switch on the first frame whose configuration count is new, not
       on the spectrum number, so the first emitted frame carries the commit.
     - Control unit test arming spectrum 0 before a start (``ctrl_unit``).
       Ingress unit test with commits at spectra 0 and 2 (``ingress_unit``).
       Top-level cases ``commit_warmup`` (spectrum 1) and
       ``commit_pending_arm_stopped`` (spectrum 0).

Later findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - An APB access to a table data window with address bits [1:0] not zero
       reached the table unit and moved the window index without PSLVERR.
     - minor
     - The table path requires an aligned address, like every register.
     - Formal job ``ctrl`` (``misaligned_refused``) and its SVA twin in the
       control unit test (``ctrl_unit``).
   * - The interface promised BREADY high from the first cycle out of reset,
       but the DMA raises it from a flop one cycle later.
     - minor
     - The DMA note states that BREADY rises in the cycle after the internal
       reset releases, so no response can be taken by logic still in reset.
     - Top-level AXI slave check on every case, which wants BREADY high in
       every cycle out of reset except the first one after the internal
       reset releases (``top_level``). Case ``reset_first_cycle``, in which
       the slave offers a response from the cycle rst_n rises to the first
       cycle after each release, and BREADY must stay low.
   * - STAT_FFT_OVERFLOW added one per cycle with any stage overflow pulse, so
       one clipped spectrum counted once per clipping cycle, and clips of two
       spectra in flight in one cycle counted once together.
     - minor
     - The counter takes ``status.fft_overflow`` on the FFT's output frame_end
       beat, once per spectrum, in the frame's own order.
     - Control unit test of the counter (``ctrl_unit``). FFT unit test of
       ``status.fft_overflow`` per frame against the model (``fft_unit``).
       Counter against the model in top-level cases ``square_overflow``
       (every spectrum clipped) and ``commit_m_range`` (spectra clipped by
       pulsed RFI).
   * - A table unit that never answers holds PREADY low for good and hangs
       the APB bus.
     - minor
     - Control drops a request that has waited 64 cycles and ends the access
       with PSLVERR in cycle a+65.
     - Formal job ``ctrl`` (``access_bounded``), its SVA twin, and control
       unit tests of a silent, a last-cycle and a late unit while stopped,
       running and just after reset (``ctrl_unit``).
   * - A STOP write in the cycle of the accepted edge that a START_PPS waits
       for cleared the run state but still sent the start pulse, so the
       ingress ran one spectrum while STATUS showed a stopped block.
     - minor
     - The STOP write blocks the start pulse in that cycle.
     - Control unit test of a STOP in the edge cycle (``ctrl_unit``).
       Top-level case ``pps_start_edge_cycle``.
   * - Diode transition spectra of a run stopped inside a transition carried
       into spectrum 0 of the next run and blanked its first SK blocks.
     - minor
     - Transitions end with the run.
     - Ingress unit test of a run stopped inside a transition
       (``ingress_unit``).
   * - Two or more aborted records without bursts, followed by responses that
       return back to back, left an aborted slot at the DMA's publish
       pointer, so head moved to the wrong record end and every later record
       of the ring published one record late. Found by an induction
       counterexample of the formal job.
     - serious
     - A publication takes the first issued slot that is not aborted and
       frees the aborted slots before it.
     - DMA unit test ``burstless_abort`` (``dma_unit``). Formal job ``dma``
       (``slot0`` and ``slot1``, unbounded for one ring each, and
       ``system``, bounded at 28 cycles) and the SVA twins
       ``a_publish_slot0`` and ``a_publish_slot1`` in every test.
   * - A run of exactly four spectra read idle 16 cycles after its last pin
       beat, while its one spectrum was inside the FFT, because
       ``chain_busy`` saw only the stream valids between units. A START held
       in that drain started at once, and the old spectrum reached the
       filterbank after the new run's start. Found while deriving the drain
       bound of the interface note.
     - serious
     - The FFT and the separation report a frame they hold between its last
       input beat and its first output beat (``fft_busy``,
       ``separate_busy``), and ``chain_busy`` includes both.
     - Drain assertions ``a_drain_not_early`` and ``a_drain_not_late`` of
       ``kfs_top_checker`` in every top-level case. Busy assertions in the
       FFT and separation checkers (``fft_unit``, ``separate_unit``).
       Scenario ``start_held_four`` (held START after a four-spectrum run,
       with new settings, start cycle and STATUS checked against the model).
   * - An ARM accepted after a start but before the start's count had
       reached every unit loaded the armed values into ``cfg`` while units
       were still to load it under the start's count. A START, then an ARM
       for A = 40 with a new Stokes shift 40 cycles after spectrum 0 began,
       gave spectra 3 to 39 the armed shift in records that claim the
       start's count. A STOP that left the start's spectra in flight, then
       an ARM for the next run, did the same.
     - serious
     - STATUS.START_LOADING is set by the start pulse and clears when the
       filterbank count has moved from its value at the start, or when the
       chain is idle and the ingress count has moved. An ARM in the start
       pulse cycle or while the flag is set is refused with PSLVERR and
       changes nothing. A review of the first form of the rule, which
       waited for the start's own count, showed that a commit armed while
       stopped and taken in the PFB warm-up left the flag set for good,
       because the filterbank never sees that count.
     - Control unit case ``test_start_loading`` (``ctrl_unit``), with ARMs
       after START, START_PPS and a held START, in the pulse cycle, in the
       clear cycle and the cycle after, a short run, a commit taken in the
       warm-up and a reset. Formal job
       ``ctrl`` (``loading_rule``, ``arm_never_while_loading``,
       ``bank_held_while_loading``) and the checker twins. Top-level cases
       ``arm_after_start`` and ``arm_after_short_run``.

Review of the single-port reorder buffer
----------------------------------------

The move of the reorder buffer from two-port to single-port banks changed a
unit's memory organisation, so the changed plan was reviewed by a reviewer
who had only the requirements and the plan. The reviewer modelled the bank
function and the read-then-write schedule over four frames with both mapping
parities at LOG2_POINTS 6 to 17, found no bank conflict and no wrong read, and
reported the cases below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - The plan issued reads only one cycle after incoming beats, so the last
       frame before a stop would never be read, and after a reset the first
       pass would read a buffer written under the other mapping (at 2^10,
       channels 0 to 7 would get bins 0, 256, 128, 384, 64, 320, 192, 448).
     - serious
     - No change to the design. The read pass of a frame starts at its
       frame_end and runs for one frame whether or not input arrives, both
       mapping parities toggle only at a frame_end, and a reset clears them
       with the output valid, so nothing is read before a whole frame has been
       written. The reorder and separation note states the drain and reset
       rules.
     - Top-level cases ``stop_restart``, ``reset_mid_spectrum`` and
       ``reset_first_cycle``. Reorder and separation unit test with resets in
       its stimulus (``separate_unit``).
   * - Channel k pairs with the high-half word read one lane earlier, so a
       second holding register is needed besides the forward of bin N-1.
     - minor
     - No change. The one-word carry of the previous cycle's lane 3 high
       word was already in the design and is kept. Channel 0 pairs with
       itself.
     - Reorder and separation unit test against its model
       (``separate_unit``).
   * - The plan counted the wrapper's port registers but not the write
       registers of the second stage.
     - minor
     - The cell area is measured instead of estimated.
     - ``make synth`` (``kfs_separate`` cell area in the synthesis note).

Review of the table access tag and the stray write response
-----------------------------------------------------------

Two protocol rules were added to the plan: a tag on every table request that
control matches against the answer, and the handling of a write response
that comes with no burst outstanding. The changed plan was reviewed by a
reviewer who had only the requirements and the two rules. Both faults rated
serious need an AXI slave that breaks the AXI4 rules.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - A 4-bit tag repeats every 16 requests. A unit that keeps a request
       after control has withdrawn it could answer the 17th request with
       the old data, and a unit that detected new requests by comparing tags
       would miss one 16 requests later.
     - serious
     - No change to the design. A unit starts an access only on a request
       it has not answered, the request is low for at least three cycles
       between accesses, and every unit answers from a fixed pipeline of a
       few cycles. The residue (an answer more than 15 accesses late) is in
       the README known issues.
     - Control unit test ``test_table_late_answer`` (``ctrl_unit``). Tag
       assertions in the control, PFB, ingress and filterbank checkers.
   * - A done and the timeout in the same cycle had no stated order, and a
       write that times out may still be carried out.
     - minor
     - A done with the access's tag in cycle a+64 completes the access. The
       Table windows section of the interface note says that a timed-out
       write may have taken effect.
     - Control unit test of the timeout in every state (``ctrl_unit``).
   * - A slave that answers a burst in the cycle of its own AW handshake
       gives a stray response, and the burst then stays outstanding, so error
       recovery waits for a response that never comes.
     - serious
     - No change. A B handshake cannot legally come before the cycle after
       the AW and WLAST handshakes. The DMA detects a response with nothing
       outstanding only, and the README lists the other slave faults as
       undetected.
     - Top-level cases ``stray_response``, ``stray_response_busy`` and
       ``halt_aw_cycle``. DMA unit cases ``stray_response`` and ``aw_cycle``
       (``dma_unit``).
   * - A slave that answers a burst before its WLAST, or answers a burst
       twice, makes the DMA publish a record whose last words are not yet
       written.
     - serious
     - No change, for the same reason. Listed in the README known issues.
     - Replaced by the write response rule below. DMA unit case
       ``before_wlast`` (``dma_unit``). Top-level cases
       ``halt_before_wlast``, ``halt_duplicate_idle`` and
       ``halt_duplicate_busy``. A second answer that comes after a later
       burst's WLAST stays undetected and has no test.
   * - Records discarded by the error recovery of a stray response were not
       said to be counted.
     - minor
     - They are counted as dropped, as for every error response (Output DMA
       note, AXI error).
     - Top-level case ``stray_response`` (drop counters against the model).

Review of the write response rule
---------------------------------

The DMA now checks every write response against the burst it answers, and a
response that breaks AXI4 halts the DMA until reset. This rule replaces the
"No change" rows on the stray write response in the section above. The
changed plan was reviewed by a reviewer who had only the requirements and
the rule. One case stays undetected and is in the README known issues: a
slave that answers one burst twice while a later burst has already sent its
WLAST, because responses on one AXI ID carry no name.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - Resuming after an illegal response. An early response may have its
       real twin still to come, so later responses are credited to the
       wrong burst and a record is published before its header is written.
     - serious
     - A response with no burst waiting, before its burst's AW or WLAST
       handshake, with BID not 0 or with EXOKAY is a protocol error. The DMA
       halts until reset: no new AW, the presented AW and the data of
       accepted bursts sent, later responses ignored, nothing published, and
       every unpublished and later record dropped. STATUS.AXI_HALTED shows
       it.
     - DMA unit cases ``stray_response``, ``aw_cycle``, ``wlast_cycle``,
       ``before_wlast``, ``bid`` and ``recovery_fault`` (``dma_unit``). Formal
       job ``dma`` (``write``, free slave). Checker assertions
       ``a_answer_legal`` and ``a_halt_*``. Top-level cases
       ``stray_response``, ``stray_response_busy``, ``halt_aw_cycle``,
       ``halt_wlast_cycle``, ``halt_before_wlast``, ``halt_duplicate_idle``,
       ``halt_duplicate_busy``, ``halt_bid`` and ``halt_in_recovery``.
   * - An AW presented but not accepted when recovery ends would lose its
       data.
     - serious
     - Checked and not a fault of the design. The outstanding count takes a
       burst when it is taken from a ring, so recovery already waited for
       the presented AW's handshake, data and response. The Output DMA note
       now states it, and the halt keeps the same rule.
     - DMA unit cases ``presented_error`` and ``presented_halt``
       (``dma_unit``). Formal job ``dma`` (``write``, flush drains the bus)
       and ``a_flush_idle``. Top-level cases ``halt_aw_cycle``,
       ``halt_wlast_cycle``, ``halt_exokay`` and ``halt_in_recovery``, in
       which the slave holds AWREADY and WREADY low after the fault.
   * - EXOKAY to a write with AWLOCK 0 was taken as success.
     - minor
     - EXOKAY is a protocol error.
     - DMA unit case ``exokay`` (``dma_unit``). Top-level case
       ``halt_exokay``.
   * - A reset of the DMA alone would leave the slave with stale bursts.
     - minor
     - The interface note states that the AXI port shares the block's reset
       with the interconnect. The block has one reset domain.
     - DMA unit case ``reset`` (``dma_unit``). Top-level cases
       ``reset_mid_spectrum``, ``reset_first_cycle`` and
       ``halt_reset_running``.
   * - Counting of records lost in recovery and at a halt was unclear.
     - minor
     - Each lost record is counted once, at a stated step and cycle (Output
       DMA note, AXI error and Protocol error and halt).
     - Published plus dropped equals records sent in every DMA unit case,
       the drop pulse cycle of records refused after a halt, and the
       top-level drop counters against the model.
   * - A filterbank frame broken after a few beats and followed within
       about seven cycles by a new enabled run: the abort, 25 cycles after
       the break, fell inside the new run's record (or, after a long broken
       spectrum, the new record started before the old one ended).
     - minor
     - The abort is not tied to the broken record, and the SK unit never
       breaks a frame, so the Filterbank note (Records) states an input
       rule: the next frame starts 25 cycles or more after the first cycle
       without input valid. The checker asserts it (``a_break_gap``).
     - Filterbank unit test, broken spectra followed by a run 25 to 27
       cycles later at 8 bits. A scratch copy with the gap at 5 fires
       ``a_break_gap``.
   * - With L = M, a commit or stop within the L/16 spectra after the last
       SK block of a record ends (A from B + 31L/16 + 1 to B + 2L for the
       record with base B) lost that complete ring 0 record without a
       count, because its dump begins only at B + 2L.
     - minor
     - The integrator marks a complete record whose dump has not begun, and a
       restart or stop that finds the mark sends a start beat with abort,
       which the DMA refuses and counts in STAT_DROPPED0 and the next ring 0
       header. Every pulse clears the mark, so a loss is counted once
       (Long integrator note, Dump and record).
     - Top-level cases ``commit_before_dump`` (both window edges and the
       middle, and one spectrum short of complete) and ``stop_before_dump``
       (both edges, one short, and the open dump aborted), cover points
       ``restart_before_dump`` and ``stop_before_dump``, unit cases
       ``lost_restart`` and ``lost_stop``, checker assertion
       ``a_lost_record``, model tests
       ``schedule_complete_record_lost_before_dump`` and
       ``chain_counts_record_lost_before_dump``.

Review of the count of a record lost before its dump
----------------------------------------------------

The integrator now counts a complete ring 0 record that a restart or a stop
discards before its dump begins (L = M), with a refused start beat to the
DMA. The changed plan was reviewed by a reviewer who had only the
requirements, the plan and the changed notes. It recomputed the window
edges from the block schedule and found them right.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - L = M = 64, a stop with its last spectrum at 192 and a later START:
       the mark was held until block 0 opened the record, which never
       happens, so the start's restart pulse found it still set and the
       record was counted twice.
     - serious
     - Every ``restart`` and ``stop`` pulse clears the mark after testing
       it, and so does reset.
     - ``stop_before_dump`` (five runs, each started after a stop, three of
       them inside or at the edge of the window), unit case ``lost_stop``,
       STAT_DROPPED0 against the model.
   * - A commit at A = B + 31L/16 + 1: the previous record ends its last
       dump pass just before the pulse, and the plan did not say where the
       counting beat leaves. A beat inside the open record would abort it,
       and a header reload would corrupt its header.
     - serious
     - Pulses pass through the same four-stage control pipeline as release
       beats, so the beat leaves at least one cycle after the previous
       ``record_end``, and it never reloads the header (Long integrator
       note, Dump and record and Header).
     - ``commit_before_dump`` (A = 699, lower edge, the record before it
       published whole), ``stop_before_dump`` (last spectrum 191), unit
       case ``lost_restart``.
   * - The same case: the interface note put the count in the next
       published header, which is the record that ended just before the
       loss, whose header was taken before the count.
     - minor
     - The count lands in the ``drop_count`` of the next ring 0 record that
       completes after the loss (interface note, Commit).
     - ``commit_before_dump``, the header of record 510 without the loss
       at 699, against the model.
   * - The integrator checker asserted that abort only ends an open record,
       and the DMA's input rule read as if a start beat with abort were
       counted twice.
     - minor
     - The checker allows the beat only where its own count of complete
       and begun integrations expects it (``a_lost_record``), and the
       Output DMA note (Input beats) counts a start beat with abort and no
       open record once.
     - ``a_lost_record`` fired on a scratch copy without the beat, and the
       abort assertion fired on one that set the mark for L = 2M.

Review of the transient search
------------------------------

The transient search is the first item of the later work. It is one new unit,
``kfs_dedisp``, beside the filterbank, and it keeps its buffers in the part of
the filterbank accumulator that a filterbank of N/32 channels or fewer leaves
idle. Because it changes the architecture, the plan was reviewed twice. The
covers below are cases and assertions of the Transient search note (Tests and
Checker). The top-level cases among them run in the suite, except
``search_reference``, which runs in ``make targets``.

Plan of the search
~~~~~~~~~~~~~~~~~~

The plan of the search was reviewed by a reviewer who had only the
requirements, the plan and the Filterbank and Interface notes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - The first plan kept the delay curve and the value store in gain
       entries N/32 and up. With gains loaded for C = 1, a run at C = 16 with
       the search and a commit back to C = 1 scaled 12,288 output channels by
       delay values and old samples, and a full gain load while stopped
       overwrote the curve.
     - serious
     - The gain table is not shared. The value store lies in the
       accumulator's search region, which the filterbank never reads before
       writing it in a record, and the curve has a RAM of its own.
     - ``search_channel_change`` (C = 16 with the search to C = 1 and back,
       every filterbank record against the model) and ``search_gain_curve``.
   * - The walk of record A - 1 ran into spectrum A. A commit from C = 16
       with the search to C = 1 let the walk add into words that the
       filterbank had just written, so the first ring 1 record after it was
       corrupt, and a commit from S = 4 with 192 trials to S = 1 overran the
       two-sample store.
     - serious
     - The search's run ends where the filterbank's does. The filterbank
       grants nothing in the run end cycle E, the unit abandons the walk, the
       admission, its queued requests and its reads in flight in E + 1, and
       it pushes the held candidate in E + 2, inside the filterbank's busy
       time.
     - ``search_channel_change``, ``search_rate_change``, ``search_commit``,
       ``search_stop`` and ``dedisp_run_unit``. Checker assertions on grants (none
       in a cycle E or while C < 16) and on requests around the run end.
   * - With the curve loaded for 4,096 channels, a commit to C = 32 checked
       only the first half of the curve and admitted the search, and a pulse
       was smeared and found at the wrong trial.
     - serious
     - The host writes SEARCH_CURVE_COUNT, and a restart refuses the search
       (CHANNELS) unless V equals it.
     - ``search_refusals`` (a commit that changes C under a curve loaded for
       another V).
   * - The opening write assumed a channel with delay 0. With the reference
       frequency at the band edge the top channel had u = 40, so every trial
       with k_d >= 820 never opened a bin and summed over laps of its ring.
     - serious
     - The channels with the trial's smallest delay m_d open the output time,
       and adds into output times below -m_d are skipped.
     - ``search_pulse_offset`` (m_d > 0 for all trials) against the model
       and the NumPy brute force. ``dedisp_walk_unit`` (m_d > 0, skipped adds).
   * - A host that waited for CHAIN_BUSY to fall after a STOP and then wrote
       a new curve changed it under the groups still walking the last
       record, so the candidate pushed at the stop could be false.
     - serious
     - The walk ends with the filterbank's run, as above, so nothing of the
       search runs once the chain is idle. Curve and SEARCH_CURVE_COUNT
       writes are refused with PSLVERR unless the chain is stopped and idle.
     - ``search_curve_access`` (curve writes in the first cycles after
       CHAIN_BUSY falls after a STOP, pushed candidates against the model)
       and ``search_stop``.
   * - Only 184,960 bits are left under the SRAM limit by ``make synth``, so
       every array of the search counts.
     - minor
     - The curve (65,536 bits) and the queue (8,192 bits) are the only new
       arrays, and the per-trial state lies in the overlay. The total is
       43,888,768 bits.
     - SRAM total of ``make synth``.
   * - A rate estimate that counted channel steps only was optimistic,
       because read-modify-writes bunch at the low-frequency end of an f^-2
       curve.
     - minor
     - The RATE check models the port per group, and the reference
       configuration (V = 4,096, S = 2, N_DM = 64, W = 8, delays 0 to 819)
       is admitted with 16(X + 2) = 399,712 of 491,310.
     - ``search_reference`` (``make targets``) and ``search_heaviest``, with
       the walk-rule and walk-deadline assertions.
   * - At S = 1 the next record starts a few cycles after the previous one
       ends, so a deadline at its start leaves the walk almost no time.
     - minor
     - The deadline is the close mark of the following record, and the rate
       budget is 15(S.N/8 - 14).
     - Walk-deadline assertion in every search case. ``search_heaviest`` at
       S = 1 (7,392 of 7,470 at LOG2_POINTS 12) and ``search_heaviest_13``
       at S = 1 (15,104 of 15,150 at 13).
   * - A boxcar that reads x[t - 2^(W-1)] after the same walk's opening write
       needs one bin more than D_d + 2^(W-1).
     - minor
     - B_d = 8 ceil((D_d - m_d + E_W)/8) with E_W = max(2^(W-1) + 1, 8).
     - ``dedisp_boxcar_unit`` (W = 8 at the largest D that fits) and
       ``dedisp_walk_unit`` (the smallest rings).
   * - Stale history after a restart left a lasting offset in the running
       sums.
     - minor
     - Samples before the run's first output time count as zero. The
       running sums start from 0 and the history term is 0 until the count
       reaches the boxcar's width.
     - ``search_commit_stale`` and ``dedisp_boxcar_unit`` (zero history before
       the first output time).
   * - A switching noise diode steps the power of every channel and gave
       about 366 false candidates a second.
     - minor
     - The search is refused (DIODE) while the diode switches.
     - ``search_refusals`` (a switching diode).
   * - The queue cannot sit in the overlay, whose port has the lowest
       priority, because an APB read after a pop has no wait state.
     - minor
     - The queue is a 64 x 128 ``kfs_ram_1r1w`` array of its own, with the
       head prefetched into flops.
     - ``search_queue_full`` and ``dedisp_queue_unit`` (pops on consecutive APB
       accesses), and the checker's shadow queue.

Unit note
~~~~~~~~~

The Transient search note, with the search parts of the Filterbank and
Interface notes, was then reviewed by a reviewer who had only the
requirements and the changed plan. The reviewer redid the fit and rate
arithmetic over N_DM, W and dk at LOG2_POINTS 12 and 13, modelled the ring
bin by bin with wraps for W = 1 to 8, and checked the dedispersion and running
sums against a brute force. These were right, and so were the reference
configuration, the bit widths, the merge and push rules and the SRAM total.
Claims that depend on the RTL were not checked: the busy time to E + 7, the
32 and 64 fixed cycles, the staging depth, the queue prefetch and the verdict
latency. The last eight rows are rules that the note left unstated or stated
twice.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - The note said the fit binds first at the test sizes. It does not: at
       LOG2_POINTS 12 with S = 2, N_DM = 64, W = 1 and dk = 0 fit in 204 of
       240 words, but 16(X + 2) = 22,016 exceeds 15,150. The heaviest test
       loads reached only 60% and 49% of the budget, so the walk deadline was
       never stressed, and the per-cycle rule behind the rate check was
       asserted only through the deadline.
     - minor
     - The sentence is gone. Sizes gives the heaviest admitted load per size
       and S from a sweep of the admission formulas (7,392 of 7,470 and
       14,656 of 15,150 at 12, 15,104 of 15,150 and 30,176 of 30,510 at 13),
       and the checker counts the cycles of each walk that are none of a
       channel step, a grant and a filterbank access (at most 32G + 64).
     - ``search_heaviest`` and ``search_heaviest_13`` (the four loads),
       ``search_refusals`` (a search that fits but fails RATE), the walk-rule
       assertion and the cover point of a walk that ends within 64 cycles of
       its deadline, which no top-level case reaches (Coverage note, Cover
       points).
   * - Several run-end cases could not happen at the top level. At S = 1 a
       STOP or commit ends the run after a record close, when the walk has
       ended, and at S = 2 no admitted search at LOG2_POINTS 12 or 13 is
       sure to walk longer than N/8 - 13 cycles. The admission ends within
       one spectrum at these sizes, and the chain never breaks a frame.
     - minor
     - Tests states the condition. ``search_commit`` and ``search_stop``
       also run at LOG2_POINTS 12 with S = 3 and N_DM = 64, where every walk
       takes at least 512 channel steps. A new unit test, ``dedisp_run_unit``,
       drives the value marks directly for the other cases, and the cover
       points name the test that reaches them.
     - ``search_commit``, ``search_stop`` and ``dedisp_run_unit``.
   * - At a commit the record that closes in E - 1 sends value beats up to
       E + 12, after the new run's restart mark in E + 1. Taken as record 0
       of the new run, they would fill slot 0 with old values and give F_0
       the old record's spectrum, so every spectrum number of the new run
       would be wrong.
     - serious
     - A run's values begin with the first ``record_start`` beat after its
       restart mark, and F_0 comes from the first ``record_end`` beat after
       that. Earlier beats are ignored.
     - Checker assertion on value-store writes and F_0 after a restart
       mark. ``search_commit`` (the new run's spectrum numbers against the
       model), ``search_commit_stale`` and ``dedisp_run_unit``.
   * - A host read CANDIDATE_DATA0 from an empty queue, a push landed before
       its next read, and CANDIDATE_DATA1 to 3 returned the new entry, which
       the CANDIDATE_DATA3 read popped. Word 0 was lost with no count or
       error.
     - serious
     - No change to the design. The host reads CANDIDATE_LEVEL first and
       reads an entry only while the level it read is 1 or more, so the head
       cannot change before its own pop (Interface note, Transient search).
       The torn read is listed in Requests that meet.
     - The APB host of every search case follows the rule, and
       ``dedisp_queue_unit`` reads an empty queue with a push in the same cycle.
   * - ``search_pulse_offset`` did not give m_d > 0 for every trial. With
       k_0 = 0 trial 0 has every delay 0, and any trial with
       k_d.u_min < 2^15 rounds m_d to 0.
     - minor
     - The case requires k_0.u_min >= 2^15.
     - ``search_pulse_offset`` and the cover point of m_d > 0 for all
       trials.
   * - The Buffer section said a wrapped walk ends in a lower word. It ends
       in a higher one: with W = 1, D_d = 20, m_d = 0, B_d = 32 and
       t_in = 36 the walk starts at bin 4 in word 0 and ends at bin 16 in
       word 2. The rule that at least 7 spare bins keep a walk from visiting
       a word twice was right, and 7 is the minimum.
     - minor
     - Reworded.
     - ``dedisp_walk_unit`` (ring wraps, the smallest rings at W of 3 or less) and
       the assertion that no lane writes one word twice in a time sample.
   * - The note did not say what the walk includes, although the rate proof
       counts the last group's boxcar writes and the selection of P.
     - minor
     - The walk ends when the last group's boxcar step has written its state
       words and P has been selected (Runs and time samples).
     - Walk-deadline and walk-rule assertions, ``search_heaviest``.
   * - At a commit the run_end and restart marks both fall in E + 1, and for
       that cycle the request rule and the push of the old run's held
       candidate were unclear.
     - minor
     - No request in the cycle of either mark or in the cycle after it. The
       old run's candidate is kept through the restart mark and pushed in
       E + 2, while the new run loads its settings and starts its admission
       in E + 1 (Run end, Overlay port use).
     - Request assertion. ``dedisp_run_unit`` (both marks in one cycle with a read
       in flight) and ``search_commit``.
   * - A close mark in E, which comes with every STOP or commit at S = 1, was
       not said to be merged.
     - minor
     - That merge counts and its step-4 push goes out in E + 1. The push in
       E + 2 happens only if a candidate is still held, so two pushes never
       meet.
     - Push assertion, ``search_commit`` at S = 1, and the cover points of
       both pushes.
   * - The status and interrupt of a run that ends before its verdict were
       not given. A refused run with N_DM = 256 at LOG2_POINTS 10 or 11
       outlasts a one-spectrum run.
     - minor
     - The admission is abandoned without an event, and SEARCH_STATUS reads
       0 until the next run's verdict.
     - Status assertion and ``dedisp_run_unit`` (run ends at every offset into
       the admission).
   * - After a run ended, "both fields hold" conflicted with SEARCHING
       ending at the run_end mark.
     - minor
     - One rule in both notes: every restart mark clears the fields, a
       verdict sets them, and the run_end mark clears SEARCHING while REFUSED
       and REASON hold to the next restart mark.
     - Status assertion. SEARCH_STATUS after the run end against the model
       in ``search_stop`` and ``search_refusals``.
   * - The width of t_in was not given. A 16-bit count that wraps after
       65,536 records (2.8 s at full size with S = 1) would skip adds.
     - minor
     - t_in has 16 bits and saturates at 65,535. The skip and completion
       tests compare it with values of at most 4,095, so they stay right.
     - The t_in assertion and ``dedisp_run_unit`` (a run of more than 65,536
       time samples).
   * - "Whenever check 1 passes" read as if the value store were written
       with ``search_enable`` = 0.
     - minor
     - Value-store writes need ``search_enable`` = 1 and check 1 to pass, and
       begin with the run's first ``record_start`` beat.
     - Request assertion in every top-level case, most of which run with
       the search off. ``search_refusals`` (FILTERBANK).
   * - The prose said mu and sigma switch to shift a once n reaches 2^a and
       called the early values running means. The formulas switch mu at
       n = 2^a - 1 and sigma at n = 2^a, and the early weights are uneven.
     - minor
     - Prose corrected, formulas unchanged.
     - ``dedisp_boxcar_unit`` (the warm-up edge) against the reference model.

Run end in the RTL
~~~~~~~~~~~~~~~~~~

A cycle-by-cycle reading of the search's RTL against the Run end and
Admission sections of the Transient search note found two faults. Both are
fixed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - A refusal whose verdict comes in the cycle in which a value beat
       completes a value-store word (LOG2_POINTS 12, C = 16, S = 1,
       SEARCH_CURVE_COUNT not V, verdict CHANNELS in E_r + 139). The port
       empties its store queue only after a cycle without store writes
       enabled, so the refused run wrote the word in the cycle after its
       verdict (21 of 48 such runs).
     - serious
     - The refusal stops value-store writes in its own cycle.
     - ``a_no_request_unsearched``, and ``dedisp_run_unit``
       (``refusal_store`` fails on it with the fix undone on a copy).
   * - A run_end mark in the cycle of the admission's verdict pulse. The
       curve's verdict output stayed high in that cycle, against the rule
       that no verdict comes in a run_end mark's cycle. Status and events
       were right, because the run control ignores that verdict.
     - minor
     - The verdict output is gated by the abandon of the admission.
     - ``a_verdict_in_run``, and ``dedisp_run_unit`` (``admission_end``
       fails on it with the fix undone on a copy).
