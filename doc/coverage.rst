Coverage
========

We measure line and branch coverage of the RTL with Verilator's own
instrumentation, and we check the test plan's cover points with a module bound
into the top-level testbench. ``make coverage`` runs the whole flow
(``scripts/coverage.sh``). It fails when a figure is below 90%, when a cover
point is missed, and when any of its checks cannot run. The coverage figures
in this note come from ``make coverage`` and the CI run times from ``.ci/run``.

Method
------

The flow copies the source tree to ``build/coverage/tree`` and runs there every
test of ``dv/tests/suite.txt``, with the same runner and the same pass, fail and
known-issue report as ``make test``. This run is the only run of the suite in
``make ci``. The copy gives one consistent snapshot and keeps the coverage
builds apart from the ordinary ones in ``build/``. Every test run by a shell
script under ``dv/`` builds RTL and must write coverage data. The reference
model's own tests, which are Python, and the constraint check ``link_hold``
in ``syn/`` build none.

- Every test script reads ``COVERAGE_DIR``. When it is set, the Verilator build
  adds ``--coverage-line --coverage-user`` and each simulation writes its
  database to ``COVERAGE_DIR/<test>_<run>.dat``.
- The top-level build then also compiles ``dv/tb/kfs_cover.sv``, which binds
  the cover points into ``kfs_top``.
- ``verilator_coverage`` merges the databases into
  ``build/coverage/merged.dat``, with an lcov copy in ``merged.info``.
- Verilator puts a line point on every statement block (each case item is a
  block of its own) and a branch point on each arm of an ``if`` and of a
  ``?:``. A source line is covered when a hit point spans it. Branches are the
  ``if`` and ``?:`` arms and the case items, and each is covered when it was
  hit.
- One source position counts once. Instances, sizes and tests are merged, so a
  position is covered when any of them reached it.
- Only files under ``rtl/`` count, without the bound checkers
  (``*_checker.sv``).

Note that Verilator instruments only what it elaborates. A generate branch
that no tested size selects has no points and is missing from the figures
rather than counted as uncovered. The unit tests run at LOG2_POINTS 10 to 12,
except the twiddle test (10 to 17), the DMA throughput runs (14) and the
search's curve, walk and boxcar tests (up to 13). The top level runs at 10,
12 and 13.

The script fails when:

- a test of the suite fails, or a test that builds RTL writes no database,
- a line of the merged database is not understood,
- an exclusion has no reason, matches no point, or matches a point that was hit,
- a file under ``rtl/`` has no points and no whole-file entry, or has points
  and a whole-file entry,
- the total line or branch coverage is below 90%,
- a cover point of ``kfs_cover.sv`` is absent from the database or has a count
  of zero.

``COVERAGE_REPORT_ONLY=1`` repeats the report on the last run, and ``TESTS``
limits the run to named tests of the suite, as it does for ``make test``.

Run time in CI
--------------

``make ci`` starts the formal jobs, which run side by side, and runs lint,
elab, coverage and the mutants one after another beside them. The mutants
wait for the coverage run, because a mutant test that overruns its time
limit on a loaded machine counts as a survivor.
The top-level suite comes first in ``dv/tests/suite.txt``, so it starts at
once, and four tests of the suite run at a time (``TEST_JOBS``). The
top-level testbench is built with Verilator ``-j`` at half the cores
(``KFS_TB_BUILD_JOBS``), and its scenarios also run on half the cores
(``KFS_TB_JOBS``). Unit test builds and the four mutant workers keep ``-j 2``.
The time limits of the suite and of the formal jobs only catch a hang.

The last run of ``.ci/run`` was on a clean clone of commit 65f48a5 with
CI=true and an empty HOME, beside two to four layout runs on eight cores. It
passed in 2,498 s.

========  =================  ====================================================
Step      Wall time          Result
========  =================  ====================================================
lint      38 s               pass
elab      49 s               pass
coverage  1,455 s            21 of 21 tests pass, the top-level suite 110 of 110
                             runs
