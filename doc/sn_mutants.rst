==============================================
Scan network node mutation testing
==============================================

.. sectnum::

Method
======

The node's unit and network testbenches are measured by planting one-line
faults in the node's RTL and checking that a named test fails. Every fault
is a deliberate test bug. It is applied to a copy of the tree under
``build/mutants_sn/<id>/`` and never to the product RTL, and no switch in
the design selects it.

The faults are listed in ``dv/mutants/sn_mutants.tsv``, one row each, in the
columns of the LBIST's table. The script, the line classes, the operators
and the rules for following a line through later edits are those of the
LBIST, given in Montbretia-LBIST mutation testing, section Method. The
node's value-carrying signals, which make a line data rather than control,
are listed in the script. They are the data words, payload and slice bits,
scan-in and scan-out bits, register contents and read data, addresses and
write data, failing bits, fail-list entries, repair addresses and indices
and FIFO words.

Draw
----

The 30 rows were drawn once with
``scripts/mutants.py --block sn draw --count 30`` over the nine units, after
the repair-stage rules had landed in the March engine and the repair
registers. The rows are shared in proportion to the logic lines of each
unit, and half of them are control lines. The share of each unit and the
bench its rows start with are given below.

================  ==============================  ======  ====  =======
Unit              Bench and build                 Logic   Rows  Control
================  ==============================  ======  ====  =======
mlb_sn_bridge     bridge unit, w16                68      2     2
mlb_sn_link       network, default                80      2     1
mlb_sn_regs       network, default                246     7     4
mlb_sn_scan       network, default                119     3     1
mlb_sn_occ        network, default                31      1     1
mlb_mbist_seq     March engine unit, lat1         172     5     2
mlb_mbist_collar  March engine unit, lat1         12      1     0
mlb_mbist_bira    analysis and repair unit        237     7     3
mlb_mbist_repair  analysis and repair unit        79      2     1
================  ==============================  ======  ====  =======

Four rows later lost their lines when the March engine, the collar, the
analysis and the repair registers were made smaller (rows 20, 21, 25 and
30). Each such row is kept with the state ``gone`` and the reason, and
``scripts/mutants.py --block sn replace`` drew one new row for each, from
the logic lines of the same unit and class that no row uses yet (rows 31
to 34). The table therefore holds 30 rows that plant.

Where a later rework moved the job of a row's line to another line, the
row was edited in place to plant the same fault on the line that now does
that job, and no row was drawn again. Row 32 was drawn in the collar's
read compare, which moved into the March engine, so it now plants its
fault in ``mlb_mbist_seq`` and the collar has no active row. Row 14 follows
the scan host's expected-bit compare, and row 24 follows the analysis'
highest failing bit, which is now derived from OR reductions of the
failing bits. Rows 26 and 27 were drawn on two lines that cleared the best
column index, which became one line, so they now plant the same fault and
differ only in their test.

A unit bench is named wherever one covers the line, because its build is
several times faster than the network's. Row 20 runs in the network
testbench, since the March engine's unit bench reads the first-fail bits
only together with their valid flag. The catching test of every row was
named before the table was committed, and the table was committed before
the first run.

Running
=======

``make mutants`` runs ``scripts/mutants.py --block sn run`` after the
LBIST's rows. Every catching test is first run on an unchanged copy, and
each row is then built and run in its own copy, two rows at a time. A unit
bench runs only the named test, selected through ``TESTCASE`` and
``COCOTB_TEST_FILTER``, and the network runner through ``--config`` and
``--test``. The outcomes, the 600 s wall-clock limit and the rule that a
build error is no kill are those of the LBIST. The table of outcomes is
written to ``build/mutants_sn/results.tsv``.

A surviving row that no test can kill is compared with the product RTL by
eqy. The command below plants the row in ``build/mutants_sn/equiv_<id>/``
and proves the two designs equal at the given top level and parameters.

.. code-block:: sh

   scripts/mutants.py --block sn equiv --id ID --top TOP --list FILE \
       --param NAME=VALUE --nomatch NET

eqy also compares every internal net that has the same name in both
designs. The nets that the fault changes by construction are therefore
left unmatched with ``--nomatch``, and the proof then rests on the nets
they reach.

Results
=======

The results below were measured by ``make mutants`` on the current RTL.
The last column names the check that failed first in the run in which the
row was first killed.

