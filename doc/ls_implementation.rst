========================================================
Lockstep and rollback subsystem implementation datasheet
========================================================

.. sectnum::

Design
======

The subsystem is synthesized and timed on the ASAP7 PDK with the stock
OpenROAD flow scripts, from the same flow settings as the other two
blocks. ``make synth-ls`` runs ``scripts/synth.sh ls``, which calls the
flow's ``synth`` target once per build with ``syn/ls_config.mk`` and
``syn/ls_constraints.sdc``. The shared settings of ``syn/flow.mk`` give the
slang frontend, the ASAP7 clock-gate wrapper in place of
``rtl/mlb_clock_gate.sv``, the RAM wrapper's synthesis view
``syn/mlb_ram_sp_asap7.sv`` in place of ``rtl/mlb_ram_sp.sv``, cells mapped
at the slow corner (WC) and hold checked at the fast corner (BC). Clocks
are ideal after synthesis.

The synthesis view builds the checkpoint store from fakeram7_256x32
macros, in rows for deeper stores and in columns for wider ones. The
default build's two banks of 128 words fit one macro. The macro's LEF and
Liberty file are listed in ADDITIONAL_LEFS and ADDITIONAL_LIBS. The
platform has one typical Liberty file for the macro, which serves both
corners.

Four builds are made, a flat and a hierarchical one of each parameter set
below. Flat builds give the subsystem's total and its timing, and
hierarchical builds count each unit on its own.

===========  =================================================
Build        Parameters
===========  =================================================
default      defaults (64 inputs and outputs, DELAY 2, 8 groups,
             8 chains of 512, SE_SETTLE 4)
chains0      NUM_CHAINS = 0
===========  =================================================

Constraints
===========

