==========================================
Scan network node design review results
==========================================

.. sectnum::

Method
======

The node's plan was reviewed before design work by a reviewer who had only
the requirements and the plan, and the datasheet was reviewed again in the
same way before the RTL was final, because it settled many details that the
plan left open and departed from the plan in places. The reviewers worked
concrete cases through the documents step by step and reported only faults
they could show with a failing case. Each case below was fixed in the plan
or the datasheet, or is settled by an integration rule, and the last column
names the test or run that covers it.

Review of the plan
==================

The findings of the review of the plan are listed below.

====  =============================================  ========  ==================================================  ==============================================
Case  Failing case                                   Severity  Fix                                                 Covered by
====  =============================================  ========  ==================================================  ==============================================
S1    A WRITE committed on its last data word and a  high      Nothing takes effect before the last word of a      make model, test_short_write_every_position,
      scan slice pulsed the core before the packet             packet. A WRITE commits on its status word and a    test_short_scan_every_position, the link's
      was complete, so a packet cut by a reset                 shift waits for the last payload word.              short-packet proof (make formal)
      upstream still took effect.
S2    A reset of one side of the bridge cleared one  high      Either reset empties both halves through a reset    make model, test_bridge_reset_alone,
      pointer, so old words were read again or the             handshake between the domains, and writing          test_node_reset_with_bridge, bridge unit tests
      FIFO looked over-full.                                   resumes at the next start of packet.
S3    The repair ports changed while the core ran:   high      Staging and active repair stages. The active        test_repair_chain_functional,
      after reset before the fuse load, and while              stage changes only while the node holds the core,   test_repair_power_up_wait,
      the chain shifted.                                       and repair_wait holds the release until the first   test_repair_stray_update, test_repair_apply
                                                               repair_update.
S4    The scan exit let the core run from the last   medium    core_reset_req is raised and acknowledged while     test_abort_mid_scan, test_rst_n_mid_scan,
      pattern before its reset, and the clock gate             the clock is stopped and the collars hold the       test_bist_exit_holds_core,
      reset open.                                              memories. The gate is closed in reset.              test_bist_reset_mid_run
S5    A full-width slice at the end of a four-word   medium    The spacing rule is stated per node in clk cycles   test_spacing_limit_and_overrun,
      packet read stale chain tails.                           and the overrun check enforces exactly it.          test_spacing_review_case
====  =============================================  ========  ==================================================  ==============================================

Review of the datasheet
=======================

The findings of the review of the datasheet are listed below.

====  =============================================  ========  ==================================================  ==============================================
Case  Failing case                                   Severity  Fix                                                 Covered by
====  =============================================  ========  ==================================================  ==============================================
N1    A run with REPAIR_EN cleared both repair       high      The test pass clears only the active stage. A       test_repair_abort_each_pass,
      stages, so an abort or an unrepairable                   found repair loads the active stage for the verify  test_repair_directed, unit tests of the
      result released the core with the fused                  pass, REPAIRED and GOOD commit, and every other     analysis and repair registers
      repair gone.                                             outcome restores the active stage from staging.
N2    A repair_update that came before the node saw  high      repair_update is taken from the end of reset until  test_repair_power_up_wait,
      core_reset_ack after reset was stray, so a               the collars return, and in every exit from the      test_repair_stray_update
      fuse controller that pulses once hung the                rise of core_reset_req.
      release.
N3    The fuse controller's sequence gave no first   high      repair_shift and repair_update are ignored until    test_repair_power_up_wait
      cycle, so early shifts were lost and the                 the third clk edge with rst_n high, and the
      chain was misaligned.                                    sequence is required after every rst_n.
N4    core_reset_req could fall in the cycle the     high      core_reset_req falls at the third edge after the    test_entry_exit_order,
      clock opened, so a core with a synchronous               node sees core_reset_ack, after two free core_clk   test_clock_and_collars_timing
      reset never saw an edge in reset.                        pulses.
N5    The chain length stated (68 bits) did not      medium    Column indices take clog2(DW) bits in the stages    test_repair_chain_functional, repair unit tests
      match the chain's formula (72 bits).                     and the chain, which makes 68 correct.
N6    The first shift after the entry came three     medium    STATUS.SCAN_READY rises two edges after the gate    test_scan_entry_exit, test_pulse_timing
      edges after the core's last free pulse.                  closes, so the first shift pulse is four or more
                                                               edges after it.
N7    Slices that met a host still in its entry      medium    A SCAN packet that completes while the host is      test_stream_through_entry_and_exit
      were dropped without a trace, so that core               enabled but not ready is an overrun.
      lagged the stream by a shift.
N8    The bridge's behaviour was not specified, so   medium    The datasheet's bridge section gives the latency,   bridge unit tests, test_bridge_overflow,
      IN_ASYNC builds could not be verified.                   the pacing rule, overflow and both resets.          test_bridge_reset_alone
N9    A core that never acknowledged quiesce_req     medium    None in the RTL. Dropping quiesce_req before the    test_silent_core_holds_entry,
      kept the node busy until rst_n.                          acknowledge let a late acknowledge stop the clock   test_disable_every_entry_cycle,
                                                               of a core that was not quiesced at the next entry,  test_abort_every_entry_cycle,
                                                               so a disable or ABORT now waits for the             test_bist_abort_every_entry_cycle,
                                                               acknowledge and every entry completes the           test_entry_abandoned, test_bist_abort_points
                                                               four-phase handshake. An integration rule asks the
                                                               core to answer every quiesce_req, and the
                                                               datasheet states that a silent core holds the node
                                                               in its entry until rst_n.
N10   A repair register write that commits           low       None in the RTL. An integration rule forbids        none, integration rule in the datasheet
      between two shifts of the chain is taken.                shifting the chain while packets write repair
                                                               registers.
N11   PACKET_WORDS was required in nodes that have   low       The rule applies only while the host is enabled.    none, text only
      no scan host.
====  =============================================  ========  ==================================================  ==============================================

Protocol model
==============

The Murphi model of the packet protocol found two more cases, listed below.

====  =============================================  ========  ==================================================  ==============================================
Case  Failing case                                   Severity  Fix                                                 Covered by
====  =============================================  ========  ==================================================  ==============================================
M1    A reset of one side inside the handshake of    medium    An integration rule: a reset does not start while   make model (within the rule),
      an earlier reset let the bridge answer a                 an earlier reset's handshake runs, unless the       test_both_resets (bridge unit)
      stale hold and clear a pointer that the                  other side is still in reset. The handshake's
      other side was reading.                                  length is stated.
M2    A packet cut at a bridge had already been      medium    Stated in the datasheet: a short packet at the      make model, test_bridge_overflow
      committed or shifted in the nodes before it,             tail leaves the chain's state unknown, and the
      which the tester could not tell.                         tester reads back and restarts the scan load.
====  =============================================  ========  ==================================================  ==============================================

The datasheet review also found eight places where two careful readers could
build different hardware. Each was settled in the datasheet: the ports that
stay with NUM_CHANNELS = 0, a disable or ABORT in the capture window,
mbist_active during the entry, the results after an abort in the entry, the
edge at which scan counters change, the outcomes of repair_update meeting a
register write or a shift, the order of the repair chain, and which spare
holds a cell covered twice.
