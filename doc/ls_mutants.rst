==============================================
Lockstep subsystem mutation testing
==============================================

.. sectnum::

Method
======

The lockstep subsystem's top-level and scan unit testbenches are measured
by planting one-line faults in the subsystem's RTL and checking that a
named test fails. Every fault is a deliberate test bug. It is applied to a
copy of the tree under ``build/mutants_ls/<id>/`` and never to the product
RTL, and no switch in the design selects it.

The faults are listed in ``dv/mutants/ls_mutants.tsv``, one row each, in
the columns of the LBIST's table. The script, the line classes, the
operators and the rules for following a line through later edits are those
of the LBIST, given in Montbretia-LBIST mutation testing, section Method.
The units, the bench each unit's rows start with and the value-carrying
signals that make a line data rather than control are listed in the
``[mutants]`` section of ``dv/ls.toml``. The data signals are the line and
output stages, the compare's difference and group bits, the packing buffer,
store words, CRC and scan-in bits, the stored CRC, the clock controller's
tick counter, the sequencer's cycle count, rollback count, refill count and
fatal cause, and the register contents, counts and read data.

Draw
----

The 30 rows were drawn once with
``scripts/mutants.py --block ls draw --count 30`` over the seven units. The
rows are shared in proportion to the logic lines of each unit, and half of
them are control lines. The share of each unit and the bench its rows start
with are given below.

==============  =========================  =====  ====  =======
Unit            Bench and build            Logic  Rows  Control
==============  =========================  =====  ====  =======
mlb_ls_stagger  top level, default         10     1     1
mlb_ls_cmp      top level, default         23     2     0
mlb_ls_occ      top level, short           36     3     2
mlb_ls_scan     scan unit, default         64     5     4
mlb_ls_store    scan unit, default         18     2     2
mlb_ls_seq      top level, short           121    10    5
mlb_ls_regs     top level, default         86     7     1
==============  =========================  =====  ====  =======

Two earlier draws were discarded before the table was committed and before
any row was run. In the first, the line classifier skipped every line after
a one-line ``typedef`` and found no logic line in ``mlb_ls_cmp``. The
classifier was fixed so that a ``typedef`` ends at its own semicolon once
its braces balance. In the second, the sequencer and the clock controller
had no data signals listed, which forced 20 control rows. Their counters
were then listed as data signals, and the third draw is the committed
table.

The table was committed with the unit's bench in every row and no test
named. The catching test of every row was then named by reading the
mutated line, and no row was run before that. A row may name another bench
or build than its unit's, because a line can be built only in some builds.
Row 33 runs in the scan unit's c64_l1024 build, because its line belongs
to the two-word store path that only NUM_CHAINS = 64 builds. Rows 5, 26
and 30 run in the top level's no_scan build, the only one with
NUM_CHAINS = 0. Row 22 runs in the delay3 build, because at DELAY 1 and 2
the refill count is two bits wide. All ones is then no more than
REFILL_START, so the count runs out before checker_rst_n rises after the
reset and no port changes. At DELAY 3 the count is three bits wide, and
all ones holds COMPARE_ON low for two cycles after checker_rst_n rises.

Running
=======

``scripts/mutants.py --block ls run`` first runs every catching test on an
unchanged copy of the tree, and a row whose test does not pass there is not
run. Each row is then built and run in its own copy, four rows at a time.
Both runners select the build with ``--config`` and the test with
``--test``. A row is killed when its test fails, by an assertion of the
test, a bound checker or the testbench's cycle limit. A build error or the
600 s wall-clock limit is never a kill. The outcomes are written to
``build/mutants_ls/results.tsv``.

A surviving row that no test can kill is compared with the product RTL by
eqy, through the script's ``equiv`` command, as for the scan network node.

Results
=======

The results below were measured on the current RTL. The last column names
the check that failed first. A checker is a bound assertion module under
``rtl/sva/``, and a test kill is an assertion of the named test.

