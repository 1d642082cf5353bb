========================================================
Lockstep and rollback subsystem implementation datasheet
========================================================

.. sectnum::

Design
======

The subsystem is synthesized and timed on the ASAP7 PDK with the stock
OpenROAD flow scripts, from the same flow settings as the other two
blocks. ``make synth`` runs ``scripts/synth.sh ls``, which calls the flow's
``synth`` target once per build with ``syn/ls_config.mk`` and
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
1 % (outputs) of the period, against clk. main_in follows soc_in and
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
the plan's budget, as measured by ``make synth``. A unit's count includes
its clock gates. The RAM macro is counted on its own (one macro,
343.99 um2) and is left out of every count.

==============  ======  =======  =====  ==============
Unit            Budget  Default  Flops  NUM_CHAINS = 0
==============  ======  =======  =====  ==============
mlb_ls_stagger  300     265      264    265
mlb_ls_cmp      350     478      100    478
mlb_ls_occ      80      90       13     10
mlb_ls_scan     350     354      80     none
mlb_ls_store    150     78       41     none
mlb_ls_seq      450     505      47     293
mlb_ls_regs     900     642      128    496
Top level       none    73       2      71
Total           2,580   2,485    675    1,613
==============  ======  =======  =====  ==============

The flat default build has 2,380 cells (424 um2, 193 of them buffers),
against the plan's limit of 3,500, and the flat build without chains has
1,485. The total is within the plan's budget, but four units exceed their
own: mlb_ls_cmp, mlb_ls_seq, mlb_ls_occ and mlb_ls_scan. In mlb_ls_cmp the
64 hold flops with their load select and the two-input output
multiplexer take about 256 cells before any compare logic, because ASAP7
has no multiplexer cell. Of the top level's 73 cells, 64 are buffers on the
main_in feedthrough.

Several registers that change rarely (the configuration registers and
counts, the self-test result, the stored CRC and the store's packing
buffer) are clocked through their own clock gates instead of a hold
multiplexer. For mlb_ls_scan and mlb_ls_store a Yosys count of the two
units alone fell from 555 to 406 cells with the gates. That count was made
outside ``make synth``.

Timing
------

No setup path fails at the slow corner at 320 MHz. The table gives the
worst slack after synthesis in picoseconds.

============  ======  ===============  =========
Build         Setup   Register to      Hold, BC
                      register
============  ======  ===============  =========
flat default  +887.8  +2,426.3         -2.0
hier default  +916.9  +2,295.5         -2.0
flat chains0  +931.2  +2,573.5         +36.7
hier chains0  +946.2  +2,512.5         +36.7
============  ======  ===============  =========

The worst setup path of every build is the APB read multiplexer from paddr
to prdata, which carries the 30 % input and output budgets. The worst
register-to-register path runs from the sequencer's state through the
shared timer and wait counter. The 40 hold endpoints that fail by up to
2.0 ps are the RAM macro's inputs (wd_in, addr_in and we_in), driven
straight from flops, against the macro's hold requirement of 50 ps with
ideal clocks. Hold repair in layout is expected to fix them. No layout of
the subsystem has been run.
