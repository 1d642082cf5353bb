==============================================
Montbretia-LBIST fault coverage and aliasing
==============================================

.. sectnum::

Design
======

The fault coverage of the controller is measured on the testbench core
(``mlb_tb_core``), a pipelined multiply-accumulate unit whose operand,
product, accumulator and pad registers are all scan cells. Yosys maps the
core's capture logic to a small gate library, and kyupy simulates stuck-at
and launch-on-capture transition faults on that netlist under the pattern
stream of the reference model. The faulty responses of a sample of detected
faults are then unloaded through the model's masks, compactor and MISR to
check for aliasing. One script, ``scripts/faultcov.py``, runs every step and
is called by ``make faultcov``. It is not part of the per-landing CI.

Setup
=====

The core and the run are set up as listed below.

==================  ====================  =========================================
Setting             Value                 Note
==================  ====================  =========================================
WIDTH               16                    16 x 16 multiplier, 32-bit accumulator
NUM_CHAINS          32                    default of the controller
CHAIN_LENGTH        4                     128 cells, 98 used and 30 pad cells
NUM_FUNC_IN         32                    operands a and b
NUM_FUNC_OUT        32                    not observed during a run
SEED                0xC0FFEE04
WEIGHT              0                     no bias
MASK                0x00000003            chains 0 and 1, which hold x0 and x1
Window              1 x 1,024 patterns    no reload
==================  ====================  =========================================

The X cells are flops 96 and 97, so they fall into chains 0 and 1 for any
chain count that is a multiple of 8, and both chains are masked. With 32
chains the mask hides bits 0 and 1 of a, p and acc. With 8 chains it would
hide a quarter of the cells, including eight bits each of p and acc, which
is why 32 chains of 4 cells were chosen.

Netlist
=======

Yosys reads ``dv/tb/mlb_tb_core.sv`` with read_slang at the sizes above.
scan_en, rst, scan_in and the fault-injection ports are tied low, and
scan_out and func_out are removed, so the netlist holds the capture path
alone. abc maps the logic to ``dv/faultcov/mlb_faultcov_cells.lib``, whose
cells carry the names and pins of kyupy's own primitives, so kyupy reads the
netlist with its built-in library. The optimizer runs with ``-keepdc``
because the pad cells capture their own output and would otherwise be
removed. The scan multiplexers are therefore not part of the measured
netlist.

The mapped netlist contains the cells listed below.

==========================  =======
Cells                       Count
==========================  =======
XOR2, XNOR2                 533
NAND2, NAND3                444
NOR2, NOR3                  282
AOI21, AOI22, OAI21, OAI22  249
INV1                        168
BUF1                        64
AND2, OR2                   51
DFF                         128
==========================  =======

Pattern application
===================

The pattern stream is that of ``simulate_run`` in the reference model. Load
k gives the scan cells of pattern k (word j of the load ends in cell L-1-j
of every chain), and ``input_bits`` gives the run bits that the input cells
drive on func_in, held through launch and capture. x_source is driven low,
which has no effect because its cells are masked.

Every pattern is simulated as two frames. The launch frame starts from the
scanned-in state, and the capture frame starts from the launch response with
the same func_in. The cells of the unmasked chains are observed after the
capture frame, because the MISR samples every chain cell before each shift
pulse of the next load. The functional outputs are not observed, because the
output cells drive SAFE_OUT during a run.

Before any fault is simulated, the fault-free responses are unloaded through
the model's compactor and MISR, and the signature must equal the model's
window signature (0xB88B3ABB). The script stops otherwise. This ties the
netlist and the frame order to the model. The first 128 patterns of the
stream are the same loads that test_patterns_128 in the top-level suite
cross-checks against the RTL (seed 0xC0FFEE04, four windows of 32 patterns,
no reload). Later patterns are taken from the model alone.

Fault models
============

