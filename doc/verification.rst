=========================
Sirsa-DEMOD Verification
=========================

1 Formal Proofs
===============

The ordering and ownership rules that simulation reaches least often are
proved with SymbiYosys on small configurations. Each proof reads the unit's
RTL through ``read_slang`` and checks it against a harness in ``formal/``
that watches the unit's ports, keeps a reference state of its own and
asserts the rules of the unit's specification. Where a unit's own state has
to be named (FIFO levels, the page table), the harness reads it by
hierarchical name. ``make formal`` runs every proof, prints
``N passed, M failed`` and fails on any proof that fails, errors or runs
past ``FORMAL_TIMEOUT`` (1,500 s). An undecided proof counts as failed.

Three methods are used. PDR (``abc pdr``) and k-induction (``smtbmc``)
prove a property for traces of any length. Bounded model checking
(``abc bmc3``) covers every trace up to the stated number of clocks from
reset, including resets and restarts at any clock in that window. Values
left undefined by an out-of-range select are made free in the proofs,
which can only add behaviour.

1.1 Proofs and Results
----------------------

The proofs and their results are listed in the following table. Depth is
the number of clocks checked from reset, reset clock included.

=================  ===============  ===============================  ======================  ======
Proof              Unit             Properties                       Method                  Result
=================  ===============  ===============================  ======================  ======
``fifo_d2``        ``sir_fifo``     order, loss, duplication, count  PDR, unbounded          pass
``fifo_d3``        ``sir_fifo``     as above, 8 entries              PDR, unbounded          pass
``header``         header decoder   latency, one result per input,   k-induction, unbounded  pass
                                    tag, order
``acq_issue``      symbol issue     spacing, sequence, barrier,      BMC, depth 40           pass
                                    generation
``outbuf_stream``  output buffer    AXI4-Stream hold, terminator     PDR, unbounded          pass
``outbuf_pages``   output buffer    page owned once, none lost       BMC, depth 10           pass
``outbuf_frames``  output buffer    framing, order per TDEST         BMC, depth 12           pass
``cic_order``      CIC bank         one pop per clock, no loss or    BMC, depth 15           pass
                                    duplicate, generation on the bus
``cic_bounds``     CIC bank         wait bound, FIFO and order       BMC, depth 18           pass
                                    queue levels
=================  ===============  ===============================  ======================  ======

