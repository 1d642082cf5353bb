================================================
Scan network node implementation datasheet
================================================

.. sectnum::

Design
======

The node is synthesized and timed on the ASAP7 PDK with the stock OpenROAD
flow scripts, from the same flow settings as the LBIST. ``make synth-sn``,
which ``make synth`` includes, runs ``scripts/synth.sh sn``. The script
calls the flow's ``synth`` target once per build with ``syn/sn_config.mk``
and ``syn/sn_constraints.sdc``. Both blocks' configurations include the
shared settings of ``syn/flow.mk``: the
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
it at the output port. ``sn_in_clk`` is defined in every build with a
period of 1,250 ps, the maximum that the node allows (Montbretia scan
network node datasheet, section 11.1), and has sinks only in the build with
the bridge. Every input and output has a maximum delay of 30 % and a
minimum delay of 2 % (inputs) or 1 % (outputs) of the period of its clock,
which is clk, or sn_in_clk for the bus inputs and sn_in_rst_n in the build
with the bridge. The one exception is mem_rdata, which a memory launches
on clk. Its minimum and maximum delays are both 218 ps, the clock-to-output
of rd_out in the ASAP7 fakeram Liberty files, which give one typical corner
that the flow uses at WC and BC alike. Inputs are driven by
``BUFx2_ASAP7_75t_R`` and outputs carry 2 fF, with a fanout limit of 32.
The timing script fails on any endpoint without a constraint other
than core_clk's sinks outside the node, and none is reported.

Clock crossings
---------------

The paths between clk and sn_in_clk exist only in the bridge. They are
constrained one by one, as listed below, and the two clocks are not
declared asynchronous with ``set_clock_groups``. OpenSTA lets a clock group
override ``set_max_delay`` on the same paths. With both in the constraints
of the flat async build, ``report_checks`` found no path into the bounded
endpoints. Any other path between the clocks is timed as a synchronous path
and shows up in the reports.

==============================================  ==================  ====
Path                                            Setup               Hold
==============================================  ==================  ====
write_pointer to u_write_pointer_sync, stage 1  max delay 1,250 ps  none
read_pointer to u_read_pointer_sync, stage 1    max delay 1,250 ps  none
FIFO memory to out_entry                        max delay 1,250 ps  none
levels into u_handshake_sync and u_hold_sync    none                none
==============================================  ==================  ====

The bound is one period of the faster clock. It is set with
``-ignore_clock_latency``, because OpenSTA has neither the
``-datapath_only`` option nor ``set_bus_skew``. A Gray pointer whose bits
all arrive within that time is never sampled more than one step from a
value it held. out_entry loads a word no earlier than the second clk edge
after the first synchronizer stage takes the pointer that names it, so the
same bound keeps the word settled. Hold is not checked on these paths,
because the clocks have no phase relation. Each handshake level passes its
own two-flop ``mlb_sync`` and is held until the other side answers, so its
delay is free. The reset synchronizers take rst_n and sn_in_rst_n from ports
timed on their own clock, so no path crosses into them.

Results
=======

Area
----

The table gives the cells of each unit in the hierarchical default build
against the plan's budget, as measured by ``make synth-sn``. The cells of a
hierarchical build include buffers on constant and pass-through port bits
that the flat build removes.

==========================  ======  =====  =====
Unit                        Budget  Cells  Flops
==========================  ======  =====  =====
mlb_sn_regs                 1,000   813    177
mlb_mbist_bira              900     1,604  243
mlb_mbist_seq               600     675    202
mlb_mbist_collar, two       400     261    64
mlb_sn_scan and mlb_sn_occ  400     707    146
mlb_sn_link                 250     268    70
mlb_mbist_repair            400     397    136
Top level                   none    7      2
Total                       3,950   4,732  1,040
==========================  ======  =====  =====

The flat default build has 4,617 cells (760 um2, 471 of them buffers),
within the plan's limit of 5,000, and ``make synth-sn`` passes. The limit
applies to the default build alone. The other flat builds have 5,388 cells
at 32 channels, 4,814 at a 32-bit bus and 5,568 with the bridge, which
alone takes 975 cells in the hierarchical build. The register file, the
collars and the repair stages are within their budgets. The redundancy
analysis, the March engine, the scan host and the link are over theirs.

