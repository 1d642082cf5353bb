=========================================
Montbretia-LBIST implementation datasheet
=========================================

.. sectnum::

Design
======

The controller is synthesized and timed on the ASAP7 PDK with the stock
OpenROAD flow scripts. ``make synth`` runs ``scripts/synth.sh``, which calls
the flow's own ``synth`` target once per build with ``syn/config.mk`` and
``syn/constraints.sdc``. The RTL is read by the slang frontend. The
behavioural clock gate ``rtl/mlb_clock_gate.sv`` is replaced in every file
list by ``syn/mlb_clock_gate_asap7.sv``, which places one
``ICGx1_ASAP7_75t_R`` per gate, with its test enable driven by the enable
so that no gate needs a tie cell.

Cells are mapped to the RVT libraries of the slow corner (WC: SS, 0.63 V,
100 C). Setup is checked at WC and hold at the fast corner (BC: FF, 0.77 V,
25 C). The post-synthesis timing run loads ``1_synth.odb`` through the
flow's ``run`` target, so the libraries and corners are those of the later
layout steps. Clocks are ideal, because no clock tree exists yet.

Six builds are made. Flat builds flatten everything except ``mlb_wbr``, so
the controller total is the netlist that layout receives. Hierarchical
builds keep every module with at least one gate and let constants cross the
boundaries, so each unit can be counted on its own. The table lists the
builds by their work directory under ``build/synth``.

=============  ===================  ============================  ============
Build          File list            Parameters                    Synthesis
=============  ===================  ============================  ============
flat_noedt32   ``rtl/mlb_noedt.f``  EDT_EN = 0                    flat
hier_noedt32   ``rtl/mlb_noedt.f``  EDT_EN = 0                    hierarchical
flat_noedt64   ``rtl/mlb_noedt.f``  EDT_EN = 0, NUM_CHAINS = 64   flat
hier_noedt64   ``rtl/mlb_noedt.f``  EDT_EN = 0, NUM_CHAINS = 64   hierarchical
flat_default   ``rtl/mlb.f``        defaults (EDT_EN = 1)         flat
hier_default   ``rtl/mlb.f``        defaults (EDT_EN = 1)         hierarchical
=============  ===================  ============================  ============

Other parameters keep their defaults (MAX_CHAIN_LENGTH 1,024, 32 input and
32 output boundary cells, parallel port and window signatures present). The
flow's reports, netlists and logs stay in ``build/synth``, and the tables
printed by ``scripts/synth_report.py`` are kept in
``build/synth/synth_report.txt``.

Constraints
===========

Clocks
------

Three clocks are defined, as listed below. ``core_clk`` has no internal
endpoints. It is defined on the output port so that the core's own
constraints can refer to it.

==========  ==========  =======================================================
Clock       Period      Definition
==========  ==========  =======================================================
clk         3,125 ps    ``create_clock`` on port ``clk`` (320 MHz)
WRCK        20,000 ps   ``create_clock`` on port ``WRCK`` (50 MHz)
core_clk    3,125 ps    ``create_generated_clock`` on port ``core_clk``, source
                        ``clk``, divide by 1
==========  ==========  =======================================================

The only timing exception is ``set_clock_groups -asynchronous`` between
{clk, core_clk} and {WRCK}. Every crossing between the two domains passes
an ``mlb_sync`` or the four-phase register-access handshake. No multicycle
path and no false path is set.

Port delays
-----------

Every data port has separate minimum and maximum delays. The budgets are
fractions of the period of the reference clock. All inputs are driven by a
``BUFx2_ASAP7_75t_R`` and all outputs carry 2 fF.

=========  ==========  ==========  ==========  ==========
Clock      Input max   Input min   Output max  Output min
=========  ==========  ==========  ==========  ==========
clk        937.5 ps    62.5 ps     937.5 ps    31.25 ps
WRCK       6,000 ps    400 ps      6,000 ps    200 ps
=========  ==========  ==========  ==========  ==========

The ports are assigned to the clocks as follows. A port on both clocks
carries both sets of delays (``-add_delay``).

