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
``ICGx1_ASAP7_75t_R`` per gate.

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
removes them at floorplan before timing repair.

=====================  ==========  =======  ==========  ==========  =======
Build                  Flat cells  Buffers  Flat um2    Hier cells  Limit
=====================  ==========  =======  ==========  ==========  =======
EDT_EN = 0, 32 chains  3,353       420      589.5       3,697       5,000
EDT_EN = 0, 64 chains  3,774       394      651.6       4,487       5,000
defaults, 32 chains    3,396       400      597.1       3,743       none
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
mlb_wsp     271      51.2    271      51.2    271        51.2    95     0        2
mlb_prpg    541      64.5    836      96.7    417        53.2    32     0        1
mlb_cmp     274      43.7    471      69.7    302        43.6    64     0        2
mlb_occ     99       13.3    99       13.3    97         13.2    13     0        1
mlb_seq     1,313    290.8   1,310    291.1   1,320      290.7   602    0        1
mlb_regs    1,196    159.6   1,497    198.5   1,265      167.4   174    0        0
mlb_edt     absent           absent           54         8.5
top level   3        0.8     3        0.8     17         2.0     2      0        0
controller  3,697    623.8   4,487    721.3   3,743      629.9
mlb_wbr     461      71.1    461      71.1    461        71.1    65     64       2
==========  =======  ======  =======  ======  =========  ======  =====  =======  ===

Flops map to ``DFFHQx4_ASAP7_75t_R``, the one ASAP7 flop with a true
output, so a stored bit costs one cell and 0.36 um2. An enable is built
from a mux or from one of the clock gates. The signature ring in mlb_seq
accounts for 512 of its 602 flops. Per-unit counts can move by about 120
cells between builds as ABC restructures the logic (mlb_prpg is an
example), so the flat totals above are the reference.

Boundary cell
-------------

One boundary cell was measured in the hierarchical build ``hier_noedt32``,
where every ``mlb_wbr_cell`` is kept as a module. The shared controls are
the two clock gates, the update-strobe flop and the parallel-port heads and
tails, paid once per chain. The last row spreads the flat ``mlb_wbr`` of
``flat_noedt32`` over its 64 cells.

====================================  =====  =======
Item                                  Cells  um2
====================================  =====  =======
input cell (g_cell 0 to 31)           6      1.01
output cell (g_cell 32 to 63)         6      0.99
shared controls, once per chain       77     7.22
flat mlb_wbr divided by 64            8.11   1.18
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
flat_noedt32  803.7    2,454.3    3,823.6  9,898.1     13,994.4        0.0    36.7
flat_noedt64  788.8    2,492.7    3,823.6  9,898.1     13,992.3        0.0    36.7
flat_default  804.8    2,491.3    3,823.6  9,898.1     13,992.3        0.0    36.7
============  =======  =========  =======  ==========  ==============  =====  ====

All slacks are in ps. No path violates setup or hold in any build.

Worst paths
-----------

The worst paths of ``flat_noedt32`` are listed below. The other builds show
paths of the same kind within 40 ps.

=====  ==========================  ==========================  =====  ========  =======
Clock  Startpoint                  Endpoint                    Cells  Arrival   Slack
=====  ==========================  ==========================  =====  ========  =======
clk    PSEL (input)                PRDATA[10] (output)         10     1,383.8   803.7
clk    u_occ.count[0]              u_seq.pattern_left[13]      13     663.0     2,454.3
WRCK   u_wbr g_cell[17] update_q   core_func_in[17] (output)   5      10,176.4  3,823.6
WRCK   u_wbr g_cell[15] so         u_wbr g_cell[15] update_q   1      101.9     9,898.1
=====  ==========================  ==========================  =====  ========  =======