The units are built for area where the datasheet allows it. The March
engine loads its element, operation and address counters through clock
gates in place of a hold multiplexer on every bit. It registers the collar
select and the flip of a compare a stage early, and counts the fails of the
memory under test in one working register that clears at the start of each
pass. The redundancy analysis decodes the failing bits of a record in one
tree. Its highest failing bit is the lowest one XORed with the AND of two OR
reductions over the bit indices, which holds while at most two bits fail,
and a wider record takes a row. The scan host rotates a slice by the offset
alone, in one AND-OR stage per 2-bit digit of the offset, driven by
registered one-hot digit selects and by registered copies of the bit offset
in both polarities. Its slice registers clear with the SCAN header and then
take each bit from its own word only, so they need no hold multiplexer, and
the unload mask is decoded from thresholds on the offset copies. The link
keeps the WRITE data or the READ snapshot in one gated register per word.
The first word loads from the output word, and the other words share its
bus and READ terms. The collars load their read data register at every
edge without an enable, the March engine compares it, and the repair
stages share their load selects. The largest excess is the redundancy
analysis, whose eight-entry fail list with its parallel address and bit
compares and best-allocation compare take most of its area. Two datasheet
rules cost notable area. The tie-break on the lowest addresses needs the
best-allocation register and its compare, and a slice at any bit offset
needs a rotator.

Timing
------

No setup path fails at the slow corner in any build, with clk at 320 MHz
and sn_in_clk at 800 MHz. The table gives the worst setup slack after
synthesis in picoseconds, from the flat builds, as measured by
``make synth-sn``.

=======  ==============  ===============  ====================
Build    Any path        Register to      sn_in_clk, register
                         register         to register
=======  ==============  ===============  ====================
default  +1,182          +2,166           none
ch32     +1,182          +2,154           none
bus32    +1,182          +2,145           none
async    +490            +2,138           +726
=======  ==============  ===============  ====================

The worst path of the builds without the bridge is the collar's two-input
select from func_mem_we to mem_we, a pass-through that spends 60 % of the
period in the port budgets. In the async build it runs from sn_in_sop into
a FIFO memory entry, after an input delay of 375 ps. The worst
register-to-register paths of clk are inside mlb_mbist_bira, from a record
address or a list entry to the fail list or its no-repair flag. In the
hierarchical builds without the bridge the worst path across units runs
from sn_in_sop through mlb_sn_link and mlb_sn_scan to the register file,
with at least 1,303 ps to spare. Hold after synthesis with ideal clocks is
at least +36.7 ps in the builds without the bridge. In the flat async build
it is +10.9 ps, at the slow corner, from sn_in_rst_n to the bridge's
reset_sample flop, whose minimum input delay is 25 ps.

The bounded clock crossings are listed below with their worst endpoint,
setup at the slow corner, as measured by ``make synth-sn``. Every path
report shows a max_delay requirement of 1,250 ps in place of a capture
clock edge.

=============================  =========  =======  =======  =======  =======
Crossing                       Endpoints  Arrival  Slack    Arrival  Slack
                                          flat     flat     hier     hier
=============================  =========  =======  =======  =======  =======
write pointer to synchronizer  4          183.5    +1,047   141.2    +1,090
read pointer to synchronizer   4          272.3    +959     139.1    +1,092
FIFO memory to out_entry       18         332.5    +909     236.8    +994
=============================  =========  =======  =======  =======  =======

The report of ``make synth-sn`` fails if a clock period differs from the
block's data file, if a crossing in a build with the bridge has no bounded
path or another bound, or if any other path between the clocks is timed.

Layout
======

Flow
----

``make pnr`` lays out the node's default build whole (``rtl/mlb_sn.f``, no
parameter overrides) with the stock OpenROAD flow, from the same
``syn/sn_config.mk`` and ``syn/sn_constraints.sdc`` as ``make synth-sn``.
At 5,271 cells after routing the node is far below 40,000, so it is never
split or reduced. The make target runs ``scripts/pnr.sh`` and then
``scripts/netlist_sim.sh`` for each block in ``BLOCKS``, the LBIST first,
and ``make pnr BLOCKS=sn`` runs the node alone. ``scripts/pnr.sh sn``
cleans ``build/pnr_sn``, runs the flow's ``finish`` target on at most four
cores and then runs its sign-off script on the result through the flow's
``run`` target. ``scripts/pnr.sh sn --check-only`` repeats the checks on
an existing layout. ``make pnr BLOCKS=sn`` reported that the flow finished
in 33 min on four cores.

