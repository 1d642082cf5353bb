==============================================
Scan network node verification plan
==============================================

.. sectnum::

Testbench
=========

The node is verified against one transaction-level reference model,
written from the node's datasheet by verifiers who did not read the RTL.
``dv/sn/model/sn_model.py`` holds the packet encoder and decoder for bus
widths 8, 16 and 32, the registers with their reset values, fields and
refusal rules, the scan host's slices, unload and compare, the spacing rule
and a chain of nodes, and a model of the input bridge that gives, per word
and per packet, what may pass around resets and overflows.
``dv/sn/model/sn_mbist_model.py`` holds the March operation order for any
program, the four backgrounds, a memory fault model (stuck-at, transition,
coupling and address-decoder faults) and the repair reference, an
exhaustive search over every allocation of the spares with the datasheet's
tie-break. Both models have their own pytest checks, run by
``make test-model``, including hand-worked repair cases and a search over
every map at a 3-bit address and 5-bit data geometry.

The harness ``dv/sn/tb/mlb_sn_tb_top.sv`` chains three nodes with the
node_id straps 5, 17 and 42. The tester drives the head and reads the
tail. In the asynchronous configuration the middle node is built with
IN_ASYNC = 1 on its own input clock, whose period a test can change. Node 0
drives the LBIST's testbench core ``dv/tb/mlb_tb_core.sv`` through its
scan channels, and its expected unload comes from the LBIST's core model.
The other nodes drive simple scan chains. Every memory is the behavioural
model ``dv/sn/tb/mlb_sn_tb_mem.sv`` with its own spare rows and columns,
repair inputs, read latency, random initial contents and a fault table set
from cocotb. The quiesce and core-reset responders have programmable
delays, and the repair chain, the straps and the functional memory ports
are driven from cocotb.

The environment ``dv/sn/tests/sn_env.py`` sends packets with random pacing
and idle words, keeps the model in step and checks every word that leaves
the tail. Expected values come from the model, never from the design.
Every Verilator build starts from a random initial state
(``--x-assign unique``, ``--x-initial unique`` and
``+verilator+rand+reset+2``), with the random seed a CRC-32 of the
configuration and test names, and every bound checker of ``rtl/sva`` is
compiled in with ``--assert``. A checker arms after two reset cycles in a
row, because its helper flops and the synchronized reset start from random
values.

Configurations
==============

The runner ``dv/sn/tests/run_sn_tests.py`` builds each configuration once
and runs the tests that name it. The configurations are listed below.
Every configuration not named keeps BUS_WIDTH 16, 8 channels, two
memories of 32 words of 32 bits, read latency 1 and two spares of each
kind.

=========  ==============================================================
Name       Differences from the base set
=========  ==============================================================
default    32 channels, chains of 2 cells
w8         BUS_WIDTH 8, 6 channels, one memory of 16 words of 8 bits,
           read latency 2, one spare row and two spare columns
w32        BUS_WIDTH 32, 12 channels, memories of 64 words of 64 bits,
           two spare rows and one spare column
async      the middle node with IN_ASYNC = 1
mem1k      one memory of 1,024 words, for the March C- cycle count
rRcC       R spare rows and C spare columns on small memories, for the
           repair maps at the spare settings that the others leave out
=========  ==============================================================

Unit benches
============

Three units have benches of their own, because their state is hard to
reach from the packet bus. Each compares against its own Python reference
written from the datasheet.

======================  ==================================================
Bench                   Checks
======================  ==================================================
dv/sn/unit/mbist        exact order of every memory operation, address and
                        data for March C- and custom programs, every
                        background, read latency 1 and 2, fail records,
                        counts, first fail, result codes, aborts at seven
                        points, the repair-stage strobes and the March C-
                        cycle count
dv/sn/unit/bira         the analysis against an exhaustive search for all
                        nine spare settings on random maps and on every map
                        of small windows, directed limit cases, and the
                        repair registers' stages, chain order and access