The clk path that limits the block is the APB read. PRDATA is a
combinational function of PSEL, PENABLE and PADDR through the register
decode and the AND-OR read mux of mlb_regs, and it takes about 450 ps
inside the block. With the 30% input and output budgets it leaves 800 ps.
The longest path between flops is the pattern counter decrement in
mlb_seq, at about one fifth of the period. On WRCK the update latches open
in the low phase, so paths from them start at the falling edge.

Not covered
===========

Placement, clock tree synthesis and routing are not run by ``make synth``.
Hold with propagated clocks, slew and capacitance limits, and timing with
extracted parasitics belong to ``make pnr``.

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
if a report is missing.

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
extracted into ``6_final.spef``, propagates all clocks and checks setup and
hold at both corners (WC: SS, 0.63 V, 100 C and BC: FF, 0.77 V, 25 C). A
signal net counts as routed when it has at least two pins and a routed
wire. The router DRC count is the number of entries in
``5_route_drc.rpt`` after the last detailed-routing iteration. The results
of ``make pnr`` are given in the table.

===========================  =========  =========  ======
Check                        Result     Limit      Status
===========================  =========  =========  ======
signal nets routed           all        all        pass
router DRC violations        0          0          pass
worst setup slack, WC        496.8 ps   0 ps       pass
worst hold slack, WC         24.4 ps    0 ps       pass
worst setup slack, BC        914.7 ps   0 ps       pass
worst hold slack, BC         5.9 ps     0 ps       pass
clk period                   3,125 ps   3,125 ps   pass
WRCK period                  20,000 ps  20,000 ps  pass
unconstrained endpoints      none       none       pass
===========================  =========  =========  ======

Total negative slack is zero for setup and hold at both corners. As after
synthesis, ``core_clk`` is the only endpoint without a delay, because it
carries the generated clock, and the check ignores it. The clock periods
are read back from the final constraints, so a relaxed clock fails the
run.

The worst setup path is the APB read from PSEL to PRDATA through the
register decode of mlb_regs, as after synthesis. The tightest hold path at
BC runs on WRCK from the wrapper select flop in mlb_wsp to the shift stage
of a boundary cell, whose clock arrives about 87 ps later behind the WBR
clock gate. The resizer repairs hold against global-route parasitics, so
``syn/config.mk`` gives it a hold margin of 5 ps (``HOLD_SLACK_MARGIN``).
Without that margin the extracted result was 0.3 ps short at BC.

Cells and area
--------------

The figures below were measured by ``make pnr``. Cell counts and areas
exclude tap, filler and decap cells, and utilization is the cell area over
the core area.

=============================  ===============  ===============
Figure                         After placement  After routing
=============================  ===============  ===============
cells                          3,780            4,682
utilization                    44.8 %           50.6 %
cell area                                       749.1 um2
core                                            38.6 x 38.3 um
wire length                                     16,401 um
=============================  ===============  ===============

The placed count is the synthesized netlist plus the flow's input and
output buffers. Routing adds 902 cells, most of them hold buffers and
clock-tree cells. Hold buffers
are needed mainly on input paths, whose minimum input delay (62.5 ps on
clk) is below the clock insertion delay at BC (120 ps to 150 ps), and on
paths into gated clock branches, which are later than the ungated ones.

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

The WBR update strobe is gated from inverted WRCK (``u_wbr.u_update_gate``).
TritonCTS does not trace the clock through the inverter, so the gate output
drives all 64 update latches without buffers. Its slew is about 650 ps at WC
against a limit of 320 ps, which the flow reports as 65 max-slew
violations. ``make pnr`` does not check slew. Timing still closes with 3.2 ns of margin on
WRCK, but the slew is outside the library tables. The routed netlist
(``6_final.v``) passes the reset test and the run verdict in zero-delay
simulation, but the scan monitor sees every core clock pulse one cycle
early. The likely cause is that the clock buffers add events without delay,
so the core clock gate samples its enable after the enable flop has
switched. Static timing shows this path met (8.5 ps at BC), so the routed
netlist needs an SDF-annotated simulation and is not part of ``make pnr``.