A full run takes about 6 minutes on one core, and no proof takes more than
about 90 s. The bounded proofs are set to the largest depth that stays well
inside 180 s on one core. The limit of 1,500 s leaves room for proofs that
run side by side and beside other runs (``acq_issue`` took 754 s of wall
time beside the tests and a layout run, after its checker learned that a
pair written in the barrier symbol's issue clock is not held). PDR did not close the issue, page and CIC proofs within
180 s, and the page and frame proofs of the output buffer become hard for
the solver past 10 clocks because the beats pass through the linked page
table.

1.2 Reduced Configurations
--------------------------

Three proofs run on reduced configurations, because the full ones do not
close in the time allowed. The reduced include files are derived from
``sir_defs.vh`` by ``formal/formal.mk`` at every run, so they follow every
change there. The reductions are listed in the following table.

===============  ============================================================================
Proof            Reduction
===============  ============================================================================
``acq_issue``    4 carriers, carrier field of 2 bits and the tag fields above it moved down
                 by 2 bits. ``sir_acq_issue`` alone, with the queue pointers and read data
                 free.
``outbuf_*``     2 carriers, 4 pages of 2 beats. ``sir_ob_pack`` is replaced by a free beat
                 source that numbers the beats of each carrier and sets the frame flags
                 freely, except that the tail flag is set only on a frame's last beat
                 that does not start a frame. Credits change only at a restart.
``cic_*``        4 carriers, carrier field of 2 bits as above. Each ``sir_cic`` decimator is
                 replaced by a free pair source that pushes at most one pair every 4 clocks
                 (R = 2) into the unit's own ``sir_fifo``, so the plan load is at most 1.
===============  ============================================================================

The units keep their own logic unchanged. In every proof the generation and
settings of a carrier change only in a clock with a restart of that
carrier, as the register file drives them.

1.3 Properties
--------------

The properties are listed in the following table. Each name is the label of
the assertion in the harness.

==============================  ===============================================================
Property                        Statement
==============================  ===============================================================
``a_track_data``                a write chosen by the solver is read back after exactly the
                                items that were ahead of it, with its data
``a_count_ref``                 ``count`` equals writes minus reads since reset or flush, and
                                ``empty`` and ``full`` follow it
``a_one_result_per_input``      ``hd_out_valid`` is ``hd_in_valid`` of 8 clocks before
``a_track_car``, ``_gen``       a header chosen by the solver returns after 8 clocks with its
                                carrier and generation
``a_issue_gap``                 no symbol on ``iss`` in the clock after another
``a_carrier_gap``               at least 8 clocks between two symbols of one carrier, counted
                                from its restart when there is one
``a_seq_order``                 the symbols of a carrier carry ``seq`` 0, 1, 2 and so on from
                                reset or restart
``a_gen_current``               a symbol carries its carrier's current generation, except in
                                the clock of that carrier's restart
``a_barrier``                   no symbol with the barrier's ``seq`` leaves while the barrier
                                holds, from the third clock after ``fs_bar``
``a_valid_held``                TVALID stays high until the beat is taken
``a_payload_held``              TDATA, TUSER, TDEST and TLAST are unchanged while stalled
``a_term_clean``                a terminator has TLAST set and zero TDATA
``a_page_owned_once``           walking the free list, every carrier's chain and every chain
                                waiting to return finds no page twice
``a_page_none_lost``            the same walk finds every page
``a_sof_after_last``            a frame start on a TDEST follows TLAST on that TDEST
``a_frame_continues``           every other beat, terminators included, continues an open frame
``a_tdest_order``               data beats of one TDEST leave in the order they were sent
``a_frame_contiguous``          within a frame no beat is skipped or repeated
``a_one_pop``                   at most one lane FIFO is popped per clock
``a_no_loss_no_dup``            the pairs of a lane leave in push order, none skipped or
                                repeated, except those removed by a restart of the lane
``a_current_gen``               a pair on the bus carries the current generation of its lane,
                                except in the clock of the lane's restart
``a_restart_gen``               a pair on the bus in the clock of its lane's restart carries
                                the generation before that restart
``a_wait_bound``                a pair chosen by the solver is on the bus within 5 clocks of its
                                push (NC + 1 in the reduced bank)
``a_fifo_bound``                no lane FIFO holds more than 1 pair (ceil(NC / 4))
``a_order_room``                the order queue holds at most NC entries
==============================  ===============================================================

2 Assertions in Simulation
==========================

Every proved property is also written as concurrent SVA in a bound checker,
so that it runs in every simulation that compiles ``dv/sva/*.sv``: the
top-level suite of ``make test`` and the unit testbenches whose file lists
name the checker. The assertions of each proof are listed in the following
table by their labels in the simulation copy.

=================================  ====================  ===================================================
Checker                            Bound to              Assertions (property of section 1.3)
=================================  ====================  ===================================================
``sir_fifo_formal_sva.sv``         ``sir_fifo``          ``a_order`` (``a_track_data``), ``a_count_ref``,
                                                         ``a_count_bound``, ``a_empty``, ``a_full``
``sir_header_dec_formal_sva.sv``   ``sir_header_dec``    ``a_one_result_per_input``, ``a_result_tag``
                                                         (``a_track_car``, ``_gen``)
``sir_acq_issue_formal_sva.sv``    ``sir_acq_issue``     ``a_issue_gap``, ``a_carrier_gap``,
                                                         ``a_seq_order``, ``a_gen_current``, ``a_barrier``
``sir_out_buf_formal_sva.sv``      ``sir_out_buf``       ``a_valid_held``, ``a_payload_held``,
                                                         ``a_term_clean``, ``a_sof_after_last``,
                                                         ``a_frame_continues``, ``a_tdest_order``,
                                                         ``a_frame_contiguous``, ``a_page_owned_once``,
                                                         ``a_page_none_lost``
``sir_cic_bank_formal_sva.sv``     ``sir_cic_bank``      ``a_one_pop``, ``a_no_loss_no_dup``,
                                                         ``a_current_gen``, ``a_restart_gen``,
                                                         ``a_wait_bound``
``sir_cic_bank_sva.sv``            ``sir_cic_bank``      ``a_pair_bound`` (``a_fifo_bound``),
                                                         ``a_order_no_overflow`` (``a_order_room``)
=================================  ====================  ===================================================

In simulation the output buffer and the CIC bank are checked on their real
payload against a queue of the beats or pairs stored per carrier, in place
of the numbers that the free sources of the proofs attach. The simulation
copies run at the full configuration, so the CIC wait bound is 17 clocks
from push to bus (16 carriers), a lane FIFO holds at most 4 pairs and the
order queue at most 16 entries.

The page rules walk the page table of the output buffer in every clock, as
the proof does: the free list, the chain of every carrier, every chain
waiting to return after a restart and the page whose last beat is in the
read stage. No page may be found twice (``a_page_owned_once``) and every
page must be found (``a_page_none_lost``). ``a_frame_contiguous`` counts the
beats stored for each frame and requires that a frame closed with TLAST has
sent exactly that many data beats. A frame whose carrier was restarted
while it was open is not counted, because the restart drops its stored
beats. The frame proof's ``a_tdest_used`` only confines the free beat source
of the reduced configuration and has no simulation copy.

3 Coverage
==========

The unit testbenches and the top-level suite of ``make test`` are built with
``--coverage-line`` and ``--coverage-user`` (``UNIT_COV`` and ``TOP_COV``,
both on by default), so one build and run of each gives both the test
results and the coverage. Each unit run writes its coverage file. At the
top level every model writes its own file into ``build/top/coverage`` when
it is finalized, through ``sir_coverage_write`` in ``dv/tb/main.cpp``, which
the final block of ``sir_demod_cover.sv`` calls. The child runs of a test
are therefore counted too, and a file that cannot be written fails the test.
``make coverage`` depends on the unit runs and on ``make test-top``, merges
their files with ``verilator_coverage`` and reports on them. ``COV_UNITS``
and ``TOP_TESTS`` select a subset, by default every unit testbench and every
top-level test except the long ones. A missing unit file stops the merge,
and a run without top-level files fails the report.

Line and branch coverage is reported for the files under ``rtl/`` only, per
unit and in total, against a target of 90% of lines and of branches. The
mixer bank, the CIC bank and the filter engine are left out of the
top-level instrumentation (``dv/coverage/top_coverage.vlt``), because they
run in every clock of every carrier. Their own testbenches measure them.
Every cover point of section 3 of the test plan is listed with its hit
count and the runs that reached it. A point that no run reached fails the
target unless ``dv/tests/known_issues.txt`` lists it with its reason, and a
figure below the target fails it as well.

3.1 Exclusions
--------------

The exclusions are listed in ``dv/coverage/exclusions.txt``, each with its
reason, and the report prints how many lines of each were reached. They are
listed in the following table.

===================================  =====  ===============================================
Lines                                Lines  Reason
===================================  =====  ===============================================
``rtl/regfile/sir_rf_rate_rom.v``    127    generated table of ceil(2^16 / R), one line
13 to 139                                   per ratio, so a missed line is an entry that
                                            no test reads
``rtl/timing/sir_timing_recip.v``    64     generated reciprocal seed table, one line per
13 to 76                                    index
===================================  =====  ===============================================

Top-level runs read 24 of the 127 entries of the rate table and 21 of the
64 seeds, so neither exclusion can be retired.

3.2 Results
-----------

The figures of the last run are listed in the following table, with the
exclusions applied. They were taken with ``make coverage TOP_COV=line`` over
the 12 unit testbenches and all 70 top-level tests of ``make test`` (69
passed, ``top_acq_trials_subset`` failed as listed), on the design before the
frame-sync rules for header ends and replacing detections, the correlator
split, the shared mode-event receiver and the level-step register.

============  =============  =======  =============  =======
Unit          Lines          Share    Branches       Share
============  =============  =======  =============  =======
acq           366 / 369      99.2%    431 / 434      99.3%
carrier       648 / 649      99.8%    733 / 735      99.7%
cic           181 / 181      100.0%   71 / 71        100.0%
common        51 / 51        100.0%   54 / 54        100.0%
demapper      334 / 334      100.0%   378 / 378      100.0%
equalizer     288 / 288      100.0%   362 / 362      100.0%
filter        566 / 580      97.6%    330 / 346      95.4%
frame_sync    1,487 / 1,499  99.2%    1,697 / 1,716  98.9%
header        135 / 135      100.0%   152 / 152      100.0%
mixer         194 / 195      99.5%    63 / 65        96.9%
outbuf        335 / 335      100.0%   421 / 422      99.8%
regfile       328 / 328      100.0%   399 / 399      100.0%
timing        543 / 544      99.8%    632 / 633      99.8%
total         5,456 / 5,488  99.4%    5,723 / 5,767  99.2%
============  =============  =======  =============  =======

The top level adds lines that the unit testbenches leave. The unit builds
and the top-level build name the arms of some branches differently (``if``
and ``elsif`` against ``block``), so a merged branch count is the union of
both namings and is larger than that of the unit runs alone.

Of the 97 cover points, 96 were reached. The other one,
``c_acq_overflow_to_search``, is listed in ``dv/tests/known_issues.txt``
with its reason.

3.3 Cost
--------

The coverage instrumentation was timed on three top-level tests
(``make test-top TOP_TESTS="top_header_three_and_four_errors
top_backpressure_long_stalls top_impair_clip_in_track" TOP_JOBS=2``) with
each build, one build after the other, on the shared 8-core machine. The
machine was loaded by other work, so the builds are compared within each
set of rows. The results are listed in the following table, in seconds of
wall-clock time as the runner prints them.

=====================================  ====  =====  ===========  ===========  ============
Build                                  Load  Build  ``header_``  ``backpr_``  ``impair_``
                                                    ``three_``   ``long_``    ``clip_``
=====================================  ====  =====  ===========  ===========  ============
no coverage, no cover checkers         20    308    11.2         31.5         25.9
cover checkers, ``TOP_COV=``           20    248    11.1         28.7         22.4
``TOP_COV=1``, every unit              20    405    30.1         88.2         70.5
``TOP_COV=1`` (default)                20    378    33.0         81.8         63.4
cover checkers, ``TOP_COV=``           11           8.4          16.0         12.2
``TOP_COV=1`` (default)                11           21.8         42.5         32.5
default and estimator job engine off   11    209    17.3         34.3         26.0
=====================================  ====  =====  ===========  ===========  ============

The cover checkers and the page walk cost nothing measurable. Line and
branch instrumentation makes the top-level tests 2.5 to 2.9 times slower
and doubles the generated C++. Leaving out the three units that run in
every clock saves only about 10%. A profile of the instrumented model puts
the largest share in the frame synchronizer's estimator job engine, and
leaving its files out as well (``sir_fs_est``, ``_lane``, ``_jobs``,
``_slot``, ``_seq``, ``_derot``, ``sir_cordic``) brings the factor to about
2.1. That variant was timed only, and it is not the default.

The run of section 3.2 took 20.5 minutes on 2 cores, of which about 6 for the ten unit testbenches. Scaled to the last
``.ci/run`` (test stage 922 s on 8 cores, of which ``top_multi_full_plan``
took 778 s), the longest top-level test alone would take about 2,000 s, so
the test stage misses the half hour on 8 cores with coverage on. On 2 cores
the whole suite was not run with coverage. From the factor above it would
take well over an hour, which leaves little margin to the two hours.

4 Continuous Integration
========================

``.ci/run`` installs the Debian and Python packages and then runs the
stages listed in the following table, with N the number of cores. Each
stage prints its wall time and the processor time (user and system) of the
processes it waited for, also when it fails, and the run ends with a line
of the same totals for the whole run.

=============  ====================================================  ==========================================
Stage          Command                                               Runs
=============  ====================================================  ==========================================
``lint-elab``  ``make lint elab``                                    lint and elaboration of the whole design
``units``      ``make -jN unit-build``                               builds of the unit testbenches, with
                                                                     coverage
``test``       ``make -jN test-top unit-frame_sync test coverage``   top-level suite (``TOP_JOBS=N``), unit
               with ``UNIT_BUILT=1``                                 testbenches as built, model self-tests,
                                                                     and the coverage report of the unit and
                                                                     top-level runs
``formal``     ``make -jN formal``                                   the nine proofs, after the test stage
``mutants``    ``nice -n 19 make mutants MUTANT_JOBS=N``             the planted-fault table, N rows at a
                                                                     time, beside the test and formal stages
=============  ====================================================  ==========================================

The unit testbenches are built once, in their own stage, because the
planted faults build on them (section 4.2). The test stage then runs them
as built (``UNIT_BUILT=1``), so that it never rebuilds a testbench that a
fault copy is reading. The planted faults start after the unit builds and
run at the lowest priority, so they take only the cores that the tests and
proofs leave idle. On two cores they wait for most of the test stage, so
the wall-clock limit of one fault's run (``MUTANT_TIMEOUT``) is set to what
remains of the two hours of a CI run when the stage starts. The proofs run
after the tests and not beside them, because their time-outs are
wall-clock limits. The test stage names the top-level suite and the
frame-sync unit testbench first, because they take longest, and ``make -j``
starts them ahead of the other unit testbenches.

The top-level runner shares ``TOP_JOBS`` job slots between its tests and
their child runs. A test holds one slot. A test that splits its work into
child runs (``top_multi_full_plan`` runs its shared run and 16 alone runs
so) borrows a free slot for each further run, and a test waiting for a slot
goes ahead of the tests not yet started. Tests start longest first, by the
seconds listed in ``dv/tests/durations.txt``, and a test missing from that
list starts ahead of all. The runner prints the wall time and the processor
time of every test, the latter taken from ``wait4`` so that it includes the
test's child runs, and closes with the totals. Every run writes the list
again with both times to ``build/top/logs/durations.txt``, which can
replace the committed one.

4.1 Processor Time
------------------

CI must also pass on a machine of two cores within its limit of two hours,
so the processor time of a whole run, planted faults included, must stay
under about 120 minutes, and two cores must finish it in about an hour.
The run must therefore stay under about 110 minutes, which leaves room for
new tests.

The last ``.ci/run`` on a clean clone before the changes below ran on the
shared 8-core machine beside a whole-block synthesis. It took 1,767 s of
wall time and 155 minutes of processor time (8,810 s user, 508 s system).
The parts are listed in the following table in seconds of processor time,
user and system together, from the stage lines, the top-level runner and
``make mutants``. The planted faults are reaped during the formal stage, so
their time is taken out of that stage's line.

======================================  =======  ==============================================
Part                                    Seconds  Note
======================================  =======  ==============================================
packages, Python, lint, elaboration     96
top-level tests                         3,031    runner total, longest
                                                 ``top_link_1m_all_mods_mixed_pilots`` 347
top-level build, unit builds and runs,  2,347    of which the frame-sync unit run 372
coverage report, model self-tests
planted-fault builds                    1,761    40 to 160 each, 30 rows
planted-fault runs and proof            1,566    of which the proof of M34 859
planted faults, rest                    15
proofs                                  502      longest ``acq_issue``, 300 s of wall time
total                                   9,318    155 minutes
======================================  =======  ==============================================

The changes made for the budget are listed in the following table. No
check was left out of the suite for them.

==========================================  ===================================================================
Change                                      Where it runs now
==========================================  ===================================================================
``top_multi_full_plan`` (shared run and     long test, ``make full-plan``. ``make test`` runs
16 alone runs)                              ``top_multi_full_plan_subset``, the same shared run with every check
                                            and the alone runs of carriers 0, 1 and 15
``top_impair_leo_drift`` (six frames of     long test, ``make leo-drift``. ``make test`` runs
8 blocks)                                   ``top_impair_leo_drift_short``, the same ramps on six frames of 4
                                            blocks
unit testbenches at ``-O1``                 ``-O0`` except ``frame_sync`` (``UNIT_OPT``, ``UNIT_OPT_<name>``),
                                            because they build for minutes and run for seconds
unit builds, once in ``make test`` and      once, in the ``units`` stage. ``make mutants`` finds them built
once more for each unit's first fault
planted faults, a full unit build each      a copy compiles only the C++ files that its fault changes and takes
                                            the others from ccache (section 4.2)
frame-sync faults, ``-O0`` copies without   copies built as ``make test`` builds the unit (``-O1``, coverage),
coverage, built from scratch                running the case of the testbench that kills each fault
planted faults, whole testbench run         the run ends at the first ``FAIL`` line of the testbench
==========================================  ===================================================================

The parts of a CI run after these changes are listed in the following
table in seconds of processor time. The planted faults were measured with
``python3 dv/mutants/mutants.py run`` on every row but M34, in three sets
with their unit builds, on the shared 8-core machine under a load of about
35, and the other parts are taken from the last run as the last column
says. ``.ci/run`` was not run on the changed suite. The 29 rows gave the
same verdicts as the last run: 27 killed and the 2 waived survivors.

===========================================  ===========  ======================================================
Part                                         Seconds      Basis
===========================================  ===========  ======================================================
packages, Python, lint, elaboration          96           last run
unit builds, ``units`` stage                 about 880    last run, where ``make test`` built them. Measured
                                                          here: 1,135 for eleven, of which ``frame_sync`` 406
top-level build                              691          measured earlier, unchanged
top-level tests                              3,031        last run, unchanged
unit runs, coverage report, model tests      about 780    last run, unit runs 716
proofs                                       502          last run, unchanged
planted faults, 29 copies                    852          measured: builds 722 (``frame_sync`` 56 to 74 each,
                                                          of which Verilator about 50, ``cic`` 17 to 30, the
                                                          others 2 to 16), runs 130 (M07 76, the others 0 to 9)
planted fault M34, proof                     859          last run, unchanged
total                                        about 7,690  128 minutes
===========================================  ===========  ======================================================

The planted faults took 3,342 s in the last run and take about 1,710 s
now. The estimate is still above the 110 minutes, and two cores would
need about 64 minutes at best. The largest remaining parts are the
top-level tests, where a profile of ``top_link_50m_qpsk_pilots`` (``perf``)
puts 98% of the time in the Verilated model and 11% in
``VerilatedContext::assertCtlGet``, the run-time assertion control that
Verilator calls twice for every assertion in every clock, then the proof
of M34 and the builds and runs of the unit testbenches.

Link-time optimization lets GCC inline that call. A top-level build with
``-flto=2`` added to ``-CFLAGS`` and ``-LDFLAGS`` took 901 s of processor
time under a load of about 30, and ``top_link_50m_qpsk_pilots`` used 14.7 s
of processor time on it against 19.2 s on the default build, each the mean of four runs
taken in turn on the loaded machine. The build was timed on that one test
only, not on the suite, and it is not the default.

The changed suite was then run by ``.ci/run`` on a clean clone limited to
two cores (``taskset -c 0,1``) while other work used the other six cores.
It passed in 5,297 s of wall time with 8,409 s of processor time (140
minutes), above the estimate and the budget. Its stages took, in wall and
processor seconds: units 1,446 and 1,239, tests and coverage 3,367 and
6,496, planted faults 3,058 and 1,539 beside the tests, proofs 357 and 580.

4.2 Planted Faults
------------------

Each planted fault is built into its own copy of the unit testbench.
``make mutants`` first builds the unit testbenches of the tree, which costs
nothing when they are up to date, because Verilator skips a build whose
sources are unchanged. Every copy is then built with the options of
``make test`` (``UNIT_OPT``, ``UNIT_VFLAGS``, coverage on) through ccache,
so that it compiles only the C++ files that its fault changes and takes
the others from the cache that the tree's build filled. All rows then run
side by side. Three settings keep the unchanged files of a copy equal to
those of the tree. They are listed in the following table, and a copy
compiles every file when one of them is missing.

=======================================  =================================================================
Setting                                  Reason
=======================================  =================================================================
``--output-groups 0`` (``UNIT_VFLAGS``)  the grouping of the C++ files regroups them after a one-line
                                         change
``-fno-dfg`` (``UNIT_VFLAGS``)           the DFG pass renumbers its temporaries after a one-line change
``UNIT_PCH_FROM``                        GCC writes a different precompiled header on every build, and
                                         ccache keys every object on it. A copy whose generated headers
                                         equal the tree's takes the tree's precompiled headers before it
                                         compiles. A fault that changes a generated header compiles the
                                         whole copy
=======================================  =================================================================

Verilator is therefore run without ``--build``, and make builds its C++
after the precompiled headers are taken. ccache keeps its files in
``build/ccache``, so it works with an empty ``HOME``.

A copy runs its unit testbench, or only the cases named in the test column
of ``dv/mutants/mutants.tsv`` (``unit-frame_sync:<case>``, one run with
``+test=<case>`` each). Each frame-sync case was chosen from trial runs of
the fault on single cases as the cheapest case that killed it. The waived
row M07 runs the two cases that check the load values of first data
symbols. Every unit testbench prints a line starting with ``FAIL`` for each
failed check and ends with a failure once it has printed one, so the run
of a copy is stopped at its first such line and the fault counts as
killed. ``make mutants`` prints the processor time of each row's build and
run and the totals.

A fault is killed by a failing check of its unit testbench or by the
testbench's cycle watchdog. A run that goes past ``MUTANT_TIMEOUT`` (1,800
s of wall-clock time by default) is reported as not killed and timed out.
A time-out, a copy that does not build, a tree build that fails and a row
whose line is gone fail ``make mutants``. A row whose line was rewritten in
the design is retired rather than removed: its ``joined`` field is set to
``no`` and its note gives the reason. A new row is drawn in its place and
joined once a trial run has killed it.

4.3 Known-Issue List
--------------------

A test that fails on the current design stays in the suite and is listed in
``dv/tests/known_issues.txt``. Each line holds three fields separated by
tabs: the name, the expected outcome and the reason. A top-level test is
named as the runner names it, a unit testbench check as
``unit-<unit> <check>`` and a cover point as ``cover <label>``. The outcome
is a text that the failure message must contain. For a top-level test this
is the message of the test's own ``FAIL <test>: <message>`` line, the last
line of its log. For a check of ``make test-model`` it is the check's
detail, and for a unit check the text that its ``FAIL`` line would print. A
cover point is listed with the outcome ``not reached``. The top-level runner
fails on any line without a name, an outcome or a reason, and each other
reader fails on such a line among its own entries.

The verdicts of the top-level runner (``dv/tb/known_list.cpp``) on a
finished test are listed in the following table. Only a ``KNOWN`` verdict
leaves the run passing with a failed test.

==========================================================  ===================================================
Test                                                        Verdict
==========================================================  ===================================================
passed                                                      ``PASS``, noted when the test is listed
exited through its own ``FAIL`` line with a message that    ``KNOWN``, with the message and the reason
contains the listed outcome
killed by a signal, exited with a status other than 0 or    ``FAIL``, listed or not
1, or left no ``FAIL`` line of its own
message names a watchdog, an assertion, a time-out, or a    ``FAIL``, unless the message is exactly the listed
child run that was killed or returned no result             outcome
any other failure                                           ``FAIL``, with the listed outcome when there is one
==========================================================  ===================================================

The model self-test, the equalizer testbench (``unit-equalizer <check>``),
the frame-sync deadline plans (``unit-frame_sync deadline <plan>``) and the
coverage report apply the same rule to their own lines. A unit testbench
that stops on its watchdog or on an assertion fails whatever the list
holds. ``top_runner_known_outcomes`` runs the top-level rule on the exit
statuses and signals of real child processes, on logs of each kind and on
list lines that lack a field, and fails on any verdict other than that of
the table.