``clk`` has a period of 3,125 ps (320 MHz). ``main_clk`` and
``checker_clk`` are generated from it at the output ports. Every input and
output has a maximum delay of 30 % and a minimum delay of 2 % (inputs) or
1 % (outputs) of the period. The core outputs (main_out, main_quiesce_ack
and main_scan_out, and the checker's) are timed against the core clock
that launches them, so that in layout their launch carries the latency of
the subsystem's clock tree and clock gate to the clock port. Every other
port is timed against clk. After synthesis the clocks are ideal and the
generated clocks carry no latency. main_in follows soc_in and
soc_out follows main_out through wires and one multiplexer, so these
feedthroughs get the 40 % of the cycle that the two 30 % budgets leave.
Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs carry 2 fF, with a
fanout limit of 32. The timing script fails on any endpoint without a
constraint other than a generated clock's source port, and none is
reported.

Results
=======

Area
----

The table gives the cells of each unit in the hierarchical builds against
the plan's budget, as measured by ``make synth-ls``. A unit's count includes
its clock gates. The RAM macro is counted on its own (one macro,
343.99 um2) and is left out of every count.

==============  ======  =======  =====  ==============
Unit            Budget  Default  Flops  NUM_CHAINS = 0
==============  ======  =======  =====  ==============
mlb_ls_stagger  300     265      264    265
mlb_ls_cmp      350     417      101    417
mlb_ls_occ      80      72       13     8
mlb_ls_scan     350     351      80     none
mlb_ls_store    150     77       41     none
mlb_ls_seq      450     484      46     272
mlb_ls_regs     900     618      128    483
Top level       none    73       2      71
Total           2,580   2,357    675    1,516
==============  ======  =======  =====  ==============

The flat default build has 2,165 cells (407.1 um2, 171 of them buffers),
against the plan's limit of 3,500, and the flat build without chains has
1,398. The total is within the plan's budget, but three units exceed their
own: mlb_ls_cmp, mlb_ls_seq and mlb_ls_scan. Of the top level's 73 cells,
64 are buffers on the main_in feedthrough.

The hold register of mlb_ls_cmp takes soc_out in every cycle, and a
one-bit flag, set by the safe load and by reset and kept while ISOLATE is
high, selects SAFE_OUT at the output gate. Loading soc_out gives the
register its load and its keep through the output gate, so no bit needs a
load select in front of its flop. Each output bit still costs a flop and
two gates (about 192 cells for 64 outputs), because ASAP7 has no
multiplexer cell and the mapping builds each select from an AND3 and an
AO21. A version with the hold register on a gated clock measured 419
cells and was not used, because it adds a gated-clock register on the data
path, which an event-driven simulator without delays can sample one delta
late.

In mlb_ls_seq the cycle count is cleared from the exit condition of each
state instead of a compare of the next state with the state, and it
saturates through an OR with its all-ones term. About 80 of its cells form
the comparison of the count with CKPT_INTERVAL, as a build without that
comparison showed. The shift engine's tick counter in mlb_ls_occ has no
reset, because IDLE loads it before every step and no output depends on it
in IDLE.

Several registers that change rarely (the configuration registers and
counts, the self-test result, the stored CRC and the store's packing
buffer) are clocked through their own clock gates instead of a hold
multiplexer. For mlb_ls_scan and mlb_ls_store a Yosys count of the two
units alone fell from 555 to 406 cells with the gates. That count was made
outside ``make synth-ls``.

Timing
------

No setup path fails at the slow corner at 320 MHz. The table gives the
worst slack after synthesis in picoseconds, as measured by
``make synth-ls``.

============  ======  ===============  =========
Build         Setup   Register to      Hold, BC
                      register
============  ======  ===============  =========
flat default  +852.9  +2,472.8         -2.0
hier default  +871.9  +2,280.3         -2.0
flat chains0  +878.7  +2,636.4         +36.7
hier chains0  +903.9  +2,457.4         +36.7
============  ======  ===============  =========

The worst setup path of every build runs from paddr through the APB read
multiplexer to prdata, or to pslverr in the flat build without chains, and
carries the 30 % input and output budgets. The worst register-to-register
path runs from the sequencer's state or count into its count or its
rollbacks count. The flat build without chains is the exception, with its
worst path from the reset synchronizer into FIRST_MISMATCH. The hold
endpoints that fail, by up to 2.0 ps, are the RAM macro's inputs (wd_in,
addr_in and we_in), driven straight from flops, against the macro's hold
requirement of 50 ps with ideal clocks. The hold repair of the layout
fixes them (section 4).

Layout
======

Flow
----

``make pnr-ls``, which ``make pnr`` runs with the other blocks, lays out
the subsystem's default build whole (``rtl/mlb_ls.f``, no parameter
overrides) with the stock OpenROAD flow, from the same
``syn/ls_config.mk`` and ``syn/ls_constraints.sdc`` as ``make synth-ls``.
It runs ``scripts/pnr.sh ls``, which cleans ``build/pnr_ls``, runs the
flow's ``finish`` target on at most four cores, or fewer when JOBS is
lower, and then runs the sign-off script on the result through the flow's
``run`` target. ``scripts/netlist_sim.sh ls``
follows. ``scripts/pnr.sh ls --check-only`` repeats the checks on an
existing layout. The flow of ``make pnr`` took 21 minutes on four cores,
17 of them in detailed routing.

The die is given outright, because the RAM macro is 42 um tall and a core
sized from CORE_UTILIZATION would not hold it. The automatic macro placer
puts the macro against the right edge of the core (x from 31.6 to 40.0 um,
y from 4.2 to 46.2 um, orientation MX), with its pins on the side that
faces the logic. The platform's default power grid connects the macro's
M4 power pins to M5. The layout settings are listed below. DIE_AREA,
CORE_AREA, CTS_ARGS and the buffer allowance are the subsystem's own, in
``syn/ls_config.mk``, and the others are shared from ``syn/flow.mk``.
Other layout settings are the flow's defaults for ASAP7.

