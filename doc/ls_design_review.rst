=====================================================
Lockstep and rollback subsystem design review results
=====================================================

.. sectnum::

Method
======

The subsystem's plan was reviewed before design work by a reviewer who had
only the requirements and the plan. The reviewer worked ordinary operation,
limits, errors, mode changes and the budgets through the plan step by step
and reported only faults that could be shown with a failing case. Each case
below was fixed in the plan before the datasheet was written, and the last
column names the test or run that covers it. The datasheet itself has not
had a separate review.

Review of the plan
==================

The findings of the review of the plan are listed below.

====  =============================================  ========  ==================================================  ==============================================
Case  Failing case                                   Severity  Fix                                                 Covered by
====  =============================================  ========  ==================================================  ==============================================
L1    A frozen mismatch re-triggered the rollback    high      Mismatch events are taken only while the pair       test_l1_frozen_mismatch,
      every cycle during the wait for                          runs and in a checkpoint before its shifting        test_mismatch_in_restore,
      recovery_ack, or counted as a second                     starts. The compare is masked from the event        test_transient_at_resume
      mismatch and went fatal.                                 until DELAY cycles after the main core is
                                                               enabled again.
L2    A rollback by core reset stopped the clocks    high      The run enable is raised together with both core    test_l2_core_reset_rollback,
      first, so a core with synchronous reset saw              resets for CORE_RESET_CYCLES and both drop in the   test_soft_error_main and
      no edge in reset and resumed with the upset.             same cycle, so the cores stop in their reset        test_soft_error_checker
                                                               state.                                              (no_scan build)
L3    A state that did not fill whole store words    medium    A bank holds ceil(CHAIN_LENGTH x NUM_CHAINS / 32)   test_partial_word,
      lost its last word, so a restore shifted                 words. The last word is written padded with zeros   test_corrupted_bank (chain2,
      stale data in with a passing CRC.                        and the restore drops the pad. The CRC covers the   chain1), scan unit tests,
                                                               state bits of the bank, not the pad.                shift-count proof (make formal)
L4    recovery_ack stuck high let the restore run    medium    recovery_req is raised only while the acknowledge   test_l4_ack_stuck_high,
      and then hung the pair in its wait for the               is low, and each of the three waits is bounded by   test_l4_ack_stuck_low,
      acknowledge to fall, with no alarm.                      RECOVERY_TIMEOUT with expiry fatal.                 test_l4_ack_stuck_after_rise
L5    A self-test written in the first cycle after   medium    SELFTEST starts only while the pair runs with the   test_l5_selftest_first_cycle,
      reset ran into the compare mask and reported             compare unmasked and is refused otherwise. The      test_l5_selftest_meets_timer,
      a good comparator as failed.                             timer and CKPT wait for it, and a real mismatch     test_l5_selftest_meets_mismatch,
                                                               aborts it without a result.                         test_ckpt_during_selftest
====  =============================================  ========  ==================================================  ==============================================

The reviewer also recomputed the checkpoint and rollback times, the store
bandwidth at 64 chains and the single-cycle paths, and found them within the
plan. The CRC did not fit the scan unit's first area budget as a 32-bit
parallel update, so it takes one shift slice per clk cycle and the unit's
budget is 350 cells.