mutants   949 s              47 of 48 caught, row 22 proved equivalent
formal    beside the others  36 of 36 tasks pass
========  =================  ====================================================

The longest tests of the run were ``top_level`` (1,013 s), ``ram_unit``
(926 s) and ``ctrl_unit`` (624 s). The run missed the aim of half an hour,
and no run of this tree was made on an otherwise idle machine.

Exclusions
----------

Each line of ``dv/coverage/exclusions.txt`` gives a file, a selector and the
reason. The selector is a line, a range (``first-last``), a regular expression
between slashes matched against the source text, or ``*`` for a file that has
no points at all. A file whose every point is excluded by line entries
(``kfs_fft``, which only wires its stages apart from two constant
functions) needs no whole-file entry. A selector may end in ``@`` and a list of Verilator point
names (``if``, ``elsif``, ``else``, ``case``) to pick single arms of a line.
The current entries are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Code
     - Reason
   * - ``kfs_pkg``, ``kfs_macro_pkg``
     - Packages whose functions only run during elaboration (no points).
   * - ``kfs_ram_sp_macro``, ``kfs_ram_rf_macro``, ``kfs_dma``, ``kfs_top``,
       ``kfs_pfb``, ``kfs_fft_rotator``, ``kfs_fft_lane_rotator``,
       ``kfs_stokes``, ``kfs_sk``, ``kfs_separate``
     - Generate blocks, instances and wiring only (no points).
   * - ``has_rotator`` and ``stage_latency`` in ``kfs_fft``
     - Constant functions that size the tag delay, never called at run time.
   * - Fine-index default arms of ``kfs_twiddle_table``
     - The fine index is zero-extended and every table lists all of its values.
   * - Size default arm of ``kfs_twiddle_table``
     - Sizes outside 10 to 17 are refused at elaboration.
   * - State default arms in the DMA and in the filterbank table
     - Reset registers that only ever hold named states.
   * - Clamps in ``halve`` of ``kfs_separate_pair``
     - The FFT output lies within +/-131,071, and half of a sum of two such
       values rounds to even inside that range.

The entries remove 29 points. The default arm of the size-16 coarse twiddle
table is not excluded, because the unreset index register can hold a value
past the table at power-up.

Results
-------

The figures below are from the last ``.ci/run``, in which ``fft_unit``
stopped at its time limit after its sizes 10 and 11 had written their data
(see Run time in CI).

==========  ==================  ==================
Unit        Lines               Branches
==========  ==================  ==================
common      64/66 (97.0%)       16/18 (88.9%)
ctrl        602/606 (99.3%)     271/273 (99.3%)
dedisp      1302/1320 (98.6%)   406/417 (97.4%)
dma         618/622 (99.4%)     280/285 (98.2%)
fft         332/336 (98.8%)     106/106 (100.0%)
filterbank  417/417 (100.0%)    128/129 (99.2%)
ingress     640/649 (98.6%)     372/384 (96.9%)
integrator  147/147 (100.0%)    36/36 (100.0%)
pfb         154/154 (100.0%)    36/36 (100.0%)
separate    161/161 (100.0%)    51/51 (100.0%)
sk          330/330 (100.0%)    94/94 (100.0%)
stokes      123/124 (99.2%)     33/34 (97.1%)
**total**   4890/4932 (99.1%)   1829/1863 (98.2%)
==========  ==================  ==================

The twiddle tables are one constant per entry bit, so they hold few points.
Without the two generated constant tables (``kfs_twiddle_table``,
``kfs_ingress_sine_table``) the hand-written RTL reaches 4634/4663 lines
(99.4%) and 1582/1607 branches (98.4%).