===========  ==================================================================
Clock        Ports
===========  ==================================================================
clk          rst_n, PSEL, PENABLE, PWRITE, PADDR, PWDATA, PSTRB, PPROT,
             PREADY, PRDATA, PSLVERR, irq, quiesce_req, quiesce_ack,
             core_reset_req, core_reset_ack, core_scan_en, core_scan_in,
             core_scan_out, lbist_pass, lbist_fail
WRCK         WRSTN, SelectWIR, ShiftWR, CaptureWR, UpdateWR, WSI, WSO
both         WPI, WPO (boundary register on WRCK, tester channels on clk),
             soc_func_in, core_func_in, core_func_out, soc_func_out
             (functional path on clk, capture and update on WRCK)
===========  ==================================================================

Electrical limits
-----------------

The slew and capacitance limits are those of the ASAP7 libraries, a
maximum transition of 320 ps on every pin and a maximum capacitance on
each output pin that depends on the cell. The libraries give no fanout
limit, so ``set_max_fanout 32`` sets one for the whole design. The flow
buffers signal nets and clock trees to all three limits, and
``make pnr`` checks them after routing (section 6.2).

Unconstrained endpoints
-----------------------

``check_setup`` reports one port without an output delay, ``core_clk``,
because it carries the generated clock. The report script fails on any
other unconstrained endpoint.

Area
====

Controller total
----------------

The totals below exclude ``mlb_wbr`` and were measured by ``make synth``.
The flat figure is the target figure. The hierarchical figure is the sum of
the units in the next table and is higher, because logic is not shared
across unit boundaries and every unit gets its own tie cells and fanout
buffers. Buffers are those that ABC inserts for fanout, and the flow
removes them at the start of global placement.

=====================  ==========  =======  ==========  ==========  =======
Build                  Flat cells  Buffers  Flat um2    Hier cells  Limit
=====================  ==========  =======  ==========  ==========  =======
EDT_EN = 0, 32 chains  3,249       305      580.7       3,717       5,000
EDT_EN = 0, 64 chains  3,820       486      659.0       4,410       5,000
defaults, 32 chains    3,410       401      600.3       3,735       none
=====================  ==========  =======  ==========  ==========  =======

Both EDT_EN = 0 builds meet the limit of 5,000 cells in both counts.

Cells per unit
--------------

The units below were counted in the hierarchical builds of ``make synth``.
Each unit includes its own submodules (``mlb_sync``, ``mlb_clock_gate``,
``mlb_sig_ring`` in ``mlb_seq``, ``mlb_regs_racc`` in ``mlb_regs``). The top
level holds the reset synchronizer, the WPO select and tie cells. The
sequential columns are for 32 chains without mlb_edt.

==========  =======  ======  =======  ======  =========  ======  =====  =======  ===
Unit        32 ch    um2     64 ch    um2     defaults   um2     Flops  Latches  ICG
==========  =======  ======  =======  ======  =========  ======  =====  =======  ===
mlb_wsp     269      51.1    269      51.1    269        51.1    95     0        2
mlb_prpg    540      64.6    835      96.6    398        51.0    32     0        1
mlb_cmp     272      43.6    469      69.7    300        43.6    64     0        2
mlb_occ     101      13.3    101      13.3    101        13.3    13     0        1
mlb_seq     1,320    291.4   1,325    291.3   1,321      291.9   601    0        1
mlb_regs    1,212    166.5   1,408    189.2   1,265      170.0   174    0        0
mlb_edt     absent           absent           64         10.5
top level   3        0.8     3        0.8     17         2.0     2      0        0
controller  3,717    631.2   4,410    712.0   3,735      633.4
mlb_wbr     456      70.5    456      70.5    456        70.5    64     64       2
==========  =======  ======  =======  ======  =========  ======  =====  =======  ===