======================  ==================  ==============================================
Setting                 Value               Effect
======================  ==================  ==============================================
DIE_AREA                0 0 44 54 um        die of 44 x 54 um
CORE_AREA               2 2 42 52 um        core of 40 x 50 um
MACRO_PLACE_HALO        2 2 um              keep-out around the macro
PLACE_DENSITY           0.60                global placement target density
HOLD_SLACK_MARGIN       5 ps                hold repair margin over estimated parasitics
CTS_ARGS                -repair_clock_nets  clock tree without sink clustering
MLB_MAX_BUFFER_PERCENT  40 %                buffers that timing repair may add
======================  ==================  ==============================================

Sink clustering is turned off to take a buffer level off the clock path to
the flops, because a shorter insertion delay needs fewer hold buffers on
the SoC-side inputs. The flow's timing repair stops at 20 % of the
instances in new buffers. ``syn/hold_repair.tcl`` gives the repair steps
after the clock tree and after global routing an allowance of
MLB_MAX_BUFFER_PERCENT instead, through the flow's PRE_CTS_TCL and
PRE_GLOBAL_ROUTE_TCL hooks. In the layout of ``make pnr`` the repair
after the clock tree found 158 endpoints failing hold and added 577
buffers to 3,182 instances (tap cells included), which is 18.1 % and
within the default allowance as well. The repair after global routing
added 17 more buffers to 3,759 instances. After routing no hold path fails
at either corner (section 4.2).

Sign-off checks
---------------

The checks are those of the LBIST (Montbretia-LBIST implementation
datasheet, section 6.2). The sign-off script loads ``6_final.odb`` with the
parasitics that OpenRCX extracted into ``6_final.spef``, propagates all
clocks and checks setup, hold and the electrical limits at the slow (WC)
and fast (BC) corners. The clock periods are read back from the final
constraints, so a relaxed clock fails the run. The results of
``make pnr`` are given in the table.

==============================  ==========  =========  ======
Check                           Result      Limit      Status
==============================  ==========  =========  ======
signal nets routed              3,537       all        pass
router DRC violations           0           0          pass
worst setup slack, WC           687.4 ps    0 ps       pass
worst hold slack, WC            26.3 ps     0 ps       pass
worst setup slack, BC           760.9 ps    0 ps       pass
worst hold slack, BC            1.0 ps      0 ps       pass
max-slew violations, WC         0           0          pass
max-capacitance violations, WC  0           0          pass
max-fanout violations, WC       0           0          pass
max-slew violations, BC         0           0          pass
max-capacitance violations, BC  0           0          pass
max-fanout violations, BC       0           0          pass
clk period                      3,125 ps    3,125 ps   pass
unconstrained endpoints         none        none       pass
==============================  ==========  =========  ======

The subsystem has no latch, so the worst setup slack over all endpoints is
also that of flops and ports. Further figures of ``make pnr`` are
listed below. Each worst value is that of the pin with the least slack.

=====================================  =========  =========
Figure                                 WC         BC
=====================================  =========  =========
total negative slack, setup and hold   0 ps       0 ps
worst slew                             202.6 ps   7.8 ps
slew limit of that pin                 320 ps     227 ps
worst capacitance, pin limit 23.0 fF   3.2 fF     3.2 fF
largest fanout, limit 32               32         32
=====================================  =========  =========

``main_clk`` and ``checker_clk`` are the only endpoints without a delay,
as after synthesis, and the check ignores every port on which a clock is
defined. The hold slack of 1.0 ps at BC is the smallest timing margin of
the run.

Cells and area
--------------

The figures below were measured by ``make pnr``. Cell counts and
areas exclude tap, filler and decap cells and include the RAM macro
(351.1 um2 by its LEF outline), and utilization is the cell area over the
core area.

=============================  ===============  ===============
Figure                         After placement  After routing
=============================  ===============  ===============
cells                          2,520            3,314
utilization                    39.5 %           44.4 %
cell area                      783.3 um2        880.4 um2
core                           39.9 x 49.7 um   39.9 x 49.7 um
die                            44 x 54 um       44 x 54 um
wire length                                     12,954 um
=============================  ===============  ===============

