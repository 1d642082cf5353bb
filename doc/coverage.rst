===================================
Montbretia-LBIST coverage datasheet
===================================

.. sectnum::

Method
======

Code coverage is measured by Verilator on the same testbenches that the
regression runs. ``make coverage`` calls ``scripts/code_coverage.py``, which
rebuilds each bench with ``--coverage-line --coverage-user`` under
``build/coverage``, runs its tests, merges the data of every simulation
with ``verilator_coverage`` and prints the figures. The test benches,
their build lists and their test lists are imported from the runners, so
a test added to a runner is measured without any change here.

The runs are listed below.

=====================  ====================================================
Bench                  Builds
=====================  ====================================================
``dv/unit/wsp``        par, serial
``dv/unit/seq``        default, nosig_noedt
``dv/unit/regs``       default, chains64_nosig, chains8
``dv/tests`` (top)     default, two
=====================  ====================================================

The top-level configurations long and edt_nopar are left out to keep the
run short. They add no line, branch or cover point that the listed runs
miss. The fourstate configuration runs on Icarus and gives no coverage
data.

Only the units in ``rtl/*.sv`` are counted. The checkers in ``rtl/sva``,
the testbench, the packages and the interfaces are not. A point is
identified by its file, line, column and kind, and its counts are summed
over every instance and every build, so a generate branch counts once it is
taken in any build.

Metrics
=======

A source line is covered when at least one point that spans it is hit.
Verilator places line points in procedural blocks only. Continuous
assignments carry no point, so ``mlb_cmp``, ``mlb_prpg``, ``mlb_edt`` and
``mlb_top`` contribute few lines, and their logic is checked by the model
comparisons instead. Branches are every arm of ``if`` and ``?:`` and every
``case`` item, including an ``if`` without ``else``.

The run fails (non-zero exit) in any of these cases:

- line or branch coverage below 90 %,
- a test that fails, or a simulation that writes no coverage data,
- an exclusion whose line holds no point, or an excluded point that is hit,
- a cover point that is not hit, or a cover point that cannot be built.

Per-file figures, the uncovered lines and the uncovered branches are
printed. Annotated sources are written to ``build/coverage/annotated``.

Results
=======

The table gives the figures that ``make coverage`` measured on the
current RTL.

====================  ==============  =======  ==============  ========
File                  Lines           Line     Branches        Branch
====================  ==============  =======  ==============  ========
mlb_clock_gate.sv       3 / 3         100 %      2 / 2         100 %
mlb_cmp.sv              8 / 8         100 %      0 / 0         n/a
mlb_edt.sv             13 / 13        100 %      0 / 0         n/a
mlb_occ.sv             70 / 70        100 %     19 / 19        100 %
mlb_prpg.sv             7 / 7         100 %      2 / 2         100 %
mlb_regs.sv           101 / 101       100 %     36 / 36        100 %
mlb_regs_racc.sv       22 / 22        100 %     21 / 21        100 %
mlb_reset_sync.sv       3 / 3         100 %      0 / 0         n/a
mlb_seq.sv            198 / 198       100 %    107 / 107       100 %
mlb_sig_ring.sv         2 / 2         100 %      0 / 0         n/a
mlb_sync.sv             7 / 7         100 %      2 / 2         100 %
mlb_top.sv              1 / 1         100 %      2 / 2         100 %
mlb_wbr.sv              2 / 2         100 %      2 / 2         100 %
mlb_wbr_cell.sv         5 / 5         100 %      2 / 2         100 %
mlb_wsp.sv             87 / 87        100 %     24 / 24        100 %
Total                 529 / 529       100 %    219 / 219       100 %
====================  ==============  =======  ==============  ========

Exclusions
==========

Exclusions would be kept in ``dv/code_coverage/exclusions.txt`` as a file
and line followed by the reason, and none is needed. The default arms of
the three ``unique case`` statements on state registers (``seq_state_e``,
12 of 16 encodings, ``occ_state_e`` and ``racc_state_e``, 6 of 8 each)
were excluded while the tests started from zero. Every simulation now
starts from a random state, so a state register can power up with an
unused encoding, and the arm is taken in the cycles before the
synchronized reset arrives. The arm stays in the RTL to give synthesis and
such a power-up a defined recovery state.

Line numbers of an entry must be updated when the RTL above them moves. A
stale entry fails the run rather than excluding some other line.

Cover points
============

The test plan's cover points are listed in ``dv/code_coverage/cover_points.txt``,
one per row, as a name, a module, a clock and an expression in the scope of
that module. The script turns each module's rows into a small checker with
one labelled ``cover property`` per row and binds it into every instance of
the module. Those files are generated in ``build/coverage/cover`` and are
compiled only into the coverage builds. A point is hit when its property
matches at least once in any run. The checkers in ``rtl/sva`` hold a single
cover property (EDT alignment), so the plan's points are kept here instead.

The groups and their hit counts in the clean run are given below.

===========================  ===============================  ===============
Group                        Points                           Fewest hits
===========================  ===============================  ===============
STATUS.CODE                  codes 0 to 9                     21 (ERR_MODE)
Abort                        check, quiesce, entry, rotate,   3 (entry)
                             pattern, and a stop in shift,
                             settle and after capture
SE_SETTLE                    1 to 6 at the capture            6 (5)
Windows and reload           WINDOW_COUNT 1 and 16, ARM       6 (16 windows)
                             early and late, reload taken
WIR opcodes                  the eight opcodes and an         6
                             undefined one
Register access and ring     overrun, APB meeting, refusal    4 (ring pop)
                             at reset exit, ring push and
                             pop meeting APB, refused ring
                             access during a run
===========================  ===============================  ===============

Two points were missed by the regression and have their own tests in
``dv/tests/test_coverage_gaps.py``. ``test_abort_in_check_cycle`` sweeps a
1500 ABORT across an APB START until it lands in the configuration check
cycle, and then checks that the run ends ABORTED with no handshake.
``test_ring_pop_collision`` reads SIG_DATA over 1500 during a burst of APB
reads and checks that every word is popped once and in order. The coverage
run adds both to the default configuration when the top-level runner does
not list them.