A fault site is every line that kyupy evaluates: gate and flop outputs,
input ports, and the fanout branches of nets with more than one reader.
Nets with one reader count once, and clock lines are not sites. The fault
list is not collapsed, which gives 5,003 sites and two faults of each model
per site.

A stuck-at fault is present in both frames and is detected when an observed
cell differs after the capture frame. A slow-to-rise fault keeps the launch
value of its line through the capture frame. It is injected as stuck-at-0 in
the capture frame on the patterns whose launch value is 0, and slow-to-fall
is the converse. It is detected when an observed cell differs after the
capture frame.

kyupy 0.0.6 has no fault simulator of its own. The script uses parallel-pattern
single-fault propagation on kyupy's two-valued bit-parallel simulator
(``LogicSim2V``), with all 1,024 patterns in one word and the fault injected
through the simulator's fault line and pattern mask.

Results
=======

The figures below were measured by ``make faultcov``.

==========================  ===============  ========
Figure                      Result           Target
==========================  ===============  ========
Stuck-at coverage           99.83 %          90 %
Stuck-at faults detected    9,989 of 10,006
Transition coverage         96.94 %          70 %
Transition faults detected  9,700 of 10,006
Aliased sampled faults      0 of 2,000       0
Run time                    5 min 7 s
==========================  ===============  ========

No weighted setting was run, because weight 0 meets both targets with a
wide margin.

Missed faults
=============

The script prints every missed fault with its model, reason, the registers
it reaches and its pin in the netlist. The misses of that run are summarized
below.

==========  ========================  ===============  =====
Model       Reason                    Cells reached    Count
==========  ========================  ===============  =====
stuck-at    no observed cell          x0, x1           12
stuck-at    not propagated            p                5
transition  never launched            a, b             120
transition  never launched            pad              120
transition  no observed cell          a, p, acc        42
transition  no observed cell          x0, x1           12
transition  not propagated            p                12
==========  ========================  ===============  =====

Most transition misses cannot be tested by launch on capture in this core.
The lines from func_in to the a and b cells carry the run bits, which hold
through launch and capture, and a pad cell captures its own value, so these
lines never switch. Faults that reach only cells of chains 0 and 1 are
masked together with the X cells. A transition fault on bit 0 or 1 of the
adder or multiplier output cannot reach another bit within the capture
frame, whereas the stuck-at version can, through the launch frame.

The 17 faults that were excited but not propagated all lie in the multiplier.
``scripts/faultcov.py --recheck 65535`` simulates the misses again with a
stream of 65,535 patterns. It detects 7 of the transition faults between
patterns 1,282 and 4,084, so they are random-pattern resistant. The
remaining 5 stuck-at and 5 transition faults also escape 65,535 patterns and
are probably redundant logic in the mapped multiplier array.

Aliasing
========

2,000 faults are sampled with a fixed seed (0x5A11A5) from the detected
stuck-at and transition faults together. For each fault the capture-frame
response of all 1,024 patterns is unloaded in scan order through the
model's ``compact`` with the mask above and ``misr_step``, in one window of
1,024 patterns. The faulty signature is compared with the fault-free one.
None of the 2,000 signatures equals the fault-free signature.

Running
=======

The target runs the command below from the repository root.

::

   python3 scripts/faultcov.py

The script creates ``build/faultcov/venv`` from a Python 3.12 interpreter
when it is missing and installs the packages pinned in
``dv/faultcov/requirements.txt`` (kyupy 0.0.6 with numpy, lark and numba).
Without numba kyupy falls back to pure Python, which is about 20 times
slower. A failed install, a netlist signature that differs from the model's,
a missed target or an aliased fault makes the script exit non-zero. Outputs
go to ``build/faultcov``.

The options are listed below.

=====================  =====================================================
Option                 Effect
=====================  =====================================================
``--weight VALUE``     WEIGHT register value for the stream (default 0)
``--recheck N``        simulates the missed faults again with N patterns
=====================  =====================================================
