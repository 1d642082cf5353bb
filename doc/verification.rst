==========================================
Montbretia-LBIST verification plan
==========================================

.. sectnum::

Testbench
=========

The block is verified against one transaction-level reference model,
``dv/model/mlb_model.py``, written from the interface datasheet. It covers
the PRPG, phase shifter, weights, input-cell bits, masks, compactor, MISR,
windows, per-window reload, the signature ring and the verdict, and it
tracks unknown bits so that an unmasked X gives an unknown signature. It
also models the testbench core and the production-scan decompressor,
including a GF(2) solver for tester channel words. The tap table is read
from ``rtl/mlb_taps_pkg.sv``, the same constant table the RTL uses.

galois checks the model independently in ``dv/model/test_model.py`` and
``dv/model/test_edt_model.py``: both polynomials are primitive, PRPG
advances equal multiplication by x modulo P(x), and signatures equal the
polynomial remainder of the compacted stream.

The testbench core ``dv/tb/mlb_tb_core.sv`` is a pipelined
multiply-accumulate unit with hand-written muxed scan, two declared X
sources and a stuck-at fault injector on any cell's capture input. Every
operand, product and accumulator flop is a scan cell. Its chain count,
chain length and operand width are parameters, so that CI runs short
chains. ``dv/model/core_check`` compares the core against its model on
Icarus and Verilator.

The harness ``dv/tb/mlb_tb_top.sv`` connects ``mlb_top`` to the core. The
cocotb environment ``dv/tests/mlb_env.py`` holds the clocks (WRCK can be
stopped and its phase swept), a 1500 serial driver, an APB driver built on
cocotbext-apb, the quiesce and core-reset responders with programmable
delays, and a cycle watchdog. Expected values come from the model, never
from the design. Every test has a fixed seed, and the bound assertion
checkers of ``rtl/sva`` are compiled in with ``--assert``.

Every Verilator build, top-level and unit, starts from a random initial
state. It is compiled with ``--x-assign unique`` and ``--x-initial unique``
and run with ``+verilator+rand+reset+2``, so each flop and latch takes its
own value at time zero. The random seed (``+verilator+seed``) of a
top-level run is the fixed seed of its test, a CRC-32 of the configuration
and test names, and each unit bench has one fixed seed. The harness keeps
the bound checkers off until four clk edges after rst_n is first seen low,
when the synchronized reset has been applied, and then discards the
assertion attempts begun before that. The WRCK-domain checkers also wait
for two WRCK edges, because WRCK may first run long after power-up. A run
in which rst_n is not low within the first 32 clk edges stops with an
error. The environment raises and drops WRSTN before the clocks start,
because the asynchronous clear of the WIR and mode flops acts only on an
edge in simulation.

Configurations
==============

The top-level runner ``dv/tests/run_tests.py`` builds the harness in the
configurations below.

==========  ======  ======  =====  ========================================
Name        Chains  Length  Width  Options
==========  ======  ======  =====  ========================================
default     32      4       16     all options on
short       8       1       1      PAR_PORT_EN = 0
two         8       2       2      EDT_EN = 0
long        8       16      16     WINDOW_SIG_EN = 0
edt_nopar   16      8       8      PAR_PORT_EN = 0
fourstate   32      4       16     all options on, Icarus
==========  ======  ======  =====  ========================================

Icarus 13 does not read interface ports, so the fourstate configuration
simulates the harness as elaborated by Yosys. That netlist turns if and
case statements into multiplexers (section 6).

The top-level runners of the three blocks share ``scripts/top_runner.py``
for their builds, test selection, seeds and result tables. Each runner
holds only the data of its block, which is its configurations, file lists,
testbench, build arguments and waivers. A test that fails for a known design
reason is listed with the reason in ``known_failures.txt`` beside its
runner. It is reported as KNOWN and does not fail the run, but a listed test
that passes does.

Unit testbenches exist for the hardest units: ``dv/unit/seq`` (mlb_seq with
mlb_occ, cycle-exact pattern timing, every abort phase, reload and ring),
``dv/unit/wsp`` (mlb_wsp with mlb_wbr, every opcode, the register-access
crossing against a 320 MHz responder, WRSTN without WRCK) and
``dv/unit/regs`` (mlb_regs, access errors, command rules and the meeting
of APB and 1500 accesses).

Test plan
=========

The features of the datasheet and the top-level tests that cover them are
listed below.

===========================================  ==================================================
Feature                                      Tests
===========================================  ==================================================
run over 1500, pass and fault                test_racc_run_good, test_racc_run_fault
128 patterns, scan loads against the model   test_patterns_128
last chain cell observed (L = 1, 2, 4, 16)   test_last_cell_fault
back-to-back runs, run after abort           test_back_to_back, test_run_after_abort
signature ring, partial rewrite              test_ring_partial_rewrite, test_ring_push_collision,
                                             test_ring_pop_collision
per-window reload and ARM timing             test_reload_arm, test_reload_arm_timing,
                                             test_arm_refusals
faults in some windows only                  test_window_partial_fault
zero seed at START and at a boundary         test_zero_seed
abort in every phase                         test_abort_phases, test_abort_launch_capture,
                                             test_abort_before_quiesce_ack,
                                             test_abort_in_check_cycle