===  ==============  =======  ================  ====================================  ============================  =========  ==========  ==================
Id   Unit            Class    Operator          Change                                Test                          Build      Result      Seen by
===  ==============  =======  ================  ====================================  ============================  =========  ==========  ==================
1    mlb_ls_stagger  control  and_or_logical    ``||`` to ``&&`` in pair_stopped      test_soft_error_main          delay3     killed      mlb_ls_stagger_chk
2    mlb_ls_cmp      data     and_or_bitwise    ``&`` to ``|`` in group_diff          test_soft_error_main          default    killed      mlb_ls_cmp_chk
3    mlb_ls_cmp      data     xor_to_or         ``^`` to ``|`` on the acknowledge     test_soft_error_main          short      killed      mlb_ls_cmp_chk
4    mlb_ls_occ      control  const_fill        ``'0`` to ``'1`` in shift.last        test_soft_error_main          short      killed      mlb_ls_occ_chk
5    mlb_ls_occ      control  const_bit         scan_en high without chains           test_reset_values             no_scan    killed      mlb_ls_occ_chk
6    mlb_ls_occ      data     off_by_one        ``tick - 2'd2``                       test_soft_error_main          short      gone        does not build
7    mlb_ls_scan     control  const_bit         diff never set                        test_state_difference         default    killed      test
8    mlb_ls_scan     control  drop_term         ``|| tail_advance`` removed           test_checkpoint_packing       c8_l2      gone        line removed
9    mlb_ls_scan     control  swap_arms         CRC select arms swapped               test_checkpoint_packing       default    gone        does not build
10   mlb_ls_scan     control  drop_term         start no longer clears tick, live     test_cut_short                default    waived      none
11   mlb_ls_scan     data     drop_term         start no longer presets the CRC       test_checkpoint_packing       default    killed      test
12   mlb_ls_store    control  off_by_one        ``word + 2'd2``                       test_checkpoint_packing       default    killed      test
13   mlb_ls_store    control  const_bit         valid set in reset                    test_checkpoint_packing       default    killed      mlb_ls_store_chk
14   mlb_ls_seq      control  swap_arms         RB_RESTORE and RB_CORE_RESET swapped  test_soft_error_main          short      killed      mlb_ls_seq_chk
15   mlb_ls_seq      control  const_bit         fault_event high in reset             test_reset_mid_checkpoint     short      killed      mlb_ls_seq_chk
16   mlb_ls_seq      control  invert_condition  RB_RELEASE waits for ack high         test_soft_error_main          short      killed      test
17   mlb_ls_seq      control  eq_ne             ``==`` to ``!=`` in rollback_done     test_reset_values             default    killed      test
18   mlb_ls_seq      control  drop_negation     late on the acknowledge               test_late_quiesce             short      killed      mlb_ls_seq_chk
19   mlb_ls_seq      data     const_bit         ``rollbacks + 1'b0``                  test_escalation_limit1        short      killed      test
20   mlb_ls_seq      data     const_fill        rollbacks all ones in reset           test_escalation_limit1        short      killed      test
21   mlb_ls_seq      data     const_fill        rollbacks all ones at commit, clear   test_l1_frozen_mismatch       short      killed      cycle limit
22   mlb_ls_seq      data     const_fill        refill all ones in reset              test_l5_selftest_first_cycle  delay3     killed      mlb_ls_seq_chk
23   mlb_ls_seq      data     const_fill        count all ones in reset               test_l5_selftest_meets_timer  short      killed      test
24   mlb_ls_regs     control  drop_term         ``| events_set`` removed              test_counts_and_irq           short      killed      mlb_ls_regs_chk
25   mlb_ls_regs     data     const_fill        unmapped read bits all ones           test_reset_values             default    killed      test
26   mlb_ls_regs     data     const_fill        ckpt_interval all ones, no chains     test_reset_values             no_scan    killed      test
27   mlb_ls_regs     data     const_fill        read_data starts at all ones          test_reset_values             default    killed      test
28   mlb_ls_regs     data     const_fill        irq_enable all ones in reset          test_reset_values             default    killed      test
29   mlb_ls_regs     data     and_or_bitwise    ``&`` to ``|`` in the read select     test_reset_values             default    killed      test
30   mlb_ls_regs     data     const_fill        CKPT_COUNT all ones without chains    test_reset_values             no_scan    killed      mlb_ls_regs_chk
31   mlb_ls_regs     data     const_fill        FIRST_MISMATCH all ones in reset      test_reset_values             default    killed      test
32   mlb_ls_scan     control  invert_condition  capture_late reset inverted           test_restore_stream           default    killed      mlb_ls_scan_chk
33   mlb_ls_scan     control  swap_arms         high_word select arms swapped         test_checkpoint_packing       c64_l1024  killed      test
===  ==============  =======  ================  ====================================  ============================  =========  ==========  ==================

Of the 30 rows that plant, 29 are killed and row 10 is waived. No row is
proved equivalent, and no new test was needed. Thirteen rows are killed by
a bound checker, fifteen by an assertion of the test and row 21 by the
test's limit of 20,000 cycles for the return to RUN, because the pair has
gone to FATAL.

The scan path and store rows were run again after the pad was taken out
of the CRC. Rows 7, 11, 12, 13, 32 and 33 are killed and row 10 survives
as before. Rows 12 and 32 are now first seen by another check than in the
earlier run: row 12 by the test's compare of the write addresses and row
32 by the scan path's checker, which finds too few store accesses at the
decision.

