================================================
Scan network node implementation datasheet
================================================

.. sectnum::

Design
======

The node is synthesized and timed on the ASAP7 PDK with the stock OpenROAD
flow scripts, from the same flow settings as the LBIST. ``make synth`` runs
``scripts/synth.sh sn``, which calls the flow's ``synth`` target once per
build with ``syn/sn_config.mk`` and ``syn/sn_constraints.sdc``. Both
blocks' configurations include the shared settings of ``syn/flow.mk``: the
slang frontend, the ASAP7 clock-gate wrapper ``syn/mlb_clock_gate_asap7.sv``
in place of ``rtl/mlb_clock_gate.sv``, cells mapped at the slow corner (WC)
and hold checked at the fast corner (BC). Clocks are ideal after synthesis.

Eight builds are made, a flat and a hierarchical one of each parameter set
below. Flat builds give the node's total and its timing, and hierarchical
builds count each unit on its own and name the units a path crosses.

===========  ==========================================
Build        Parameters
===========  ==========================================
default      defaults (W 16, 8 channels, two memories)
ch32         NUM_CHANNELS = 32
bus32        BUS_WIDTH = 32
async        IN_ASYNC = 1
===========  ==========================================

Constraints
===========

``clk`` has a period of 3,125 ps (320 MHz). ``core_clk`` is generated from
it at the output port. ``sn_in_clk`` is defined in every build, also with
3,125 ps, and is asynchronous to clk, because every crossing passes the
synchronizer wrapper or the bridge's Gray-coded pointers. Every input and
output has a maximum delay of 30 % and a minimum delay of 2 % (inputs) or
1 % (outputs) of the period, against clk, or against sn_in_clk for the
bus inputs and sn_in_rst_n in the build with the bridge. Inputs are driven
by ``BUFx2_ASAP7_75t_R`` and outputs carry 2 fF, with a fanout limit of
32. The timing script fails on any endpoint without a constraint other
than core_clk's sinks outside the node, and none is reported.

Results
=======

Area
----

The table gives the cells of each unit in the hierarchical default build
against the plan's budget, as measured by ``make synth``.

==========================  ======  =====  =====
Unit                        Budget  Cells  Flops
==========================  ======  =====  =====
mlb_sn_regs                 1,000   991    192
mlb_mbist_bira              900     1,916  243
mlb_mbist_seq               600     1,255  127
mlb_mbist_collar, two       400     524    128
mlb_sn_scan and mlb_sn_occ  400     993    129
mlb_sn_link                 250     494    69
mlb_mbist_repair            400     864    136
Total                       3,950   7,044  1,026
==========================  ======  =====  =====

The flat default build has 6,265 cells (891 um2, 565 of them buffers),
against the plan's limit of 5,000, so the node misses its area limit. The
other flat builds have 7,098 cells at 32 channels, 6,762 at a 32-bit bus
and 7,297 with the bridge, which alone takes about 950 cells in the
hierarchical build. Only mlb_sn_regs is within its budget. The largest
excesses are in the redundancy analysis, whose eight-entry fail list with
its parallel compares and decode of 32 failing bits is most of its area,
and in the March engine, whose first-fail record and fail counts take
about 250 cells.

Timing
------

No setup path fails at the slow corner at 320 MHz in any build. The table
gives the worst setup slack after synthesis in picoseconds.

=======  ==============  ===============  ====================
Build    Any path        Register to      sn_in_clk, register
                         register         to register
=======  ==============  ===============  ====================
default  +1,187          +2,084           none
ch32     +1,187          +2,146           none
bus32    +1,187          +2,082           none
async    +1,187          +2,068           +2,601
=======  ==============  ===============  ====================

The worst path of every build is the collar's two-input select from a
functional memory input to the memory output (func_mem_en to mem_en), a
pass-through that spends 60 % of the period in the port budgets. The worst
register-to-register paths are inside mlb_mbist_bira, from the record stage
to the fail list. The longest cross-unit chain runs from sn_in_valid
through mlb_sn_link and mlb_sn_scan to the register file, with over
1,300 ps to spare. Hold after synthesis is at least +36.7 ps at the fast
corner with ideal clocks.

Layout
======

The node has not yet been laid out. ``make pnr`` covers the LBIST only.
