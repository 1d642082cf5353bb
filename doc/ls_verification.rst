=================================================
Lockstep and rollback subsystem verification plan
=================================================

.. sectnum::

Testbench
=========

The subsystem is verified against one transaction-level reference model,
written from the subsystem's datasheet by verifiers who did not read the
RTL. ``dv/ls/model/ls_model.py`` is cycle-accurate at the ports of
``mlb_ls_top``. It takes the values of every input port in a cycle,
including the core-side outputs of both cores, and gives the value of
every output port in that cycle and whether each gated core clock pulses
at the next edge. It holds the two stagger lines, the compare groups with
their mask windows, self-test and injection, the sequencer with every wait
and timeout, the store with both banks and the CRC, the registers with
their refusal rules, the counts, the interrupt and reset. Its own pytest
checks, run by ``make test-model``, compare the CRC with zlib, work the
checkpoint table and the rollback steps at small sizes and drive a small
Python pair of scan cores through it.

The harness ``dv/ls/tb/mlb_ls_tb_top.sv`` places the subsystem between two
copies of the testbench core ``dv/ls/tb/mlb_ls_tb_core.sv``. The core has
balanced muxed scan chains of the build's NUM_CHAINS and CHAIN_LENGTH,
every flop reset, a quiesce acknowledge with a programmable lag, and a
testbench-only port that inverts one chosen flop in one copy at a chosen
clock edge to model a soft error. A counter, a mixing register and a slow
register make up its state. The slow register reaches the outputs only
when the counter wraps, so an upset there stays hidden from the output
compare and only a checkpoint's state compare finds it. In the build with
NUM_CHAINS = 0 the cores keep internal chains that the subsystem does not
use. Two more testbench-only ports make differences of a few cycles. One
inverts one chosen output of the main core for one cycle without changing
its state, as a transient on the core's output logic would. The other
inverts chosen bits of checker_out at the subsystem's port for the cycles
in which it is driven.

The environment ``dv/ls/tests/ls_env.py`` acts as the SoC. It drives
soc_in with a stream that is a function of the main core's clock edges
since the last committed checkpoint, so that the pair sees the same inputs
again after a rollback, answers recovery_req after random delays (or holds
recovery_ack stuck high or low), and drives the APB port with a master
that can place an access in any cycle, including the first cycle after a
reset. It records both cores' state when a checkpoint's shifting starts,
and after every restore it compares both cores bit for bit with that
record. The cycle checker ``dv/ls/tests/ls_checker.py`` runs in every test.
It samples every input port of the subsystem once per clk cycle, feeds the
model, and compares every output port and the pulses of both gated clocks
with the model in every cycle. A single difference fails the test.

Every Verilator build starts from a random initial state
(``--x-assign unique``, ``--x-initial unique`` and
``+verilator+rand+reset+2``) with the seed a CRC-32 of the configuration
and test names, and every bound checker of ``rtl/sva`` is compiled in with
``--assert``. A checker arms after three reset samples in a row, because its
helper flops and the synchronized reset start from random values.

Configurations
==============

The runner ``dv/ls/tests/run_ls_tests.py`` builds each configuration once
and runs the tests that name it. The configurations are listed below.
Every configuration not named keeps 64 inputs and outputs, DELAY 2, eight
compare groups, 8 chains of 512 cells and SE_SETTLE 4.

=========  ==============================================================
Name       Differences from the default build
=========  ==============================================================
default    none
delay1     DELAY 1, a SAFE_OUT that is not all zero
delay3     DELAY 3, SE_SETTLE 7
no_scan    NUM_CHAINS 0, a SAFE_OUT that is not all zero
short      CHAIN_LENGTH 16, a SAFE_OUT that is not all zero
chain2     CHAIN_LENGTH 2, so a bank holds half a word
chain1     one chain of 50 cells, SE_SETTLE 1
wide       64 chains of 1,024 cells
groups16   16 compare groups, CHAIN_LENGTH 16
odd        7 inputs, 13 outputs in 5 groups, CHAIN_LENGTH 16
=========  ==============================================================

