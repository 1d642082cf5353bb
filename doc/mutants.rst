==========================================
Montbretia-LBIST mutation testing
==========================================

.. sectnum::

Method
======

The unit and top-level testbenches are measured by planting one-line faults
in the RTL and checking that a named test fails. Every fault is a deliberate
test bug. It is applied to a copy of the tree under ``build/mutants/<id>/``
and never to the product RTL, and no switch in the design selects it.

The faults are listed in ``dv/mutants/mutants.tsv``, one row each, with the
unit, file and line, the line class, the operator, the old and the new text
of the line, the catching test and the state of the row. The line number is
the one in the commit that added the row. When the file has been edited
since, the line is followed through the unchanged parts of the file, and a
line that was itself edited or removed is reported as gone.

Draw
----

``scripts/mutants.py draw`` picks the lines with ``shuf``. The 30 rows of
the first draw are shared among the units in proportion to their logic lines
(comments, declarations, ports, instances and ``begin``/``end`` lines do not
count), and half of them are control lines. A line is control when it is a
branch condition or case selector, holds a ``?:`` select, or assigns a state
register, counter, flag, enable, strobe or handshake. A line that assigns a
value-carrying signal (pattern, signature, mask, seed, register contents,
read or shift data) is data. The signals of the second kind are listed in
the script.

For every drawn line one operator is picked with ``shuf`` from those that
apply to it, and one site on the line if there are several. The operators
are given below in their fixed order.

=================  ============================================
Operator           Change
=================  ============================================
invert_condition   ``if (c)`` becomes ``if (!(c))``
drop_negation      ``!x`` or ``~x`` becomes ``x``
and_or_logical     ``&&`` and ``||`` swapped
and_or_bitwise     binary ``&`` and ``|`` swapped
eq_ne              ``==`` and ``!=`` swapped
lt_le              ``<`` to ``<=``, ``>`` and ``>=`` swapped
const_bit          ``1'b0`` and ``1'b1`` swapped
const_fill         ``'0`` and ``'1`` swapped
xor_to_or          binary ``^`` becomes ``|``
off_by_one         ``+ 1'b1`` or ``- 1'b1`` becomes ``2'd2``
drop_term          right operand of an AND or OR removed
swap_arms          the two arms of a ``?:`` select swapped
=================  ============================================

The catching test of each row is named before the table is committed, and
the table is committed before any run. A later draw only adds rows, for
units that have none yet (``draw --add --units mlb_edt``). The script
refuses to draw again for a unit that already has rows.

Running
=======

``make mutants`` runs ``python3 scripts/mutants.py run``. One unit or one
row can be selected with ``--unit`` or ``--id``. Every catching test is
first run on an unchanged copy, and a row whose test does not pass there is
not run. Each row is then built and run in its own copy, two rows at a time.
The outcomes are named as follows.

===============  ==========================================================
Outcome          Meaning
===============  ==========================================================
killed           the test failed, by an assertion, a checker or the cycle
                 watchdog of the testbench
survived         the test passed with the fault in place
build error      the copy did not build, which is no kill
timeout          the run passed 600 s of wall-clock time, which is no kill
line gone        the old text is no longer in the file
===============  ==========================================================

The command prints the table, writes it to ``build/mutants/results.tsv`` and
exits non-zero when a row in state ``active`` ends in anything but a kill. A
row whose runner is not in the tree yet is not run and does not fail the
command, so the rows of a unit join CI in the landing where its own tests
first pass.

A row leaves the table only if it does not build or its line is gone. A
surviving fault gets a new test, or it is proved equivalent and its state
records the proof. At most two rows may be waived, each with a written
reason in its state.

Results
=======

The results of the first draw (rows 1 to 30), of the later draw for
mlb_edt (rows 31 and 32) and of the replacement of row 9 (row 33) are given
below. They were measured by
``make mutants`` on the release RTL, with every simulation starting from a
random initial state. The top-level tests were available for the pattern
generator and compactor rows.

===  ========  =======  ================  ==========================  ==============
Id   Unit      Class    Operator          Test                        Result
===  ========  =======  ================  ==========================  ==============
1    mlb_wsp   control  const_bit         test_every_opcode           killed
2    mlb_wsp   control  const_bit         test_racc_write_and_read    killed
3    mlb_wsp   data     const_bit         test_wby                    killed
4    mlb_wsp   data     const_fill        test_racc_write_and_read    killed
5    mlb_wbr   data     drop_term         test_wbr_serial             killed
6    mlb_wbr   data     drop_term         test_wbr_parallel           killed
7    mlb_prpg  data     const_fill        test_patterns_128           killed
8    mlb_cmp   data     and_or_bitwise    test_racc_run_good          killed
9    mlb_occ   control  drop_negation     abort_in_load               gone
10   mlb_occ   control  eq_ne             pattern_timing              killed
11   mlb_occ   control  const_bit         pattern_timing              equivalent
12   mlb_seq   control  invert_condition  reload_arm_early            killed
13   mlb_seq   control  invert_condition  pattern_timing              killed
14   mlb_seq   control  and_or_logical    code_holds_until_done       killed
15   mlb_seq   control  and_or_logical    reload_arm_early            killed
16   mlb_seq   control  const_bit         set_held_until_entry        killed
17   mlb_seq   control  eq_ne             pattern_timing              killed
18   mlb_seq   data     const_fill        pattern_timing              killed
19   mlb_seq   data     const_fill        test_random_apb             killed
20   mlb_seq   data     const_bit         compare_fail_map            killed
21   mlb_seq   data     const_fill        test_random_apb             killed
22   mlb_seq   data     const_fill        compare_fail_map            killed
23   mlb_regs  control  drop_term         access_errors               killed
24   mlb_regs  control  and_or_bitwise    signature_ring              killed
25   mlb_regs  control  swap_arms         read_write_fields           killed
26   mlb_regs  control  and_or_bitwise    done_and_reloaded           killed
27   mlb_regs  data     const_bit         reset_values                killed
28   mlb_regs  data     const_fill        reset_values                killed
29   mlb_regs  data     drop_term         done_and_reloaded           killed
30   mlb_regs  data     and_or_logical    register_access             killed
31   mlb_edt   control  and_or_bitwise    test_edt_session_edges      killed
32   mlb_edt   control  and_or_bitwise    test_edt_session_edges      killed
33   mlb_occ   control  invert_condition  pattern_timing              killed
===  ========  =======  ================  ==========================  ==============

Row 9 was killed on the release RTL. Its line is gone since the return to
OCC_FREE takes its enable from ``free_run``, which a run or the release
after rst_n holds high under inward EXTEST, and row 33 was drawn in its
place by ``scripts/mutants.py replace``.

Row 11 changes the ``default`` arm of the clock-controller state machine,
which cannot be reached from reset because every transition names a legal
state. A miter of the original and the changed ``mlb_occ``, started from
reset, proves all outputs and the core clock enable equal with ``abc pdr``.
The same miter fails on the fault of row 9, so it can see a difference.
From a random initial state the arm can also be taken before the first
reset, where the fault can raise core_scan_en until the reset sets it
low. The datasheet specifies no output before the first reset.

Rows 14 and 16 survived their first tests. Row 14 lets an ABORT in any
state write the aborted code at once, which shows only as STATUS.CODE
reading ABORTED before the end of the exit. Row 16 stops the sequencer from
holding the next-window set between an accepted START and the entry
sequence. The unit tests ``code_holds_until_done`` and
``set_held_until_entry`` were added for them, and both rows are now killed.