dv/sn/unit/bridge       random traffic with the input clock slower and
                        faster than clk, overflow at every word position,
                        each reset alone in mid-packet and idle, also with
                        the input clock more than three times clk, and an
                        input reset that ends inside the handshake of a
                        node reset, replayed from a proof counterexample
======================  ==================================================

Test plan
=========

The top-level tests are listed below by module, with the review cases they
cover (section numbers refer to the node's design review results).

=====================  ======================================================  ==============
Module                 Checks                                                  Review cases
=====================  ======================================================  ==============
test_sn_packets        WRITE, READ and broadcast at every width, READ to a     S1
                       missing node, broadcast READ, every refusal rule
                       without BIST, READ after WRITE, reserved type,
                       trailing words, random pacing, a WRITE and a SCAN
                       packet cut at every word position, random traffic
test_sn_scan           entry and exit, UNLOAD of the testbench core, COMPARE   S5, N6, N7
                       clean and with a planted fault, every slice offset,
                       the pulse-timing table at the ports, the spacing rule
                       at its minimum and one cycle below it with and
                       without capture, overruns in short packets, in
                       the entry and in a packet sent with the enabling
                       write that completes before quiesce_ack, random
                       streams
test_sn_handshake      entry, exit and release order, abort and rst_n in       S4, N4, N9
                       mid-scan, a stop kept through the entry, refusals
                       while busy, rst_n while core_reset_ack still
                       answers the exit's fallen request (14-cycle lag, 8
                       cycles of reset 3 cycles after the fall, then a
                       sweep of lags, reset starts and lengths), power-up
                       with core_reset_ack high through the reset
test_sn_entry_stop     a disable and an ABORT at every cycle of the entry      N9
                       against acknowledge lags of 0 to 6 cycles, each
                       followed at once by a new entry with no core_clk
                       stop before its own acknowledge, a BIST abort sweep
                       and a core that never acknowledges
test_sn_mbist          March C- with every background, custom programs, clean  S4, N4, N9
                       and faulty memories, BIST refusals, aborts at several
                       points, exit and rst_n in mid-BIST, the clock and
                       collar timing, functional access, the March C-
                       cycle count
test_sn_repair         random fault maps against the exhaustive reference at   S3, N1, N2,
                       every spare setting, directed limit cases, aborts in    N3, N5
                       each pass, the chain during functional operation and
                       during a run, power-up with repair_wait, stray
                       updates, APPLY, refusals
test_sn_reset          each node's rst_n alone in mid-packet and mid-stream,   S2, M1
                       the first packet after reset, repeated resets, each
                       bridge reset alone, overlapping resets and one-cycle
                       reset pulses
test_sn_bridge         latency, pacing at and past the rule, overflow and its  N8, M2
                       marker, WRITE and SCAN packets cut at the bridge, the
                       scan spacing rule behind the bridge
test_sn_coverage_gaps  a status write-one-to-clear meeting a stray update,     none
                       one sparse cell more than the fail list holds, ABORT
                       at each edge across the end of a test and of a
                       verify pass
test_sn_plan           ABORT in each phase of the exit after a clean,          S1, S2, S4
                       failing, repaired and unrepairable run, repair_update
                       at every edge of APPLY, a SCAN packet cut by an
                       upstream reset and a WRITE and a SCAN packet cut by
                       a bridge overflow at every word, a custom program
                       aborted in each memory, each reset alone in a scan
                       stream and a BIST run with an access in the first
                       cycle after it, absent spare kinds' repair ports
=====================  ======================================================  ==============

The bridge tests run ``sn_in_clk`` from 5,000 ps down to 1,250 ps in the
unit bench and from 4,375 ps down to 625 ps at the top level. The datasheet
maximum is the fastest clock at which latency, pacing, overflow and both
resets are tested. Only test_bridge_pacing runs the 625 ps clock. The
period at which the constraints time ``sn_in_clk`` and the bounds on the
bridge's clock crossings are checked by ``make synth`` (Scan network node
implementation datasheet, section 3.2).

Formal proofs
=============

SymbiYosys proves the properties below at small sizes, run by
``make formal``. Each proved property of the link and the clock control is
also written as a concurrent assertion in the unit's bound checker and runs
in every simulation. The bridge checker holds the pointer, fill and
handshake assertions, and restates the bridge proof's ordering, packet,
marker, flush and latency properties over a word model of its own.