Both totals pass the 90% mark, and ``make coverage`` passes. One cover
point is listed with its reason in ``dv/coverage/known_missed.txt``,
reported as known and not counted as a miss (see Cover points below).
``filterbank_record_aborted`` is reached only in the filterbank unit test,
because no top-level stimulus can reach it.

Gaps
----

The least-covered files, and the tests that would reach them:

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 48

   * - File
     - Lines
     - Branches
     - Missing, and what would reach it
   * - ``kfs_ingress_sine_table``
     - 233/258 (90%)
     - 231/256 (90%)
     - 25 table entries that the test tones never visit. A tone whose step
       walks every quarter-wave index would reach them.
   * - ``kfs_ram_read_mux``
     - 24/26 (92%)
     - 6/8 (75%)
     - The body of the row-select function ``row_of``, shared by both RAM
       wrappers. The macro build of the RAM wrapper test calls it on every
       access, but its branch is on a parameter, and the merged data show no
       hit on its lines. We have not found out why.
   * - ``kfs_ingress_source``
     - 98/98 (100%)
     - 18/20 (90%)
     - Clipping of tone plus noise. A test-source case at full amplitude would
       reach it.
   * - ``kfs_filterbank_table``
     - 48/48 (100%)
     - 21/23 (91%)
     - A table access while the RAM port is busy.

The coverage build of the control unit test adds ``-Wno-UNOPTFLAT``, because
with coverage on Verilator reports a combinational loop from ``pps_accept``
through the testbench, which the ordinary build does not show.

Single points also remain open in the histogram (a bin count at full scale),
the Stokes unit (a per-spectrum saturation count above 65,535, which needs
LOG2_POINTS 15 or more), the wrap of the DMA FIFO row pointers, the ring reload with a
negative difference, and one implicit ``else`` in the ring's burst former.

Cover points
------------

``dv/tb/kfs_cover.sv`` names the cover points of the top level, and
``tb_dedisp_run_cover`` in ``dv/unit/dedisp/run`` those of the search's
run-control unit test, which reaches run ends that the top level cannot.
They are taken from the unit specifications and the design review.
``make coverage`` counts both, and a point named in both counts once with
its hits added.

=============================  ==================================================  =======
Cover point                    Condition                                           Count
=============================  ==================================================  =======
``commit_while_running``       the ingress takes an armed commit while running     38
``commit_completed``           a commit reaches the last unit                      38
``late_arm_refused``           an arm of a passed spectrum is refused              3
``start_on_pps``               a start is taken on an accepted PPS edge            11
``pps_missing_flagged``        a missing PPS edge is flagged                       17
``pps_doubled_flagged``        a doubled PPS edge is flagged                       11
``apb_error_response``         an APB access ends with PSLVERR                     64
``table_write_refused``        a unit refuses a table access                       15
``pfb_coef_answer_at_bound``   the PFB answers a coefficient read in cycle r+4,    2,204
                               its bound, where r is the request's first cycle
``histogram_answer_at_bound``  the ingress answers a histogram request in r+4,     516
                               its bound
``fb_gain_answered``           the filterbank answers a gain table request         38,429
``interrupt_raised``           the interrupt output rises                          138
``drain_at_stop_bound``        the chain first goes idle exactly B cycles after    3
                               a STOP's access cycle
