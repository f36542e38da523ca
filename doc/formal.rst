Formal proofs
=============

We prove the control unit's shadow-register commit and APB progress with
SymbiYosys, and the DMA's record atomicity and outstanding-write tracking in a
job of its own. ``formal/run.sh`` runs every ``formal/*/*.sby`` job, keeps the
work directories in ``build/formal/`` and exits non-zero unless every task
ends as its job expects (PASS, or FAIL for a task marked ``expect fail``). A
task that is undecided or runs past its time limit is a failure.

Jobs
----

==================  =========  ===============  ==========  ==================
Job and task        Engine     Kind             Depth       Result
==================  =========  ===============  ==========  ==================
ctrl ``prove``      abc pdr    unbounded proof  none        PASS
ctrl ``cover``      smtbmc     reachability     72 cycles   PASS, 8 of 8
                    (yices)                                 reached
dma ``bmc``         abc bmc3   bounded          28 cycles   PASS
dma ``narrow``      abc bmc3   bounded          44 cycles   PASS
dma ``reach``       abc bmc3   expected fail    44 cycles   FAIL, as expected
==================  =========  ===============  ==========  ==================

The control job takes two to three minutes. The whole run took 14 minutes on
the shared machine, almost all of it in the DMA's ``narrow`` task. The DMA
note gives that job's environment and properties.

Each property is also a concurrent assertion in ``rtl/ctrl/kfs_ctrl_checker.sv``
(the twins), which the control unit testbench binds and runs with
``dv/unit/ctrl/run.sh``. The DMA twins are in ``rtl/dma/kfs_dma_checker.sv``.

Control harness
---------------

``formal/ctrl/kfs_ctrl_formal.sv`` instantiates ``kfs_ctrl`` at LOG2_POINTS
10. Only the PPS checker's sample offset depends on the size, and no property
reads it. The statistics events, FFT overflow, DMA head, interrupt and event
inputs are tied to zero because no property reads the counters or the
interrupt. Every other input is free, with these assumptions:

* The harness starts in reset. After that ``rst_n`` is free, so a reset can
  fall in any cycle, in the middle of an access or of a commit.
* The APB host follows APB4. PENABLE is high only with PSEL, a setup cycle is
  followed by an access cycle, address, direction, data and strobes are held
  from the setup cycle until PREADY, and PENABLE is low in the cycle after an
  access completes.
* A unit answers only a request with its own table id. It may answer late or
  never.

The chain inputs (``ingress_ctrl_running``, ``ingress_ctrl_spectrum``,
``ingress_ctrl_commit_taken``, both config counts and ``chain_busy``) and the
PPS pin are free and unrelated to each other, so the properties hold for any
ingress, including one that pulses a take while nothing is armed. A property
that compares a value with the cycle before is checked only when the reset
was released in both cycles.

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

The first proof run failed ``misaligned_refused``. A table data access at an
address with bits [1:0] not zero (a write to 0x060E, for example) went to the
table, moved the window index and completed without PSLVERR when the unit
accepted it. The register decode now takes the table path only for aligned
addresses, so such an access is unmapped, gets PSLVERR and changes nothing.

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