Flops map to ``DFFHQx4_ASAP7_75t_R``, the one ASAP7 flop with a true
output, so a stored bit costs one cell and 0.36 um2. An enable is built
from a mux or from one of the clock gates. The signature ring in mlb_seq
accounts for 512 of its 601 flops. Per-unit counts can move by about 140
cells between builds as ABC restructures the logic (mlb_prpg is an
example), so the flat totals above are the reference.

Boundary cell
-------------

One boundary cell was measured in the hierarchical build ``hier_noedt32``,
where every ``mlb_wbr_cell`` is kept as a module. The shared controls are
the two clock gates and the parallel-port heads and tails, paid once per
chain. The last row spreads the flat ``mlb_wbr`` of ``flat_noedt32`` over
its 64 cells.

====================================  =====  =======
Item                                  Cells  um2
====================================  =====  =======
input cell (g_cell 0 to 31)           6      1.01
output cell (g_cell 32 to 63)         6      0.99
shared controls, once per chain       74     6.72
flat mlb_wbr divided by 64            8.06   1.17
====================================  =====  =======

A cell contains one ``DFFHQx4_ASAP7_75t_R`` shift stage, one
``DHLx1_ASAP7_75t_R`` update latch, two AND-OR gates for the capture and
output selects, a buffer and a tie cell. An input cell uses an
``AO221x2_ASAP7_75t_R`` in place of one ``AO22x2_ASAP7_75t_R``, because it
also selects its PRPG bit during a run.

Timing
======

Worst slack
-----------

The worst setup slack per clock at the WC corner after synthesis was
measured by ``make synth`` on the flat builds. The register-to-register
column covers paths between flops and latches only. The recovery column is
the WRSTN clear of the wrapper mode and the register-access request. Hold is
given at BC with ideal clocks and is not a sign-off figure.

============  =======  =========  =======  ==========  ==============  =====  ====
Build         clk      clk reg    WRCK     WRCK reg    WRSTN recovery  TNS    Hold
============  =======  =========  =======  ==========  ==============  =====  ====
flat_noedt32  803.0    2,476.1    0.0      0.0         13,993.6        0.0    36.7
flat_noedt64  780.0    2,492.1    0.0      0.0         13,993.6        0.0    36.7
flat_default  746.6    2,401.3    0.0      0.0         13,993.6        0.0    36.7
============  =======  =========  =======  ==========  ==============  =====  ====

All slacks are in ps. No path violates setup or hold in any build. The
WRCK figures are time borrowing, not a lack of margin. The worst WRCK path
runs from a shift stage to the update latch of the same cell, and that
latch opens at the WRCK edge that launches the shift stage. The path
therefore borrows about 100 ps of the 10 ns high phase and is reported with
slack zero. An update never meets a shift or capture at one edge, so the
borrow has no functional effect. After layout the slack of flops and ports
is given apart from the latches (section 6.2).

Worst paths
-----------

The worst paths of ``flat_noedt32`` are listed below. The other builds show
paths of the same kind within 80 ps.

=====  ==========================  ==========================  =====  ========  =======
Clock  Startpoint                  Endpoint                    Cells  Arrival   Slack
=====  ==========================  ==========================  =====  ========  =======
clk    PENABLE (input)             PRDATA[0] (output)          10     1,384.5   803.0
clk    u_occ count[0]              u_seq.pattern_left[14]      12     641.4     2,476.1
WRCK   u_wbr g_cell[15] so         u_wbr g_cell[15] update_q   1      101.9     0.0
=====  ==========================  ==========================  =====  ========  =======

The clk path that limits the block is the APB read. PRDATA is a
combinational function of PSEL, PENABLE and PADDR through the register
decode and the AND-OR read mux of mlb_regs, and it takes about 450 ps
inside the block. With the 30% input and output budgets it leaves 800 ps.
The longest path between flops ends at the pattern counter in mlb_seq, at
about one fifth of the period. On WRCK the update latches open in the high
phase after the update edge, and their outputs reach core_func_in and
soc_func_out well within the WRCK period.

Not covered
===========

Placement, clock tree synthesis and routing are not run by ``make synth``.
Hold with propagated clocks, the slew, capacitance and fanout limits, and
timing with extracted parasitics belong to ``make pnr``.

