=============================================================
Montbretia lockstep and rollback subsystem coverage datasheet
=============================================================

.. sectnum::

Method
======

Code coverage of the lockstep subsystem is measured by Verilator on the
subsystem's own testbenches. ``make coverage`` calls
``scripts/code_coverage.py ls``, which rebuilds each selected bench with
``--coverage-line --coverage-user`` under ``build/coverage_ls``, runs its
tests, merges the data of every simulation with ``verilator_coverage`` and
prints the figures. The benches, their builds, the top-level configurations
and the test lists are imported from the runners, so a test added to a
runner is measured without any change here. Each top-level test runs in a
process of its own with the runner's build arguments, seed and plusargs.
Its time limit is twice the runner's, because an instrumented model runs
slower.

The runs are listed below.

==========================  =================================================
Bench                       Builds and tests
==========================  =================================================
``dv/ls/unit/scan``         every build (default, c8_l2, c1_l50, c64_l1024,
                            c1_l2, c32_l7 and c2_l23), every test
``dv/ls/tests`` (top)       default, delay1, delay3, no_scan, short, chain2,
                            chain1, pad1, pad2, pad4, groups16 and odd,
                            every test of each
==========================  =================================================

The wide configuration (64 chains of 1,024 cells) is left out to keep the
run short. Its split store path, with more chains than a store word holds,
is measured by the scan bench's c64_l1024 build, and the listed runs leave
no line, branch or cover point for it to add. ``scripts/code_coverage.py ls
--all`` measures it as well.

Only the RTL files in ``rtl/`` are counted, that is the subsystem's units,
its package and the shared wrappers ``mlb_clock_gate``, ``mlb_ram_sp`` and
``mlb_reset_sync``. The checkers in ``rtl/sva``, the testbench, the
interfaces and the top level, which holds continuous assignments only, are
not. A point is identified by its file, line, column and kind, and its
counts are summed over every instance and every build, so a generate branch
counts once it is taken in any build.

Metrics
=======

Lines, branches and the conditions that fail the run are those of the
Montbretia-LBIST coverage datasheet (section Metrics), with the subsystem's
files and ``dv/code_coverage/ls_exclusions.txt``. Annotated sources are
written to ``build/coverage_ls/annotated``.

A top-level test listed in ``dv/ls/tests/known_failures.txt`` that fails is
reported as a known issue and does not fail the run, as in the top-level
runner, and its data is merged. A listed test that passes fails the run.

Every simulation starts from a random state, and the synchronized reset
reaches the logic two edges after time zero. The default arm of the
sequencer's state case is taken in those first cycles when the state
register powers up with one of the six unused encodings, so it is covered
and needs no exclusion. The arm stays in the RTL to give synthesis and such
a power-up a defined recovery state.

Results
=======

The table gives the figures that ``make coverage`` measured on the RTL
committed with this datasheet, after the exclusions of section 4. All 150
simulations merged passed.

====================  ==============  =======  ==============  ========
File                  Lines           Line     Branches        Branch
====================  ==============  =======  ==============  ========
mlb_clock_gate.sv       3 / 3         100 %      2 / 2         100 %
mlb_ls_cmp.sv          40 / 40        100 %     10 / 10        100 %
mlb_ls_occ.sv          26 / 26        100 %     14 / 14        100 %
mlb_ls_pkg.sv           4 / 4         100 %      0 / 0         n/a
mlb_ls_regs.sv         74 / 74        100 %     19 / 19        100 %
mlb_ls_scan.sv         62 / 62        100 %     38 / 38        100 %
mlb_ls_seq.sv          96 / 96        100 %     58 / 58        100 %
mlb_ls_stagger.sv      12 / 12        100 %      0 / 0         n/a
mlb_ls_store.sv        14 / 14        100 %      4 / 4         100 %
mlb_ram_sp.sv           6 / 6         100 %      4 / 4         100 %
mlb_reset_sync.sv       3 / 3         100 %      0 / 0         n/a
Total                 340 / 340       100 %    149 / 149       100 %
====================  ==============  =======  ==============  ========

The four package lines are the bodies of ``bank_words()`` and
``pad_bits()``, which the scan path's checker calls at run time to mask the
pad bits of the last store word.

The regression without the tests of section 5 already reaches these line and
branch figures. Those tests add cover points only.

Exclusions
==========

Exclusions are kept in ``dv/code_coverage/ls_exclusions.txt`` as a file and
line followed by the reason. Four points are excluded, and none of them can
be hit by any stimulus.

====================  ======  ===============================================
File                  Line    Point and reason
====================  ======  ===============================================
mlb_ls_pkg.sv         132     ``bank_addr_bits()``, called only for the
                              store's ``WORD_ADDR_WIDTH``
mlb_ls_pkg.sv         137     ``crc_rate()``, called only for the scan path's
                              ``RATE``
mlb_ls_pkg.sv         147     ``post_cycles()``, called only for the clock
                              control's ``POST``
mlb_ls_occ.sv         94      default arm of the shift engine's case, whose
                              four states fill their 2-bit encoding
====================  ======  ===============================================