The floorplan and placement settings come from ``syn/flow.mk`` and are the
LBIST's, as listed below. Other layout settings are the flow's defaults
for ASAP7.

=====================  =========  ==============================================
Setting                Value      Effect
=====================  =========  ==============================================
CORE_UTILIZATION       45 %       core area from the synthesized cell area
CORE_ASPECT_RATIO      1          square core
CORE_MARGIN            2 um       core to die edge
PLACE_DENSITY          0.60       global placement target density
HOLD_SLACK_MARGIN      5 ps       hold repair margin over estimated parasitics
=====================  =========  ==============================================

Sign-off checks
---------------

The checks are those of the LBIST (Montbretia-LBIST implementation
datasheet, section 6.2). The sign-off script loads ``6_final.odb`` with the
parasitics that OpenRCX extracted into ``6_final.spef``, propagates all
clocks and checks setup, hold and the electrical limits at the slow (WC)
and fast (BC) corners. The clock periods are read back from the final
constraints, so a relaxed clock fails the run, and a report section that
is missing or does not parse also fails it. The results of
``make pnr BLOCKS=sn`` are given in the table.

==============================  ==========  =========  ======
Check                           Result      Limit      Status
==============================  ==========  =========  ======
signal nets routed              5,396       all        pass
router DRC violations           0           0          pass
worst setup slack, WC           1,144.5 ps  0 ps       pass
worst hold slack, WC            26.6 ps     0 ps       pass
worst setup slack, BC           1,202.1 ps  0 ps       pass
worst hold slack, BC            7.0 ps      0 ps       pass
max-slew violations, WC         0           0          pass
max-capacitance violations, WC  0           0          pass
max-fanout violations, WC       0           0          pass
max-slew violations, BC         0           0          pass
max-capacitance violations, BC  0           0          pass
max-fanout violations, BC       0           0          pass
clk period                      3,125 ps    3,125 ps   pass
sn_in_clk period                1,250 ps    1,250 ps   pass
unconstrained endpoints         none        none       pass
==============================  ==========  =========  ======

The node has no latch, so the worst setup slack over all endpoints is also
that of flops and ports. Further figures of the same run are listed
below.

=====================================  =========  =========
Figure                                 WC         BC
=====================================  =========  =========
total negative slack, setup and hold   0 ps       0 ps
worst slew, limit 320 ps               190.6 ps   94.8 ps
worst capacitance, pin limit 23.0 fF   9.5 fF     9.5 fF
largest fanout, limit 32               32         32
=====================================  =========  =========

``core_clk`` is the only endpoint without a delay, as after synthesis, and
the check ignores it. The default build has no sinks on ``sn_in_clk``, which
is defined so that ``sn_in_rst_n`` carries a delay.

The worst setup path at WC is the collar's pass-through from
``func_mem_wdata[35]`` to ``mem_wdata[35]``, through the input buffer, one
AO21 cell and the output buffer, arriving at 1,043.0 ps against 2,187.5 ps
required. The worst path between flops at WC runs from the register file's
``u_regs.state[3]`` to a column stage of memory 1's repair register
(``g_mem[1].g_col_stage.cols_q[6]``), with 1,781.7 ps to spare. The worst
hold path at BC runs from ``u_occ.gate_enable`` through five hold buffers
to the enable of the core clock gate, a clock-gating check.

Cells and area
--------------

The figures below were measured by ``make pnr BLOCKS=sn``. Cell counts and
areas exclude tap, filler and decap cells, and utilization is the cell area
over the core area.

=============================  ===============  ===============
Figure                         After placement  After routing
=============================  ===============  ===============
cells                          4,654            5,271
utilization                    45.6 %           50.0 %
cell area                      762.5 um2        836.4 um2
core                           41.0 x 40.8 um   41.0 x 40.8 um
wire length                                     23,471 um
=============================  ===============  ===============