Layout
======

Flow
----

``make pnr`` lays out the whole default build (``rtl/mlb.f``, EDT_EN = 1,
all options present) with the stock OpenROAD flow, from the same
``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``. The block
has about 3,800 placed cells, far below 40,000, so it is never split or
reduced. ``scripts/pnr.sh`` cleans ``build/pnr``, runs the flow's ``finish`` target on
at most four cores and then runs its own sign-off script on the result
through the flow's ``run`` target. ``scripts/netlist_sim.sh`` then simulates
the synthesized netlist. The make target fails if any check below fails or
if a report is missing. The flow of ``make pnr`` finished in 14 min on four
cores, 10 min of it in detailed routing.

The floorplan and placement settings are listed below. Other layout
settings are the flow's defaults for ASAP7.

=====================  =========  ==============================================
Setting                Value      Effect
=====================  =========  ==============================================
CORE_UTILIZATION       45 %       core area from the synthesized cell area
CORE_ASPECT_RATIO      1          square core
CORE_MARGIN            2 um       core to die edge
PLACE_DENSITY          0.60       global placement target density
=====================  =========  ==============================================

Sign-off checks
---------------

The sign-off script loads ``6_final.odb`` with the parasitics that OpenRCX
extracted into ``6_final.spef``, propagates all clocks and checks setup,
hold and the electrical limits at both corners (WC: SS, 0.63 V, 100 C and
BC: FF, 0.77 V, 25 C). A signal net counts as routed when it has at least
two pins and a routed wire. The router DRC count is the number of entries
in ``5_route_drc.rpt`` after the last detailed-routing iteration. The
results of ``make pnr`` are given in the table.

==============================  =========  =========  ======
Check                           Result     Limit      Status
==============================  =========  =========  ======
signal nets routed              all        all        pass
router DRC violations           0          0          pass
worst setup slack, WC           0.0 ps     0 ps       pass
worst hold slack, WC            20.7 ps    0 ps       pass
worst setup slack, BC           0.0 ps     0 ps       pass
worst hold slack, BC            10.8 ps    0 ps       pass
max-slew violations, WC         0          0          pass
max-capacitance violations, WC  0          0          pass
max-fanout violations, WC       0          0          pass
max-slew violations, BC         0          0          pass
max-capacitance violations, BC  0          0          pass
max-fanout violations, BC       0          0          pass
clk period                      3,125 ps   3,125 ps   pass
WRCK period                     20,000 ps  20,000 ps  pass
unconstrained endpoints         none       none       pass
==============================  =========  =========  ======

The setup figures of zero are the time borrowing of the boundary update
latches (section 4.1). The script therefore also reports the setup slack
at flops and output ports alone and the largest borrow, as listed below.
They need no check of their own, because the overall slack above covers
every endpoint, and a borrow past the latch's closing edge also makes it
negative.

=========================================  =========  =========
Figure                                     WC         BC
=========================================  =========  =========
worst setup slack, flops and output ports  444.0 ps   885.5 ps
largest latch time borrow                  120.6 ps   55.3 ps
borrow allowed by the WRCK high phase      10,014 ps  10,000 ps
worst slew, limit 320 ps                   201.6 ps   109.9 ps
worst capacitance, pin limit 23.0 fF       11.6 fF    11.6 fF
largest fanout, limit 32                   32         32
=========================================  =========  =========

Total negative slack is zero for setup and hold at both corners. As after
synthesis, ``core_clk`` is the only endpoint without a delay, because it
carries the generated clock, and the check ignores it. The clock periods
are read back from the final constraints, so a relaxed clock fails the
run. Each electrical check reads the worst pin of its report at each
corner and then the list of violators. A section that is missing, such as
the fanout section when no fanout limit is set, or a row that does not
parse fails the run.