The compare unit, clock control and sequencer rows were run again after an
area pass on those three units. No edit of the pass falls on the line of a
row, so every row still plants and none was replaced. Rows 2, 3, 4, 5 and
14 to 23 are killed by the same tests as before, and row 6 stays gone.

The sequencer rows were run again after the compare window was moved to
open D cycles after a resume, which took one bit from the refill count of
the default build. Rows 14 to 21 and 23 are killed by the same checks as
before. Row 22 survived in the default build, and in the delay3 build it
is killed by mlb_ls_seq_chk.

The run of the first 30 rows took 7 min 59 s of wall-clock time, baselines
included, four rows at a time on a machine shared with other builds. A row
takes 20 to 120 s in the top-level testbench and 45 to 55 s in the scan
unit bench, most of it in the build. A first run of the same rows, before
the checkers were armed only after the reset had reached their units and
on a busier machine, took 18 min 6 s and gave the same outcomes. In it,
rows 17 and 21 named ``test_soft_error_main``. They failed it only when
the test's limit of 200,000 cycles ran out, after 527 s and 464 s, close to
the wall-clock limit, so they now name tests that fail within about 60 s.

Rows that leave the table
=========================

Rows 6 and 9 do not build, and the line of row 8 no longer exists, so the
three are kept with the state ``gone`` and the reason. Row 6 subtracts the two-bit constant ``2'd2`` from the tick
counter, which is six bits wide in the short build. The top-level build
treats Verilator's WIDTHEXPAND warning as an error, and the clock
controller is built only there. Row 9 swaps the arms of the CRC select
without their argument list, which leaves the function ``crc_step``
without arguments and calls the constant ``CRC_INIT``. No tool accepts the
line. Row 8 dropped ``tail_advance`` from the packing buffer's advance. The
pad is no longer stepped through the buffer and the CRC, so the signal and
the line were removed with it.

``scripts/mutants.py --block ls replace`` draws one new row for each gone
row in the same unit and class. ``mlb_ls_occ`` has no other data line that
an operator changes, so the script draws the replacement of row 6 from the
data lines of the block's other units, and the replacement of row 9 comes
from the scan path's control lines. Rows 31 and 32 were drawn this way and
committed before they were run, and both are killed. The operator that
produced row 9 no longer swaps an arm that is followed by an argument list
or an index. Row 33 replaces row 8 from the scan path's control lines. It
was also committed before it was run, and it is killed.

Survivors
=========

Row 10 removes ``shift.start`` from the synchronous clear of ``tick`` and
``live`` in the scan unit. ``tick`` selects the CRC chunk, and ``live``
opens the CRC clock gate for the NC / R cycles after each advance, at most
four. The first advance of a shift reloads ``tick`` with zero and sets
``live``. The mutant therefore differs only when a start arrives while
``live`` is still high from the previous shift.

That cannot happen at the subsystem's ports. The last advance of a shift
is no later than its decision cycle, after which the sequencer returns to
RUN, RB_RELEASE or FATAL. A checkpoint starts at the end of CKPT_STOP,
after at least one RUN cycle, one CKPT_QUIESCE cycle and the D + 2 cycles
of CKPT_STOP. A restore starts from RB_WAIT_HIGH, after a mismatch event,
which the refill count holds off until D + 1 cycles after the pair runs
again, and one cycle each of RB_WAIT_LOW and RB_WAIT_HIGH. Either way at least five cycles pass, and a
reset clears both registers in both designs. The scan unit bench starts its
next operation six cycles after a stopped one, so ``test_cut_short`` does
not reach the difference either, and a bench that started earlier would
break the clock controller's protocol rather than test the design.

The row was compared with the product RTL by the command below.

.. code-block:: sh

   scripts/mutants.py --block ls equiv --id 10 --top mlb_ls_top \
       --list rtl/mlb_ls.f --param CHAIN_LENGTH=16 \
       --nomatch g_scan.u_scan.tick --nomatch g_scan.u_scan.live

On the current RTL eqy proved 1,671 of the 1,673 partitions and failed on
the CRC gate enable and on ``chunk``, because it compares each partition from any value of
``tick`` and ``live``, including the values that the sequencer never
reaches. The same command for row 11, with ``crc_init`` unmatched, fails
on the CRC gate enable and the CRC, as a row that a test kills must. The
row is waived for the reason above, and it is the only waived row. A proof
would need the sequencer's spacing of starts as a property of the whole
subsystem, and eqy has no way to take it into a partition.