===  ================  =======  ================  ==============================  ==========  ====================
Id   Unit              Class    Operator          Test                            Result      Seen by
===  ================  =======  ================  ==============================  ==========  ====================
1    mlb_sn_bridge     control  drop_negation     test_latency                    killed      test
2    mlb_sn_bridge     control  invert_condition  test_paced_slow_input           killed      test
3    mlb_sn_link       control  invert_condition  test_write_read_each_node       killed      mlb_sn_link_chk
4    mlb_sn_link       data     const_bit         test_write_read_each_node       killed      scoreboard
5    mlb_sn_regs       control  eq_ne             test_clean_memories_pass        killed      mlb_sn_regs_chk
6    mlb_sn_regs       control  invert_condition  test_entry_exit_order           killed      mlb_sn_regs_chk
7    mlb_sn_regs       control  const_bit         test_bist_refusals              killed      scoreboard
8    mlb_sn_regs       control  invert_condition  test_scan_entry_exit            killed      mlb_sn_regs_chk
9    mlb_sn_regs       data     const_fill        test_write_read_each_node       killed      scoreboard
10   mlb_sn_regs       data     const_bit         test_write_read_each_node       equivalent  eqy
11   mlb_sn_regs       data     const_fill        test_write_read_each_node       killed      scoreboard
12   mlb_sn_scan       control  invert_condition  test_unload_lbist_core          killed      scoreboard
13   mlb_sn_scan       data     const_fill        test_unload_lbist_core          killed      scoreboard
14   mlb_sn_scan       data     xor_to_or         test_compare_clean              killed      scoreboard
15   mlb_sn_occ        control  const_bit         test_release_after_reset        killed      mlb_sn_occ_chk
16   mlb_mbist_seq     control  invert_condition  test_march_c_minus_backgrounds  killed      cycle limit
17   mlb_mbist_seq     control  drop_negation     test_stuck_at                   killed      mlb_mbist_seq_chk
18   mlb_mbist_seq     data     and_or_bitwise    test_march_c_minus_backgrounds  killed      test
19   mlb_mbist_seq     data     and_or_logical    test_march_c_minus_backgrounds  killed      test
20   mlb_mbist_seq     data     const_fill        test_clean_memories_pass        gone        line removed
21   mlb_mbist_collar  data     const_fill        test_reset_mid_run              gone        line removed
22   mlb_mbist_bira    control  drop_negation     test_must_repair_word           killed      test
23   mlb_mbist_bira    control  const_bit         test_must_repair_word           killed      test
24   mlb_mbist_bira    control  and_or_bitwise    test_must_repair_word           killed      test
25   mlb_mbist_bira    data     const_bit         test_must_repair_word           gone        line removed
26   mlb_mbist_bira    data     const_fill        test_must_repair_word           killed      mlb_mbist_bira_chk
27   mlb_mbist_bira    data     const_fill        test_restart_and_reset          killed      mlb_mbist_bira_chk
28   mlb_mbist_bira    data     const_fill        test_restart_and_reset          killed      mlb_mbist_bira_chk
29   mlb_mbist_repair  control  drop_term         test_repair_chain               killed      mlb_mbist_repair_chk
30   mlb_mbist_repair  data     const_fill        test_repair_registers           gone        line removed
31   mlb_mbist_seq     data     drop_term         test_march_c_minus_backgrounds  equivalent  eqy
32   mlb_mbist_seq     data     xor_to_or         test_stuck_at                   killed      mlb_mbist_seq_chk   
33   mlb_mbist_bira    data     const_fill        test_repair_stage_outcomes      killed      mlb_mbist_bira_chk
34   mlb_mbist_repair  data     const_fill        test_absent_spare_ports_zero    killed      test
===  ================  =======  ================  ==============================  ==========  ====================

Of the 30 rows that plant, 28 are killed and two are proved equivalent.
No row is waived. Row 34 survived its first named test, because no test
read the repair ports of a spare kind that a build leaves out, so the
datasheet now states that such a port reads zero and
``test_absent_spare_ports_zero`` checks it in the four builds without
spare rows or without spare columns. A checker kill
is an assertion of a bound checker failing inside the named test, and the
scoreboard is the network environment's word-by-word compare with the
node model. Row 16 holds the March engine in idle, and the unit bench's
limit of 200,000 cycles per run ends the test.

The first run of the 30 original rows took 17 min 41 s of wall-clock
time, two rows at a time on a machine shared with other builds. A row takes 30 to 50 s in a
unit bench and 75 to 95 s in the network testbench, most of it in the
build.

Survivors
=========

Row 10 sets ``repair_enable`` high in the register file's branch for
NUM_MEMS = 0, the only build in which the line exists. There the memory
BIST is removed, so ``mbist.repair_en`` reaches only an unused net of the
top level, and the MBIST_CTRL read word is not mapped, so its read select
is constant zero. No configuration of the network testbench has
NUM_MEMS = 0, and no test can reach the line. The row was proved
equivalent with the command below. The unmatched nets are the
combinational nets between ``repair_enable`` and the read data.

.. code-block:: sh

   scripts/mutants.py --block sn equiv --id 10 --top mlb_sn_top \
       --list rtl/mlb_sn.f --param NUM_MEMS=0 \
       --nomatch u_regs.repair_enable --nomatch mbist_if.repair_en \
       --nomatch 'u_regs.read_word*' --nomatch 'u_regs.read_select*' \
       --nomatch 'u_regs.read_data*' --nomatch 'u_regs.hit*'

eqy proved all 1,232 partitions of ``mlb_sn_top`` equal in about three
minutes. The same command for row 11, which sets the read data to all ones,
fails, among others on the link's read word, so the unmatched nets do not
hide a change that reaches a port.

Row 31 changes ``1'(b & 1)`` to ``1'(b)`` in the constant function that
builds the odd-bit mask of the column backgrounds. A cast to one bit keeps
bit 0 of the index, which is what the AND with one gives, so the two lines
are equal at every width. eqy proved the row equivalent at the default
parameters with the command below, without unmatched nets.

.. code-block:: sh

   scripts/mutants.py --block sn equiv --id 31 --top mlb_sn_top \
       --list rtl/mlb_sn.f