The worst setup path at flops and ports is the APB read from PENABLE to
PRDATA[17] through the register decode of mlb_regs, as after synthesis. The
tightest hold path at BC runs from the core clock gate's enable flop in
mlb_occ to the enable pin of the gate, whose clock arrives about 70 ps
later at the end of the clk tree.
The resizer repairs hold against global-route parasitics, so
``syn/flow.mk``, which ``syn/config.mk`` includes, gives it a hold margin
of 5 ps (``HOLD_SLACK_MARGIN``).

Cells and area
--------------

The figures below were measured by ``make pnr``. Cell counts and areas
exclude tap, filler and decap cells, and utilization is the cell area over
the core area.

=============================  ===============  ===============
Figure                         After placement  After routing
=============================  ===============  ===============
cells                          3,800            4,364
utilization                    44.9 %           49.0 %
cell area                                       726.9 um2
core                                            38.7 x 38.3 um
wire length                                     15,960 um
=============================  ===============  ===============

The placed design contains 3,452 cells of the synthesized netlist, 160
input and 146 output buffers inserted at placement and 42 buffers of the
fanout and slew repair. Clock-tree synthesis and routing add the 564 cells
listed below, as counted on ``6_final.odb`` of ``make pnr``. The hold buffer
counts are those of the resizer's own logs.

=========================================  =====
Cells added after placement                Count
=========================================  =====
clock-tree buffers                         97
latency balancing delay buffers            15
clock-tree dummy loads                     61
hold buffers after clock-tree synthesis    377
hold buffers after global routing          14
total                                      564
=========================================  =====

In the layout of ``make pnr`` each hold buffer was traced back through the
other hold buffers and the input buffers to the port or cell that drives
its path. The origins are listed below. Most of the buffers (225) sit on
input paths, whose minimum input delay (62.5 ps on clk) is below the clock
insertion delay at BC (about 120 ps). The rest start at internal logic, and
123 of those 166 are on paths that end only at flops behind a clock gate
(96 of them at the MISR), because the gated branches are later than the
ungated ones. The core_scan_out paths also end at the MISR.

=====================  ============
Origin                 Hold buffers
=====================  ============
core_scan_out          98
PWDATA                 72
WPI                    16
rst_n                  9
core_reset_ack         9
PADDR                  7
quiesce_ack            6
PENABLE                3
PSEL                   3
PWRITE                 2
internal logic         166
total                  391
=====================  ============

Gate-level simulation
---------------------

``scripts/netlist_sim.sh`` runs the synthesized netlist
(``1_2_yosys.v``) under Icarus with the ASAP7 RVT cell models and
``empty.v``. Yosys elaborates the harness ``dv/tb/mlb_tb_top.sv`` with
``mlb_top`` as a black box taken from the netlist, so the netlist replaces
the RTL and keeps the default parameters. Its safe values are therefore
zero, and the test expects zero on ``soc_func_out`` during a run. Each test
runs in its own simulation, so every net starts at X. The results of
``make pnr`` are listed below.

=====================  ======  ==================================================
Test                   Result  Checks
=====================  ======  ==================================================
test_reset_from_x      pass    some control outputs are X before reset, and all
                               of them are known for 400 clk cycles after rst_n
                               and WRSTN have been low for 32 clk cycles
test_run_good          pass    a good-core run over 1500 register access (4
                               windows of 8 patterns) matches the model in
                               verdict, pins, FAIL_INFO, ring and scan trace
=====================  ======  ==================================================

The control outputs are core_clk, core_scan_en, quiesce_req,
core_reset_req, lbist_pass, lbist_fail, irq, PREADY, PSLVERR, WSO and WPO.
The data buses (PADDR, PWDATA, PSTRB, PPROT, WPI, WSI and soc_func_in) stay
X throughout the reset test. In the run test the RACC data field may read
X in the status of a completed write, because the netlist shows the
signature ring there and the ring has no reset. Every other WSO bit must be
known.

Open items
----------

The routed netlist (``6_final.v``) is not simulated by ``make pnr``. Its
clock trees hold buffers that a zero-delay simulation passes without
delay, so a gated clock can change in the same step as the flops that
drive its enable, where static timing relies on the insertion delay. The
routed netlist needs an SDF-annotated simulation, which the flow does not
provide.