``reset_while_running``        rst_n is asserted while the chain runs              44
``zero_filled_cycle``          a lane valid drops while running                    17
``histogram_forwarded``        two histogram samples meet on one bin               488
``fft_stage_overflow``         an FFT stage saturates                              50,677
``stokes_saturated``           a Stokes product saturates                          2,312
``sk_block_blanked``           a release pass carries a blanked SK block           2,280
``sk_block_blanked_by_diode``  the blanked block holds a diode transition          1,928
``sk_block_flagged``           a release pass carries a flagged channel            1,651
``sk_s2_saturated``            a released S2 sum is at full scale                  384
``stop_during_dump``           a stop reaches the integrator with a record open    79
``restart_mid_record``         a restart reaches it with a record open             14
``integrator_record_aborted``  the integrator aborts a record                      89
``restart_before_dump``        a restart drops a complete record before its dump   3
``stop_before_dump``           a stop drops a complete record before its dump      4
``filterbank_record_aborted``  the filterbank aborts a record                      0
``ring_full_drop_integrator``  ring 0 refuses a record for lack of space           28
``ring_full_drop_filterbank``  ring 1 refuses a record for lack of space           3
``fifo_overflow_aborted``      a record is aborted on a FIFO overflow              2
``both_rings_offer``           both rings offer a burst in one cycle               2,400
``outstanding_at_limit``       32 bursts are outstanding                           3,772
``axi_error_taken``            a write response carries an error                   13
``publish_after_axi_error``    a record is published after error recovery          243
=============================  ==================================================  =======

The missed point of this run, ``filterbank_record_aborted``, is reached in the
filterbank unit test but in no top-level scenario, for the reason given in
``dv/coverage/known_missed.txt``.

The transient search added 25 points at the top level and 9 in
``dedisp_run_unit`` (``search_*``), which the Transient search note lists
under Checker. The counts above come from the run before them, so the table
does not give them. Every one of them is reached in the last ``.ci/run``,
``search_walk_near_deadline`` only in ``dedisp_run_unit``.

Most hits of ``pfb_coef_answer_at_bound`` come from ``coef_readback``, one
for each of its coefficient reads while stopped. The filterbank
point covers any answer rather than one at its bound of r+8, because r+8
needs a datapath gain read in both waiting cycles of a write, and the chain's
gain reads never fall that way. The filterbank unit test reaches r+7.

Mutants
-------

``make mutants`` (``scripts/mutants.py run``) applies each row of
``dv/mutants/mutants.tsv`` to a copy of the tree and runs the test named in
the row. A row is killed when its test fails. A survivor needs a line in
``dv/mutants/waived.txt`` with its reason, and when the reason names an
``.eqy`` file the row must also be proved equivalent. For each such row the
script builds ``build/mutant_eqy/mutant_<id>``, with ``gold`` linked to
``rtl/`` and ``gate`` a copy of ``rtl/`` with the row applied, and runs eqy
there. The run fails unless eqy reports PASS. A failed or undecided proof, a
time-out, a missing eqy or proof file and a row whose line is gone all count
as failures.

The table has 48 rows, 24 in control logic and 24 in data. The first 30 held
18 rows in control logic and 12 in data, and six data rows (ids 35 to 40, in
the Stokes, ingress, PFB, separation and SK units) were drawn afterwards to
bring the table to half. The transient search added rows 41 to 52 (below).
Row 39 issues extra reads on a single-port bank whose data the unit
discards, and only the separation checker's assertions catch it. The unit
test's data checks pass on it with the checker unbound.

Row 22 is the one survivor. It changes the restart value of
``ended_integ_first`` in ``kfs_sk_schedule`` from 0 to 1. The field is
rewritten together with ``release_due`` on every pass of an open block and is
read only when ``release_due`` is set, so the restart value never reaches an
output. ``dv/mutants/mutant_22.eqy`` proves the mutant equivalent to the RTL
at LOG2_POINTS 10, the smallest size.

- ``release_due`` and ``ended_integ_first`` of all 16 block states are left
  out of the match. Their registers therefore fall into the partition that
  reads them (``pass_s2``, ``pass_push_s2``, ``ctrl_q``, ``mask_valid_q`` and
  the selected block state), which is named ``release``.
- A combinational match cannot close that partition, because after a restart
  the two designs hold different values in these registers until the block's
  next pass. It is proved with eqy's ``sby`` strategy and ``abc pdr``, which
  is unbounded.
- The other partitions have all their registers matched. They are proved by
  temporal induction with eqy's ``sat`` strategy, and ``sby`` is their
  fallback.
