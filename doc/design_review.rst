=====================
Design review results
=====================

.. sectnum::

Method
======

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through the plan
step by step and reported only faults they could show with a failing case.
A second reading of the plan against the requirements added six cases. Each
case below was either fixed in the plan before the RTL was written or
settled in the specification, and the last column names the test or run
that covers it.

First review
============

The findings of the first review are listed below.

====  =============================================  ========  ==================================================  ==============================================
Case  Failing case                                   Severity  Fix                                                 Covered by
====  =============================================  ========  ==================================================  ==============================================
R1    The MISR sampled after each shift pulse, so    high      The MISR samples at the clk edge before each        test_last_cell_fault at L = 1, 2, 4 and 16,
      the last response bit of a chain was lost and            shift pulse, and the PRPG advances after it.        scan-load cross-check in test_patterns_128
      a stimulus bit was compacted (L = 1 observed
      nothing).
R2    The MISR kept its value from the previous      high      The MISR clears at entry with the seed load.        test_back_to_back, test_run_after_abort
      run, so a second run without rst_n failed a
      good core.
R3    A 1500 poll during a pending access            high      Separate request stage, holding register written    test_racc_poll_pending (16 WRCK phases),
      overwrote the request bundle, and done and               before the acknowledge, done from the               test_racc_poll_while_pending (unit)
      read data were captured across domains.                  synchronized acknowledge, data captured only
                                                               when done.
R4    With fewer than 16 expected words written,     medium    The ring rotates 16 - W times at entry and again    test_ring_partial_rewrite, ring_after_full_run
      window 0 was compared with a stale entry.                after the last window.                              (unit)
R5    A build without the parallel port could not    medium    WPI and WPO are always top-level ports. The         make lint and make elab on every option set,
      keep mlb_edt.                                            option removes only the parallel WBR                EDT tests in the edt_nopar build
                                                               configuration.
R6    rst_n in mid-run released a core that held     high      core_reset_req resets to one and the controller     test_reset_mid_load, test_reset_mid_capture,
      scan data.                                               completes the release handshake after reset.        test_reset_quiesce_wait,
                                                                                                                   test_reset_core_reset_wait
R7    ARM sampled twice at a boundary loaded the     high      Every boundary with RELOAD waits for ARM and        test_reload_arm_timing, test_reload_arm,
      mask without the seed.                                   takes it once, for seed and mask together.          reload_arm_early and reload_arm_late (unit)
R8    A request flop powered up high, or a push      high      WRSTN clears the request without a clock. The       test_power_up_unknown (Icarus),
      was executed twice across rst_n.                         clk side executes only a rising request seen low    test_racc_reset_sweep,
                                                               since its reset, and answers a request high at      request_high_at_reset_exit and
                                                               reset exit with an error.                           reset_between_execution_and_acknowledge (unit)
R9    An abort in the quiesce wait reset a busy      high      That abort only ends the handshake. Every exit      test_abort_before_quiesce_ack,
      core, and a START took a stale acknowledge.              waits for quiesce_ack low before DONE.              test_start_after_done_slow_ack
R10   Constant core inputs capped transition         high      During a run every input cell drives a PRPG bit     test_wrapper_run_isolation, input_bits check
      coverage near 60 %.                                      that holds through launch and capture.              in test_patterns_128
R11   Inward EXTEST updated and captured against a   medium    The synchronized inward-EXTEST decode stops         test_wrapper_extest_inward, assertion
      free-running core clock.                                 core_clk outside a run.                             extest_stops_clock
R12   The signature store was larger than            low       The budget was raised. The ring is a clock-gated    make synth
      budgeted.                                                shift ring.
====  =============================================  ========  ==================================================  ==============================================

Second review
=============

The cases of the second reading are listed below.

====  =============================================  ========  ==================================================  ==============================================
Case  Failing case                                   Severity  Fix                                                 Covered by
====  =============================================  ========  ==================================================  ==============================================
S1    With WRCK idle at key-on, an unreset WIR       high      Every mode select and the request flop are          test_power_up_unknown (Icarus),
      could stop the core clock or drive the                   cleared by WRSTN without a WRCK edge, and WRSTN     test_wrstn_clears_without_wrck (unit), formal
      boundary cells once WRSTN rose.                          must be low at power-up.                            wbr_prove
S2    rst_n in mid-run removed the isolation         high      The isolation control resets to one and is          test_reset_mid_load and test_reset_mid_capture
      before the core was in reset, so scan data               released only after core_reset_ack, as in the       (soc_func_out checked until core_reset_ack),
      reached the SoC.                                         exit sequence.                                      reset_in_run (unit)
S3    A glitch of the WIR decode during an update    high      Each mode select is its own flop, loaded from a     formal wbr_prove (transparency under any WIR
      could put an update value on a functional                decode of the shift stage at the WIR update.        activity), assertion
      output or drop a core clock pulse.                                                                           mlb_wsp_functional_update. A glitch itself is
                                                                                                                   not visible in zero-delay simulation
S4    SEED and MASK_NEXT written after START but     high      The set is held (writes and ARM refused) from       test_reload_arm_timing, test_arm_refusals
      before entry loaded them replaced window 0's             START until entry has loaded it, and RELOADED
      set.                                                     then reports that the set is free.
S5    An abort in the quiesce wait either took a     high      quiesce_req is kept high until quiesce_ack is       test_abort_before_quiesce_ack,
      stale acknowledge later or hung.                         seen, then dropped, and the exit waits for the      abort_in_quiesce_wait (unit)
                                                               acknowledge to fall.
S6    After a zero-seed error ARM stayed set, so     medium    ARMED clears whenever the controller goes idle,     test_zero_seed, test_arm_refusals
      SEED could never be corrected, and an old                and ARM is refused while idle.
      ARM leaked into the next run.
====  =============================================  ========  ==================================================  ==============================================

Release findings
================

The cases below were found by the release runs, not by a review. The
layout run found L1. The top-level tests from random initial state found
no design fault. They showed only that the checkers must wait for the
resets, as described in the verification plan (section 1).

====  =============================================  ========  ==================================================  ==============================================
Case  Failing case                                   Severity  Fix                                                 Covered by
====  =============================================  ========  ==================================================  ==============================================
L1    The WBR update gate ran on inverted WRCK.      high      The update gate runs on WRCK, and the update        make pnr slew, capacitance and fanout checks,
      Clock-tree synthesis does not buffer through             latches open in the high phase after the UpdateWR   test_wbr_serial and test_wbr_parallel (unit),
      an inverter, so the gate drove 64 latches                edge, so the tree builder buffers the strobe as     assertion mlb_wbr_update_closed_low, formal
      directly, with 65 max-slew violations (about             it does the shift clock. The update-pending flop    wbr_prove
      650 ps against 320 ps).                                  and the inverter are gone.
====  =============================================  ========  ==================================================  ==============================================