Placement removes the 171 buffers of the synthesized netlist and adds 251
input and 252 output buffers. Clock-tree synthesis and routing add 794
cells to the placed netlist: 594 hold buffers (577 at clock-tree synthesis
and 17 after global routing, as the flow's own logs count them), 127 clock
buffers, 60 dummy clock loads and 13 delay buffers that balance the
latency of clk. Each hold buffer of ``6_final.odb`` was traced back through
other hold and input buffers to the port or cell that drives it, as listed
below.

=======================  ============
Origin                   Hold buffers
=======================  ============
soc_in                   428
pwdata                   115
rst_n                    5
recovery_ack             1
flops and gates inside   45
Total                    594
=======================  ============

The SoC-side inputs carry a minimum delay of 2 % (62.5 ps) from clk at the
port, against a clock insertion of about 210 ps at WC to the flops that
capture them, so every bit of soc_in and pwdata needs several buffers.

Gate-level simulation
---------------------

``scripts/netlist_sim.sh ls`` runs the synthesized netlist
(``1_2_yosys.v``) under Icarus with the ASAP7 RVT cell models,
``empty.v`` and a behavioural model of the RAM macro,
``dv/ls/netlist/fakeram7_256x32.v``. The model reads on a clock edge with
ce_in high and we_in low, keeps rd_out through writes and idle cycles, and
turns the words that an access with an unknown enable or address may have
written into X. The netlist has flat ports, so it is the simulation top
itself and keeps the default parameters. The tests are in
``dv/ls/netlist/test_ls_netlist.py``, and each runs in its own simulation,
so every net starts at X. The bench drives the SoC side and the APB port,
answers recovery_req after three cycles, and models both cores as
scan-testable cores of 8 chains of 512 flops that follow the core
requirements of the subsystem datasheet. Its expected values are the
datasheet's reset values, cycle counts and register contents, and the
restored state comes from the core model. The results of ``make pnr``
are listed below.

=======================  ======  ====================================================
Test                     Result  Checks
=======================  ======  ====================================================
test_reset_from_x        pass    the data inputs (soc_in and the APB address, data,
                                 strobes, pwrite and pprot) are X until two cycles
                                 before R. From the third cycle in reset every
                                 control output is known to the end of the run and
                                 shows its reset value, with SAFE_OUT on soc_out and
                                 both core clocks running. A read set up in reset
                                 completes in R with the ID value, main_rst_n rises
                                 in R + 1 and checker_rst_n in R + 3, every register
                                 reads its reset value, and the pair then runs 100
                                 cycles with soc_out equal to main_out
test_rollback_and_fatal  pass    a CKPT command quiesces the main core two cycles
                                 after its access, the checkpoint takes 2,062 cycles
                                 from the acknowledge with 512 shift pulses to each
                                 core and leaves both unchanged, and STATUS,
                                 CKPT_COUNT and EVENTS show the commit. A flip in the
                                 main core gives fault_event and SAFE_OUT in cycle
                                 t0 + 4, the restore gives both cores the state of
                                 the checkpoint, and the counts, FIRST_MISMATCH,
                                 EVENTS and STATUS.ROLLBACKS follow. A second flip at
                                 ROLLBACK_LIMIT 1 enters FATAL with alarm_p high,
                                 SAFE_OUT and main_rst_n low for 60 cycles and cause
                                 LIMIT
=======================  ======  ====================================================

The control outputs are those whose value matters whatever the other
outputs show: pready, pslverr, irq, soc_out, recovery_req, fault_event,
alarm_p, alarm_n, and the clock, reset, quiesce request and scan enable of
each core. prdata, main_in, checker_in and the scan inputs are qualified
by pready, soc_in or a shift pulse. With a model that inverted one bit of
every word read, test_rollback_and_fatal failed on the restored state.

Open items
----------

Only the default build is laid out. The build without chains is
synthesized and timed by ``make synth-ls`` only. The routed netlist
(``6_final.v``) is not simulated, for the reason given for the LBIST
(Montbretia-LBIST implementation datasheet, section 6.5).