Unit bench
==========

The scan path is the one unit with a bench of its own, because the exact
packing of shift slices into store words, the pad and the CRC are hard to
see from the ports. ``dv/ls/unit/scan`` runs ``mlb_ls_scan`` with
``mlb_ls_store`` and the RAM model, with the clock controller's schedule
driven from the datasheet, against its own Python reference of the packing
and the CRC. It runs seven builds (8 x 512, 8 x 2, 1 x 50, 64 x 1,024,
1 x 2, 32 x 7 and 2 x 23) and checks the words written and their addresses
and cycles, the CRC over the state bits without the pad, the restored
stream with the pad dropped, a state difference at every bit
position of the small builds, a flipped bit in either bank, and checkpoints
cut short at seven points and by a reset.

Test plan
=========

The top-level tests are listed below by module, with the review cases they
cover (case names refer to the subsystem's design review results).

=====================  ======================================================  ==============
Module                 Checks                                                  Review cases
=====================  ======================================================  ==============
test_ls_lockstep       a soft error in each core that reaches an output, in    L1, L2
                       every build; INJECT in every group; SELFTEST with
                       every group passing and with one group's compare held
                       at zero by the testbench; SELFTEST ended by a
                       checker_out difference of one cycle in the group
                       after the flipped one, of two cycles in the flipped
                       group and in the access cycle, the last at
                       ROLLBACK_LIMIT 0; escalation by
                       ROLLBACK_LIMIT 0, 1 and 3 and by a second mismatch
                       after a rollback; a main output that differs only in
                       the first cycle after a checkpoint, a restore and a
                       core reset, isolated D + 2 cycles later; a late
                       quiesce; a mismatch in each cycle of the stop; no
                       added latency on main_in and soc_out; the
                       mismatch-to-isolation cycle count
test_ls_regs           reset values, every access rule and refusal, writes     none
                       refused in each state, counts, their saturation and
                       the interrupt
test_ls_reset          rst_n alone in mid-run, mid-checkpoint, mid-rollback    none
                       and in the fatal state, each with an APB access in
                       the first cycle after it
test_ls_review         one test for each of L1, L2, L4 and L5: a frozen        L1, L2, L4, L5
                       mismatch through a long recovery_ack wait,
                       rollback by core reset, recovery_ack stuck high,
                       stuck low and stuck after its rise, SELFTEST in the
                       first cycle after reset, against the timer and
                       against a real mismatch
test_ls_ckpt           a hidden upset found by the state compare; every        L1, L3, L5
                       restore against the testbench's record; a mismatch
                       in each step of a checkpoint and a restore; a
                       corrupted bank; partial store words at 8 x 2 and
                       1 x 50 and the 64 x 1,024 build; CKPT, the timer and
                       a mismatch in one cycle; a checkpoint during a
                       self-test; the checkpoint and rollback times
test_ls_coverage_gaps  the test-plan cover points that the modules above       none
                       miss: refusals during a self-test and after a
                       rollback, each EVENTS bit cleared alone and a clear
                       meeting a set, a state difference at ROLLBACK_LIMIT
                       0, a FIRST_MISMATCH clear meeting a mismatch event,
                       and the saturation of the counts
=====================  ======================================================  ==============

The counts saturate only after 65,535 events, so ``test_counts_saturate``
loads 0xFFFE into the three counts through the hierarchy and the model,
with the assertions switched off for that cycle and the two after it.

Formal proofs
=============

SymbiYosys proves the properties below at small sizes, run by
``make formal``. Each job has a harness in ``dv/formal/ls`` that states its
properties as immediate assertions over harness state. The store, shift and
checkpoint harnesses run with ``multiclock on``, because their units clock
rarely changing registers through clock gates. Every prove job is
unbounded (abc pdr), and each file has a cover job that reaches its cover
points, so that the proofs are not vacuous.

=================  ==========================  ============================================
Job                Sizes                       Property
=================  ==========================  ============================================
ls_stagger         DELAY 1, 2 and 3            checker_in, the checker's run enable, reset
                                               and quiesce request, and the delayed main
                                               outputs and acknowledge equal their values
                                               exactly DELAY cycles earlier in every cycle,
                                               reset included
ls_cmp             SAFE_OUT 4'b0110            soc_out is main_out or the hold register,
                                               main_out while not isolated, and SAFE_OUT
                                               from a safe load or reset while ISOLATE
                                               stays high
ls_isolate         DELAY 1, 2 and 3, with the  soc_out is SAFE_OUT after reset, from a
                   stagger and the sequencer   rollback entry or recovery fault until the
                                               first RUN cycle, and in FATAL, and the alarm
                                               pair is complementary
ls_store           (NC, L) = (1, 2), (8, 5)    the current bank is never written, restore
                   and (8, 16)                 reads come from it, a watched word of the
                                               current bank never changes, and the bank,
                                               valid bit and stored CRC change only at a
                                               commit
ls_shift           (NC, L) = (1, 2), (8, 5),   scan enable window, pulse k exactly S + 4 +
                   (16, 2) and (64, 2), with   4k cycles after the start, exactly L pulses,
                   the clock control, scan     WORDS writes or reads, zero pad bits, and a
                   path and store              free stream bit in word i / 32, bit i mod 32
ls_ckpt            (DELAY, NC, L) =            pulses and scan enable only while both run
                   (2, 8, 2), (1, 16, 2) and   enables are low and only in CKPT_SHIFT or
                   (3, 8, 2), every unit but   RB_RESTORE, exactly L pulses at a commit and
                   the compare and registers   at the end of a restore, and the commit
                                               exactly 4L + S + POST + D + 3 cycles after
                                               the acknowledge
=================  ==========================  ============================================

In ``make formal`` the checkpoint cover job reaches a commit at step 51
and the end of a restore at step 93. Each proof was run once against
deliberate changes in copies of the RTL (a checker enable from the wrong stage, no SAFE_OUT load
in reset, a write to the current bank, a shift one frame short, non-zero pad
bits, a stop two cycles short and others), and each change was caught.

The bound checkers restate the proved properties as concurrent assertions,
so that they hold in every simulation and at every build size and not only
at the proof sizes. The checkpoint time and the word order of a shift are
restated by the assertions below.

========================  ============  ========  ==============================================
Assertion                 Bound to      Proof     Property
========================  ============  ========  ==============================================
checkpoint_decision_time  mlb_ls_regs   ls_ckpt   a CKPT_SHIFT cycle is the decision cycle (commit
                                                  or state difference) exactly when it is
                                                  4L + S + POST + D + 3 cycles after the cycle
                                                  in which the acknowledge is seen
checkpoint_commit_time    mlb_ls_regs   ls_ckpt   the current bank changes only at the end of
                                                  that decision cycle
words_in_address_order    mlb_ls_store  ls_store  the store access n of a shift, counted from
                                                  zero at its start, is at word n of the bank,
                                                  and n is below WORDS
========================  ============  ========  ==============================================

The checkpoint assertions are bound to the register file, because it is the
one unit that has DELAY, CHAIN_LENGTH and SE_SETTLE among its parameters, and
its ports carry the sequencer's state, the commit and the current bank.
The sequencer leaves CKPT_QUIESCE only on the acknowledge, so the first
CKPT_STOP cycle marks it. A mismatch in CKPT_STOP leaves for a rollback
before any decision, and a reset disables both assertions.

``test_selftest_stuck_group`` forces one group's compare to zero, which the
compare unit's checker would flag. The test therefore forces that checker's
``suspended`` signal high for the forced cycle and the one that shows it,
which stops the compare checker alone while every other checker stays on.
``test_counts_saturate`` writes the counts close to their top through the
hierarchy, which the register checker would see as a count that jumped, so
it suspends that checker alone in the same way for the write and the two
cycles after it. ``$assertoff`` cannot be used for either, because
Verilator ignores its scope and switches off every assertion of the
design.