Verilator instruments the body of each of the three package functions, but
every call sets a localparam at elaboration, so the point is never reached
in simulation. Should a checker or a unit call one of them at run time, the
point is hit and the run fails until its entry is removed. Line numbers of
an entry must be updated when the RTL above them moves. A stale entry fails
the run rather than excluding some other line.

Cover points
============

The subsystem's test plan cover points are listed in
``dv/code_coverage/ls_cover_points.txt`` in the format of the LBIST's
``cover_points.txt``. The script binds one checker per module into the
sequencer, the register file and the compare unit, and compiles it into
the coverage builds only. A cover property counts only from the seventh
edge of clk in each simulation, because the flops and the synchronized
reset start from random values and an earlier sample could show a state
that no stimulus made.

The groups and their hit counts in the measured run are given below. Every
one of the 90 points was hit.

==========================  ===========================================  ===============
Group                       Points                                       Fewest hits
==========================  ===========================================  ===============
Sequencer states            every state entered (10 points)              28 (FATAL)
Sequencer exits             RUN to a checkpoint, mismatch in RUN,        1 (state
                            CKPT_QUIESCE and CKPT_STOP (also in the      difference at
                            last stop cycle), late quiesce, commit,      the limit)
                            state difference below and at the limit,
                            each rollback wait left and timed out,
                            recovery_ack before the pair stops,
                            restore and core reset, good and failing
                            CRC, release, limit reached (also at
                            ROLLBACK_LIMIT 0), rst_n in a checkpoint,
                            a rollback and FATAL, STATUS.ROLLBACKS
                            at 15 (28 points)
Commands and meets          CKPT, SELFTEST, INJECT and CLEAR_ROLLBACKS   1 (most points)
                            each accepted in a cycle with a due timer
                            and in the cycle of a mismatch event, the
                            timer meeting a mismatch, a pending
                            checkpoint held by a self-test (10 points)
Refused transfers           unmapped read and write, unaligned address,  1 (SELFTEST
                            partial pstrb, read-only register, CTRL      during a
                            and timeouts outside RUN and FATAL, no or    self-test)
                            several command bits, CKPT outside RUN and
                            without chains, SELFTEST outside RUN, with
                            COMPARE_ON low and during a self-test,
                            INJECT refused by state and by GROUP,
                            CLEAR_ROLLBACKS outside RUN, and a read of
                            COMMAND (17 points)
EVENTS and FIRST_MISMATCH   every EVENTS bit set and cleared, a set      1 (three clears
                            meeting its clearing write, irq high,        and both meets)
                            FIRST_MISMATCH loaded and kept, a clearing
                            write meeting a mismatch event (17 points)
Count saturation            CKPT_COUNT, ROLLBACK_COUNT and               2 (each)
                            MISMATCH_COUNT counting at 0xFFFF
Self-test and injection     self-test pass, fail and cut short by a      2 (fail)
                            mismatch, INJECT in the first and the last
                            group
==========================  ===========================================  ===============

The regression missed 17 points, which have their own tests in
``dv/ls/tests/test_ls_coverage_gaps.py``. They run in the short
configuration, and two of them also in no_scan. Each test checks its result
against a rule of the datasheet, and the cycle checker compares every
output with the model in every cycle.

* ``test_rollbacks_saturate`` runs 15 rollbacks under ROLLBACK_LIMIT 15.
  STATUS.ROLLBACKS must read 15, and the next mismatch must end in FATAL
  with cause LIMIT.
* ``test_counts_saturate`` loads 0xFFFE into the three counts and into the
  model's counts through the hierarchy, because 65,000 real rollbacks would
  take far too long. Three checkpoints and three rollbacks follow, and every
  count must stop at 0xFFFF. The assertions are switched off for the cycle
  of the load and the two cycles after it.
* ``test_inject_and_clear_meet_timer`` and
  ``test_inject_and_clear_meet_mismatch`` place INJECT and
  CLEAR_ROLLBACKS in the cycle in which the timer falls due and in the
  cycle of a mismatch event. The injection must be taken inside the
  checkpoint, and a command in the mismatch cycle must have no effect.
* ``test_selftest_meets_timer_and_mismatch`` does the same for SELFTEST.
  The checkpoint must wait for the self-test, and a SELFTEST in the
  mismatch cycle must start nothing.
* ``test_selftest_refusals`` writes SELFTEST and INJECT during a self-test
  and SELFTEST while COMPARE_ON is low after a rollback, all refused.
* ``test_events_clear_each`` clears CKPT_LATE, CKPT_DONE and FATAL one at a
  time and writes EVENTS in the cycle in which FATAL is set, which must
  leave the bit set.
* ``test_state_difference_at_limit`` makes a hidden upset under
  ROLLBACK_LIMIT 0. The checkpoint must end in FATAL with cause LIMIT, set
  CKPT_DIFF and FATAL, and leave FIRST_MISMATCH at zero.
* ``test_first_mismatch_clear_meets_event`` empties FIRST_MISMATCH in the
  cycle of a mismatch event, after which the register must hold the group
  of that event.

A run that rebuilds every bench took 14 minutes on three job slots of a
shared machine, with the proofs running beside it. When the sources are unchanged the builds are reused, and
the run takes under three minutes.