===================  ==============================  ==========================================
Job                  Engine and depth                Property
===================  ==============================  ==========================================
sn_link_prove_w8,    smtbmc yices, k-induction,      a WRITE commits and a scan shift starts
sn_link_prove_w16    unbounded                       only on the last word of a complete packet;
                                                     every input word leaves one cycle later with
                                                     its sop bit, changed only in the fields the
                                                     datasheet names
sn_occ_prove         abc pdr, unbounded              on the scan host with the clock control at
                                                     N = 2 and W = 8 with free link inputs: every
                                                     capture is two pulses on consecutive edges
                                                     with scan enable low SETTLE cycles before
                                                     launch, no other pulse while the core is
                                                     held, and shift pulses at least four edges
                                                     apart
sn_bridge_prove      smtbmc yices, k-induction       on the input bridge at BUS_WIDTH = 8 with
                     of depth 4, unbounded           two free clocks and resets of one side at a
                                                     time (both low together at power-up): a
                                                     tracked word leaves once, in order, with
                                                     its sop and marker bits, by the third clk
                                                     edge after its write or after the read side
                                                     runs again, unless a reset is pending; no
                                                     read of an empty FIFO and never more than
                                                     eight words in it; a packet is written
                                                     whole or as a prefix, and the
                                                     first start of packet written after an
                                                     overflow carries the marker; words are lost
                                                     only by a flush with a reset pending, and
                                                     nothing is read between a node reset and
                                                     its flush; a Gray pointer changes more than
                                                     one bit only while the synchronizer that
                                                     samples it is held
sn_bridge_overlap    smtbmc yices, bounded,          the same properties with overlapping resets
                     34 steps                        read at the ports: an input reset at any
                                                     time after power-up, and a node reset
                                                     under the datasheet's integration rule
===================  ==============================  ==========================================

The link loads its packet flags and words through clock gates, so its
jobs read the behavioural ``mlb_clock_gate`` with ``multiclock on``. The
harness registers its inputs and assumes that clk changes at every step,
with the value of the step before taken from ``mlb_step_formal``, so the
induction depth of 16 steps and the cover depth of 48 steps are 8 and 24
clk cycles.

The bridge harness models each synchronizer as ideal flops on a free clock,
so a value that changes at a sampling edge is read either old or new. The
skew between bits that change together is therefore not modelled, such as
request and acknowledge, or a hold and its sequence bit. The unbounded proof
covers resets of one side at a time only, because its induction lemmas
describe the handshake of one reset. A step of the bounded job is one
change of at least one clock. The cover tasks reach the handshake of a
second reset at step 37 and a full FIFO at step 42, so with overlapping
resets a fault that needs a full FIFO or words read before a second reset
lies beyond the bounded job.

The harness counts a handshake as running from the first edge that samples
a reset low. An input reset that meets the end of a handshake can reach
the read side only after its flush, and the read side then runs the
handshake again. The words written in between are lost, as the datasheet
allows, so the model lets every flush of a hold raised for an input
request lose words. Without the sequence bit on the hold, the bounded job
fails at step 29. There ``sn_in_rst_n`` pulses low for one sample while
``rst_n`` is low, and ``rst_n`` is released before the pulse reaches the
input side. The input side then answers the stale hold of the first
handshake, and the read pointer is cleared a second time while words are
written. The unit bench replays this trace.

Each job has a cover task that reaches its cover points, so that the proofs
are not vacuous. The bridge has two. sn_bridge_cover reaches a word out of
the bridge, a word lost in a flush, a word read after an input reset and
the handshakes of a later reset of either side, and sn_bridge_full reaches
a full FIFO and an overflow, with resets at power-up only and every word a
start of packet.

Protocol model
==============

``make model`` runs the Murphi model ``dv/sn/murphi/sn_link.m`` with rumur,
outside CI, in three size settings of under five minutes each. The node's
datasheet states what it checks, what it leaves out and what it found.