- The file lists the bit positions of the two fields (bits 74 and 72 of each
  76-bit block state). If the block state changes, the listed bits no longer
  cover ``ended_integ_first`` and the proof fails, so the file must be updated
  with the structure.

We checked that the proof can fail. Two other restart values of the same
structure, both of which are read, were applied one at a time in place of
row 22 and run with the same file. Both copies were then deleted.

===============================================  ===================================  =========
Gate                                             eqy result                           Wall time
===============================================  ===================================  =========
row 22, ``ended_integ_first`` restarts at 1      PASS                                 50 s
``release_due`` restarts at 1 (control)          FAIL in ``release`` on ``ctrl_q``,   53 s
                                                 second cycle of the trace
``fresh`` restarts at 0 (control)                FAIL in ``release`` on the selected  73 s
                                                 block state, first cycle
===============================================  ===================================  =========

The times are from single runs at ``nice -n 10`` beside layout runs, with eqy
at ``-j 2``. ``python3 scripts/mutants.py run 22``, which runs the row's test
and then the proof, took 92 s, 43 s of it for the proof. In the last ``.ci/run`` the proof passed in 50 s.

The transient search added rows 41 to 52, drawn with the script's fixed seed
and four lines to a draw, two in control logic and two in data. The
``dedisp`` draw took its lines from every file of ``rtl/dedisp`` except the
checker. The filterbank and control draws were given only the lines that the
search added to ``kfs_filterbank``, ``kfs_filterbank_pack`` and ``kfs_ctrl``
(the value tap, the overlay port, the search registers and the read select
that carries them), because the script draws from a whole unit. The order of
the lines and the fault of each row are the script's own. Each row runs the
unit test that reaches its line, and none needs a top-level case.

All 12 rows are caught. Rows 42, 45, 47 and 51 first fail on an assertion of a
checker. We ran these four again with Verilator's ``--no-assert``, and the
testbench's own checks then fail on each of them, on row 51 only through the
watchdog.

===  ==================================================  ============  ===================================  =====
Row  Fault                                               Test          First failure                        Time
===  ==================================================  ============  ===================================  =====
41   ``kfs_dedisp_curve`` takes a table request when     curve unit    answer tags and error bits           17 s
     none is presented
42   ``kfs_dedisp_curve`` answers every table but its    curve unit    answer checker, answer bound         17 s
     own
43   ``kfs_dedisp_walk_lane`` subtracts the bin word     walk unit     a word written twice in one          30 s
     from the trial's base                                             time sample
44   ``kfs_dedisp_boxcar`` sets the sign bit of the      boxcar unit   scores against the model             11 s
     scaled sum
45   the tap's close mark is set at the end of every     filterbank    checker, record end after the        20 s
     spectrum                                            unit          close mark
46   the overlay is granted on every request, and on     filterbank    grant in reset                       20 s
     free cycles at C >= 16 without one                  unit
47   the overlay is granted on any request while the     filterbank    checker, grant outside an open       20 s
     filterbank is enabled, whatever C and the           unit          search run
     datapath's use
48   the tap marks a record start on every group but     filterbank    tap record framing                   21 s
     the first                                           unit
49   ``PPS_LATCH_SPECTRUM_HI`` is placed on every        control unit  register read checks                 80 s
     read but its own
50   ``STATUS`` is placed on every read but its own      control unit  register read checks                 78 s
51   ``SEARCH_CURVE_COUNT`` is decoded at every          control unit  checker, curve count written         78 s
     address but its own                                               only by its own write
52   PRDATA ANDs the setup and access read data          control unit  register read checks                 77 s
===  ==================================================  ============  ===================================  =====

The times are for one row with ``nice -n 10`` beside layout runs, and include
the copy of the tree and the lint build that the script makes for each row.
Row 43 was drawn in ``kfs_dedisp_walk`` and followed its line into
``kfs_dedisp_walk_lane`` when the walk was split for layout.