START after DONE with a slow acknowledge     test_start_after_done_slow_ack
DONE, irq and verdict pins together          test_done_irq_timing
pattern overhead at every SE_SETTLE          test_pattern_overhead
capture shape at the ports                   test_capture_shape
configuration and access errors              test_config_errors, test_access_errors,
                                             test_racc_errors, test_random_apb
1500 polling and reset around a request      test_racc_poll_pending, test_racc_during_reset,
                                             test_racc_reset_sweep, test_wrck_stop_racc
rst_n alone in mid-run and in handshakes     test_reset_mid_load, test_reset_mid_capture,
                                             test_reset_quiesce_wait, test_reset_core_reset_wait,
                                             test_rst_n_apb_burst,
                                             test_apb_first_cycle_after_reset
acknowledges still high from before rst_n    test_reset_old_core_reset_ack,
or from power-up                             test_reset_old_quiesce_ack,
                                             test_power_up_core_reset_ack
WRSTN alone, WRCK stopped                    test_wrstn_mid_run, test_wrstn_mid_access,
                                             test_wrstn_first_access, test_wrck_stop_run,
                                             test_select_wir_drop
WRSTN 0.4 to 26 ns after a 1500 update       test_wrstn_after_update,
                                             test_wrstn_after_update_slow_clk
wrapper modes and transparency               test_wrapper_transparency,
                                             test_wrapper_extest_inward,
                                             test_wrapper_extest_outward,
                                             test_wrapper_parallel,
                                             test_wrapper_isolate_bypass,
                                             test_wrapper_run_isolation
core_clk under inward EXTEST in a run and    test_wrapper_extest_inward_run,
in the release after rst_n                   test_wrapper_extest_inward_reset
X sources                                    test_no_mask_x_known, test_x_masked_pass,
                                             test_x_unmasked_fail (fourstate)
power-up from unknown values                 test_power_up_unknown (fourstate)
production scan                              test_edt_sparse_cubes, test_edt_dense_cubes,
                                             test_edt_fault_verdict, test_edt_session_edges,
                                             test_edt_abort_marker, test_edt_abort_load,
                                             test_edt_reload_mask, test_edt_reset_load
===========================================  ==================================================

The cover points of the plan are listed in
``dv/code_coverage/cover_points.txt`` and measured by ``make coverage``.

Formal proofs
=============

The clock controller and the 1500 wrapper are proved with SymbiYosys. The
jobs are in ``dv/formal`` and ``make formal`` runs them, printing one row
per job and failing unless every job reports PASS. A core_clk pulse at a
clk edge is taken as the gate-enable flop being high in the cycle that ends
at that edge.

The clock controller is proved with every sequencer input, the inward
EXTEST select and rst_n unconstrained. Two assumptions are made: rst_n is
low in the first cycle, and SE_SETTLE stays within 1 to 6 and does not
change while a run owns the clock. The properties below are proved for all
time with abc pdr.

======================  =====================================================
Property                Statement
======================  =====================================================
capture_follows_launch  a launch pulse is always followed, on the next edge,
                        by a capture pulse with core_scan_en low
capture_pair_only       while a run owns the clock and core_scan_en is low,
                        at most two pulses occur, on consecutive edges
settle_before_launch    core_scan_en has been low for exactly S cycles at
                        the launch pulse
shift_pulse_spacing     a pulse with core_scan_en high is at least 4 cycles
                        after any earlier pulse
======================  =====================================================

The wrapper is proved with 8 input and 8 output cells, with and without
PAR_PORT_EN. WRCK, the gated clocks and the update latches are modelled
exactly, and WRSTN clears the WIR and the mode flops without a clock. Every
WRCK-domain input, isolate and the run bits may change at any time. The
only assumption is that WRSTN is low at power-up. The instruction used in
the properties comes from a model of the WIR built from the datasheet.

========================  ===================================================
Property                  Statement
========================  ===================================================
transparent_in_reset      with WRSTN low and isolate low, every functional
                          output equals its input
transparent_default       with no EXTEST or isolating bypass active and
                          isolate low, the functional path is transparent
                          under any WIR and WBR activity
transparent_preload,      the same for WS_PRELOAD and WS_REG_ACCESS
transparent_reg_access
update_holds_inward,      under EXTEST an output driven from the update
update_holds_outward      stage changes only in the WRCK high phase after a
                          WBR update edge
outward_from_update       under outward EXTEST soc_func_out equals the
                          output cells' update stage
outward_blocks_core       under outward EXTEST soc_func_out does not follow
                          core_func_out
========================  ===================================================

Each proved property is also written as concurrent SVA in the bound
checkers and runs in every Verilator simulation. transparent_in_reset
appears there as two assertions, mlb_wsp_mode_clear_in_reset (WRSTN low
clears every mode select) and mlb_wbr_transparent_rise (no mode select
gives a transparent path), because mlb_wbr has no WRSTN input.

Mutation testing
================

``make mutants`` plants one-line faults, drawn with shuf, in copies of the
RTL and runs each against its catching test. The table, the method and
the results are in ``dv/mutants/mutants.tsv`` and the mutation report
(doc/mutants.rst).

Four-state limits
=================

Icarus does not read the RTL, so the four-state tests run on the netlist
that Yosys elaborates. Yosys keeps case equality, and the verdict compare
uses it, so an unmasked X gives FAIL on that netlist as in the RTL.
Other if and case statements become multiplexers there, which makes the
netlist more pessimistic about X than the RTL text.