Placement removes the 471 buffers of the synthesized netlist, inserts 191
input and 255 output buffers at the ports, and keeps 59 buffers from the
repair of slew and fanout during timing-driven placement. Clock-tree
synthesis and routing add 617 cells to the placed netlist. Of these, 363
are hold buffers (359 at clock-tree synthesis and 4 after global routing,
as the flow's own logs count them) and 243 are clock-tree buffers and
inverters.

Each hold buffer in the final layout of ``make pnr BLOCKS=sn`` was traced
back through other hold and input buffers to the port or cell that drives
it. The origins are listed below.

===============================================  ============
Origin                                           Hold buffers
===============================================  ============
mem_rdata                                        128
sn_in_data                                       90
core_scan_out                                    22
ten other input ports                            52
logic cells inside the node                      66
the u_occ.gate_enable flop                       5
Total                                            363
===============================================  ============

The other input ports are core_reset_ack and rst_n (8 each), sn_in_sop
(7), quiesce_ack and repair_si (6 each), node_id (5), repair_wait and
sn_in_valid (4 each), and repair_shift and repair_update (2 each).
mem_rdata is timed from the fakeram's clock-to-output at both corners,
while the memory's own clock latency is not modelled, so its hold buffers
make up for the clock insertion to the collars' flops.

Gate-level simulation
---------------------

``scripts/netlist_sim.sh sn`` runs the synthesized netlist
(``1_2_yosys.v``) under Icarus with the ASAP7 RVT cell models and
``empty.v``. The netlist has flat ports, so it is the simulation top itself
and keeps the default parameters. The tests are in
``dv/sn/netlist/test_sn_netlist.py``. Each runs in its own simulation, so
every net starts at X, and its expected values come from the node's
transaction model and its March and repair model. The results of
``make pnr BLOCKS=sn`` are listed below.

======================  ======  ====================================================
Test                    Result  Checks
======================  ======  ====================================================
test_reset_from_x       pass    some control outputs are X before reset, every one
                                is known at both clk phases for 200 cycles after
                                rst_n has been low for 8 cycles, and the release
                                ends with the core clock running
test_packets_and_march  pass    every output word of 22 control packets at
                                BUS_WIDTH 16 matches the model, including reads of
                                ID, CONFIG, a written SCAN_CTRL, a refused write, an
                                unmapped read, a READ for another node and a
                                broadcast WRITE, then a March C- run with repair on
                                both memories matches the model in every memory
                                request, the result registers, the pins and the
                                repair ports
======================  ======  ====================================================

The control outputs are those whose value matters whatever the other
outputs show: sn_out_valid, quiesce_req, core_reset_req, core_clk,
core_scan_en, scan_mode, mem_en, mem_we, mem_row_en, mem_row_addr,
mem_col_en, mem_col_idx, repair_so, mbist_active, mbist_pass and
mbist_fail. The repair ports count because a memory uses them at all
times. The other outputs are qualified by another port: sn_out_sop and
sn_out_data by sn_out_valid, core_scan_in by a core_clk pulse with
core_scan_en high, and mem_addr and mem_wdata by mem_en, while
func_mem_rdata is mem_rdata. In the reset test the data inputs
(sn_in_sop, sn_in_data, core_scan_out, func_mem_addr, func_mem_wdata,
mem_rdata and repair_si) stay X. sn_out_sop, mem_addr, mem_wdata and
func_mem_rdata then stay X too, because they pass those inputs on while
their qualifiers are low. sn_out_data is known, because every term of
the link's output word waits for a valid input word or a READ request.

In the March run memory 0 has three stuck-at cells, two of them in bit 5,
and memory 1 has none. The run reads REPAIRED and GOOD, with a spare row
and a spare column on memory 0, after 20,480 and 10,240 memory requests.

Open items
----------

Only the default build is laid out. The builds with 32 channels, a 32-bit
bus or the input bridge are synthesized and timed by ``make synth`` only.
The routed netlist (``6_final.v``) is not simulated, for the reason given
for the LBIST (Montbretia-LBIST implementation datasheet, section 6.5).
