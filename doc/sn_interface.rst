==========================================
Montbretia scan network node datasheet
==========================================

.. sectnum::

Design
======

The scan network node serves one core on a one-way packet bus. Nodes are
chained, the tester or an on-chip test controller drives the head of the
chain and the tail returns to it. Every node passes every word on with one
clk cycle of latency and acts only on the packets that concern it.

A node serves its core in two ways. Its scan host moves one shift cycle of
the core's scan channels for each scan packet, so that every core on the
chain shifts from one packet stream. Its memory BIST controller tests the
core's memories with programmable March algorithms at speed, works out a
repair with built-in redundancy analysis and drives the memories' repair
inputs. A node needs neither the LBIST controller nor any other node, and a
chain of one node is a valid network.

All behaviour in this document is seen at the ports of ``mlb_sn_top``. A
value given here is the one that tests check. Register names are written
in capitals and fields as REGISTER.FIELD.

Parameters
==========

The top level takes the parameters below. All memories of one node share
one geometry.

==================  ==============================================  =======
Parameter           Range                                           Default
==================  ==============================================  =======
BUS_WIDTH           8, 16 or 32                                     16
IN_ASYNC            0 or 1, input bridge from sn_in_clk             0
NUM_CHANNELS        0 to 32 core scan channels                      8
NUM_MEMS            0 to 4 memories                                 2
MEM_ADDR_WIDTH      4 to 14                                         10
MEM_DATA_WIDTH      8 to 64                                         32
MEM_READ_LATENCY    1 or 2                                          1
SPARE_ROWS          0 to 2 spare words per memory                   2
SPARE_COLS          0 to 2 spare bit positions per memory           2
==================  ==============================================  =======

NUM_CHANNELS = 0 removes the scan host, and NUM_MEMS = 0 removes the memory
BIST with the analysis and the repair registers, so a node can be a scan
node, a memory node or both. The core clock gate stays in every build,
because the core clock must also stop while the collars hold the memories.
With N = 0 only core_scan_in and core_scan_out are removed, core_scan_en
and scan_mode stay low, and core_clk works as in every build. With
NUM_MEMS = 0 the memory ports and the repair chain are removed, and with SR
or SC zero the spare row or column ports. A removed port keeps a width of
one per memory, is driven low and is ignored as an input.

Below, W stands for BUS_WIDTH, N for NUM_CHANNELS, AW for MEM_ADDR_WIDTH,
DW for MEM_DATA_WIDTH, SR for SPARE_ROWS and SC for SPARE_COLS.

Ports
=====

The ports of ``mlb_sn_top`` are listed below. Directions are seen from the
node, and M stands for NUM_MEMS (at least one for the widths). A repair port
whose count SR or SC is zero keeps one spare's width per memory, and the
node drives it zero.

===============  ===  ===========  ===================================================
Port             Dir  Width        Function
===============  ===  ===========  ===================================================
clk              in   1            core functional clock, clocks the whole node
rst_n            in   1            clk-domain reset, active low
sn_in_clk        in   1            input clock with IN_ASYNC = 1, else unused
sn_in_rst_n      in   1            input-side reset with IN_ASYNC = 1, else unused
sn_in_valid      in   1            input word valid
sn_in_sop        in   1            input word is the first of a packet
sn_in_data       in   W            input word
sn_out_valid     out  1            output word valid
sn_out_sop       out  1            output word is the first of a packet
sn_out_data      out  W            output word
node_id          in   6            node address strap, 0 to 62
quiesce_req      out  1            asks the core to stop functional traffic
quiesce_ack      in   1            core has stopped, asynchronous
core_reset_req   out  1            asks the SoC to hold the core in reset
core_reset_ack   in   1            the core's reset input is asserted, asynchronous
core_clk         out  1            clk through the core clock gate
core_scan_en     out  1            scan enable to the core
core_scan_in     out  N            scan channel heads
core_scan_out    in   N            scan channel tails
scan_mode        out  1            the core is under scan control
func_mem_en      in   M            functional memory enable, one per memory
func_mem_we      in   M            functional write enable
func_mem_addr    in   M x AW       functional address, memory m at bits m*AW
func_mem_wdata   in   M x DW       functional write data, memory m at bits m*DW
func_mem_rdata   out  M x DW       read data to the core, equal to mem_rdata
mem_en           out  M            memory enable
mem_we           out  M            memory write enable
mem_addr         out  M x AW       memory address
mem_wdata        out  M x DW       memory write data
mem_rdata        in   M x DW       memory read data
mem_row_en       out  M x SR       spare row enables, memory m spare r at bit m*SR+r
mem_row_addr     out  M x SR x AW  spare row addresses, in the same order
mem_col_en       out  M x SC       spare column enables, memory m spare c at m*SC+c
mem_col_idx      out  M x SC x 6   spare column bit indices, in the same order
repair_shift     in   1            shift the repair chain one bit
repair_si        in   1            repair chain serial input
repair_so        out  1            repair chain serial output
repair_update    in   1            copy the staging repair into the active repair
repair_wait      in   1            strap: the release after rst_n waits for repair_update
mbist_active     out  1            a BIST run is in progress
mbist_pass       out  1            the last BIST run passed
mbist_fail       out  1            the last BIST run failed
===============  ===  ===========  ===================================================

The memory-side ports and the repair ports connect to one memory each. A
memory samples a request (mem_en high) at a rising clk edge. For a read it
drives the data on mem_rdata from just after the edge MEM_READ_LATENCY - 1
edges later until the next edge, so the node samples the data
MEM_READ_LATENCY edges after the request edge. Where a spare column and a
spare row both cover a cell, the spare column holds it, and where two
enabled spares of one kind name the same address or index, the lower
numbered spare holds it. A spare
row with its enable set replaces the word at its address. A spare column
with its enable set replaces the bit position at its index in every word.

Clocks and resets
=================

Clock domains
-------------

``clk`` runs at 320 MHz in the reference flow. ``core_clk`` is ``clk``
through an integrated clock gate and belongs to the same domain. A
``core_clk`` pulse at a clk edge means that ``core_clk`` rises with that
edge. With IN_ASYNC = 1 the input ports ``sn_in_valid``, ``sn_in_sop`` and
``sn_in_data`` are sampled at the rising edge of ``sn_in_clk``, which is
asynchronous to clk. Otherwise they are sampled at the rising edge of clk.
``repair_shift``, ``repair_si`` and ``repair_update`` are synchronous to clk.
``quiesce_ack`` and ``core_reset_ack`` are asynchronous and pass a two-flop
synchronizer. ``node_id`` and ``repair_wait`` are straps and must not
change while rst_n is high.

Cycle numbers in this document count rising clk edges. A word "in cycle c"
is the word presented on ``sn_in_*`` before edge c and sampled at it. An
output "at edge c" changes just after edge c.

Reset of one domain
-------------------

``rst_n`` is synchronized to clk inside the node, and its assertion and
release both take effect two edges after the first edge that samples the
new level. The first input word that the node takes after reset is the one
sampled at the third rising edge of clk at which ``rst_n`` is high.
``sn_in_rst_n`` resets the input side of the bridge and is used only with
IN_ASYNC = 1. It must be synchronous to ``sn_in_clk``, because the bridge
samples it once to stop writing at the next edge. The table gives the effect of each reset alone.

=============  ================================================================
Reset          Effect
=============  ================================================================
rst_n          Every register takes its reset value. sn_out_valid is low and
               input words are neither acted on nor forwarded. A scan stream or
               BIST run ends at once, without an exit handshake. The core clock
               gate is closed, core_scan_en, scan_mode and quiesce_req are low
               and the collars drive the memories with no request.
               core_reset_req rises, or stays high, once the node sees
               core_reset_ack low. Both repair stages clear. With IN_ASYNC = 1
               the bridge empties both its halves. After reset the node runs
               the release sequence and forwards from the next start of packet.
sn_in_rst_n    The bridge empties both its halves, and packets in flight in it
               are lost. The clk side of the node keeps its state. Writing into
               the bridge resumes at the next start of packet after both halves
               have left reset.
=============  ================================================================

After ``rst_n`` the node forwards words only from the next start of packet,
so that no tail of a packet leaves it without its header. A packet whose
start of packet is the first word taken after reset is carried out
normally. ``repair_shift`` and ``repair_update`` are ignored in the same
cycles as input words, so the first shift or update taken is the one
sampled at the third rising edge of clk at which rst_n is high. With
IN_ASYNC = 1 the first word after either reset is given in section 11.

Release after reset
-------------------

The node comes out of reset holding the core: the core clock is stopped
and the collars hold the memories. core_reset_req is high, unless it fell
before the reset while core_reset_ack is still high. It then stays low until
the node sees core_reset_ack low, and rises at the next edge. The node waits
for core_reset_ack high while core_reset_req is high, and, when
``repair_wait`` is high, also for a ``repair_update`` pulse (section 10),
which is taken while core_reset_req is high until the clock opens. It then
returns the collars to functional and opens the core clock with the same
timing as the exit (section 7.2), so the core receives at least two clock
edges with its reset asserted before core_reset_req falls. It then waits
for core_reset_ack low and for quiesce_ack low. Until the end of this
sequence STATUS.BUSY reads one and every start is refused. Control packets
are otherwise served normally during the release.

The core reset handshake is four-phase across ``rst_n``. core_reset_req
never rises while the node sees core_reset_ack high, so the release never
takes an acknowledge that was high before its own request.

Integration rules
-----------------

``core_reset_ack`` high must mean that the core's reset input is asserted,
so that the core's first clock edge after a scan or a BIST run finds it in
reset, whether its reset is synchronous or not. The core's reset must be
asserted without core_clk, because the core clock is stopped until the
node sees the acknowledge. The SoC must answer core_reset_req after every
rst_n, or the node stays busy. At power-up core_reset_req is known from the
third clk edge at which rst_n and core_reset_ack are both sampled low. A SoC
that holds core_reset_ack high through the power-up reset must answer
whichever level core_reset_req then shows. The core must answer every quiesce_req,
also one that a disable or an ABORT has overtaken, because the node ends an
entry only through the four-phase handshake (section 7.1). The SoC must not
derive ``rst_n`` from core_reset_req. Two nodes with one node_id on a chain
are an integration error, and node_id 63 is the broadcast address, which no
node may carry.

Packet bus
==========

Framing
-------

The bus carries ``sn_valid``, ``sn_sop`` and ``sn_data``. Only words with
valid high count, and idle words (valid low) may appear anywhere, also
inside a packet. ``sn_sop`` and ``sn_data`` are meaningful only with valid
high, and ``sn_sop`` marks the first header word of a packet. In an idle
cycle a node drives no defined word on ``sn_out_data``. A packet's length is fixed by its header.

A new start of packet before the previous packet is complete makes that
packet short. A node drops a short packet: it commits no register write,
shifts nothing, counts nothing and flags nothing. Words after a packet's
last word and before the next start of packet are forwarded unchanged and
ignored. Nothing takes effect in a node before the last word of its packet
has arrived, so a packet cut anywhere, by a reset upstream or by a bridge
overflow, commits nothing in the nodes after the cut. The nodes before the
cut have already acted on it: a WRITE is committed there and a SCAN packet
has shifted their cores. A tester that reads a short packet at the tail
must therefore treat the chain's state as unknown, read back the registers
it wrote and restart a scan load.

A valid word sampled at edge c leaves on ``sn_out_*`` just after edge c,
so the next node samples it at edge c + 1. It leaves with ``sn_out_sop``
equal to its sop bit and with its data unchanged except for the fields
named in this section. Packet order is kept, and a node adds or removes no
word. Only the bridge drops words, as section 11 states. The latency
through the bridge is given in section 11.

Word order
----------

A field wider than one bus word is sent least significant word first.
Payload bit p is bit (p mod W) of payload word (p div W), payload word 0
being the first word after the header.

Header
------

The header is 16 bits long and takes H = max(1, 16 / W) words: two words
at W = 8 and one word at 16 and 32. At W = 32, bits 31:16 of the header word
are reserved. They are forwarded unchanged and ignored.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
15:14    TYPE       0 reserved, 1 WRITE, 2 READ, 3 SCAN
13:8     NODE       node address, 63 broadcast
7        CAPTURE    SCAN only, a capture follows the shift; zero otherwise
6:0      REG        register word address, WRITE and READ
=======  =========  ==========================================================

A packet of the reserved type is ignored by every node and forwarded.

Packet types
------------

The packet types are listed below with their lengths in valid words,
header included. D = 32 / W is the number of data words, and PACKET_WORDS
is SCAN_CTRL.PACKET_WORDS.

======  ==================  ==================  ===========================================
Type    Words after header  Total at W=8/16/32  Action
======  ==================  ==================  ===========================================
WRITE   D data, 1 status    7 / 4 / 3           the addressed node, or every node on
                                                broadcast, writes the register when the
                                                status word arrives
READ    D data, 1 status    7 / 4 / 3           the addressed node replaces the data words
                                                with the register value
SCAN    PACKET_WORDS        H + PACKET_WORDS    every node with an active scan host takes
                                                its slice (section 8)
======  ==================  ==================  ===========================================

A node is addressed when NODE equals its ``node_id``. It acts on a WRITE
when it is addressed or NODE is 63, on a READ only when it is addressed,
and on a SCAN packet whatever NODE holds.

Status word
-----------

The status word is one bus word. The tester sends it as zero. Bit 0 is
TAKEN and bit 1 is REFUSED. Every other bit is forwarded unchanged.

A node that acts on a WRITE commits it in the cycle its status word
arrives, unless the write is refused (section 6.4), and ORs TAKEN, and
REFUSED if the write was refused, into the status word as it passes. A
broadcast WRITE thus returns TAKEN if any node took it and REFUSED if any
node refused it. The data words of a WRITE pass unchanged.

A node that acts on a READ replaces the D data words with the register
value as it is in the cycle after the last header word, least significant
word first, and sets TAKEN, and REFUSED for a refused read, in the status
word. A refused read returns zero data. A broadcast READ is taken by no
node, and its data and status pass unchanged. A status word with TAKEN
clear tells the tester that no node had the address.

A WRITE commits in the cycle of its status word, and a READ samples the
register in the cycle after its header, so a READ that follows a WRITE to
the same register returns the written value. A READ that is cut short may
already have had data words replaced downstream, which is harmless because
nothing commits on it.

Registers
=========

Every register is 32 bits wide and is named by its word address in the
REG field. Unused bits read zero and are ignored on write. The access types
are RW (read and write), RO (read only), WO (write only, reads zero) and
W1C (write one to clear).

Register map
------------

The register map is listed below. Registers of a removed option are
unmapped. "Refused while" names the states in which a write is refused in
addition to the rules of section 6.4.

=========  ====================  ======  ==========  ============================
Address    Name                  Access  Reset       Refused while
=========  ====================  ======  ==========  ============================
0x00       ID                    RO      0x00534E10  always (read only)
0x01       CONFIG                RO      build       always (read only)
0x02       STATUS                RO/W1C  0           never
0x03       COMMAND               WO      0           see section 6.3
0x04       SCAN_CTRL             RW      0x00000088  see section 8.1
0x05       SCAN_PACKETS          RO      0           always
0x06       SCAN_FAILS            RO      0           always
0x07       SCAN_FIRST_FAIL       RO      0           always
0x08       SCAN_FAIL_CHANNELS    RO      0           always
0x09       MBIST_CTRL            RW      see below   BIST active
0x0A       MBIST_RESULT          RO      0           always
0x0B       MBIST_FIRST           RO      0           always
0x0C       MBIST_FIRST_BITS0     RO      0           always
0x0D       MBIST_FIRST_BITS1     RO      0           always
0x0E       MBIST_FAILS0          RO      0           always
0x0F       MBIST_FAILS1          RO      0           always
0x10-0x13  MARCH0 to MARCH3      RW      March C-    BIST active
0x18+2m    REPAIR_ROWS m         RW      0           BIST active, repair_shift high
0x19+2m    REPAIR_COLS m         RW      0           BIST active, repair_shift high
=========  ====================  ======  ==========  ============================

Registers 0x04 to 0x08 are mapped only with N > 0. Registers 0x09 to 0x13
are mapped only with NUM_MEMS > 0, and REPAIR_ROWS m and REPAIR_COLS m only
for m below NUM_MEMS. Every other address is unmapped.

Fields
------

The fields of each register are listed below.

====================  =======  ===================================================
Register              Bits     Field
====================  =======  ===================================================
ID                    31:8     BLOCK, 0x00534E ("SN")
ID                    7:4      MAJOR, release major number
ID                    3:0      MINOR, release minor number
CONFIG                1:0      BUS, 0 for W = 8, 1 for 16, 2 for 32
CONFIG                2        IN_ASYNC
CONFIG                8:3      NUM_CHANNELS
CONFIG                11:9     NUM_MEMS
CONFIG                15:12    MEM_ADDR_WIDTH
CONFIG                22:16    MEM_DATA_WIDTH
CONFIG                23       MEM_READ_LATENCY is 2
CONFIG                25:24    SPARE_ROWS
CONFIG                27:26    SPARE_COLS
STATUS                0        SCAN_READY, RO, the scan host takes slices
STATUS                1        BIST_ACTIVE, RO, equal to mbist_active
STATUS                2        BUSY, RO, a handshake sequence is running or the
                               node holds the core
STATUS                3        BIST_PASS, RO, equal to mbist_pass
STATUS                4        BIST_FAIL, RO, equal to mbist_fail
STATUS                8        BIST_DONE, W1C, a BIST run has ended
STATUS                9        SCAN_FAIL, W1C, a compare failed or an overrun
STATUS                10       OVERRUN, W1C, a slice broke the spacing rule
STATUS                11       OVERFLOW, W1C, the bridge dropped a packet's words
STATUS                12       REPAIR_STRAY, W1C, repair_update came outside the
                               window of section 10.1
COMMAND               0        BIST_START
COMMAND               1        ABORT
COMMAND               2        APPLY
SCAN_CTRL             0        ENABLE
SCAN_CTRL             1        MODE, 0 UNLOAD, 1 COMPARE
SCAN_CTRL             4:2      SETTLE, 1 to 6, reset 2
SCAN_CTRL             10:5     PACKET_WORDS, 1 to 63, reset 4
SCAN_CTRL             21:11    SLICE_OFFSET, first payload bit of the slice
SCAN_PACKETS          23:0     slices taken since enable, saturating
SCAN_FAILS            15:0     failing packets since enable, saturating
SCAN_FIRST_FAIL       23:0     number of the first failing packet, from 0
SCAN_FAIL_CHANNELS    N-1:0    failing channels of that packet
MBIST_CTRL            3:0      SELECT, one bit per memory, reset all present
MBIST_CTRL            5:4      BACKGROUND, reset 0
MBIST_CTRL            6        REPAIR_EN, reset 0
MBIST_RESULT          4m+3:4m  result code of memory m
MBIST_FIRST           0        VALID, a fail was seen in a test pass
MBIST_FIRST           2:1      MEM, memory of the first fail
MBIST_FIRST           17:4     ADDR, address of the first fail
MBIST_FIRST_BITS0     31:0     failing bits 31:0 of the first fail
MBIST_FIRST_BITS1     31:0     failing bits 63:32 of the first fail
MBIST_FAILS0          15:0     failing reads of memory 0 in its test pass
MBIST_FAILS0          31:16    same for memory 1
MBIST_FAILS1          15:0     same for memory 2
MBIST_FAILS1          31:16    same for memory 3
MARCHk                15:0     March element 2k
MARCHk                31:16    March element 2k+1
REPAIR_ROWS m         16r+15   spare row r enable, r below SR
REPAIR_ROWS m         16r+13:  spare row r address, r below SR
                      16r
REPAIR_COLS m         8c+7     spare column c enable, c below SC
REPAIR_COLS m         8c+5:8c  spare column c bit index, c below SC
====================  =======  ===================================================

The release of the node is MAJOR.MINOR, so release 1.0 reads 0x10 in
ID[7:0]. The fields are placed as in the LBIST controller's ID register.
Software identifies the node by BLOCK and reads the release from MAJOR and
MINOR (``MLB_SN_ID_BLOCK_MASK``, ``MLB_SN_ID_MAJOR_MASK`` and
``MLB_SN_ID_MINOR_MASK`` with their shifts in ``sw/mlb_sn_regs.h``).

SELECT bits of absent memories, address bits at and above AW, and entries
of absent spares read zero and ignore writes. The fail counts saturate at
0xFFFF. Writing one to a W1C bit clears it, and writing zero leaves it. A
write to STATUS is always taken and writes only its W1C bits.

Commands
--------

A write to COMMAND carries one command bit. A write with no bit or with
more than one bit set is refused.

===========  ====================================================================
Command      Effect, and when it is refused
===========  ====================================================================
BIST_START   Starts a BIST run (section 9). Refused without memories, while the
             node is busy (STATUS.BUSY), with SELECT zero, or when element 0 of
             the program has no operation.
ABORT        Stops a BIST run (section 9.5) or, with the scan host enabled,
             disables it as a SCAN_CTRL write with ENABLE zero does. Refused
             when neither is active.
APPLY        Copies every staging repair stage into its active stage, wrapped
             in the entry and exit handshakes (section 10). Refused without
             memories and while the node is busy.
===========  ====================================================================

Refused writes and reads
------------------------

A refused write changes nothing and sets REFUSED in its status word. A
refused read returns zero data with REFUSED set. The table gives every
refusal rule.

=======================================  =============================================
Access                                   Refused when
=======================================  =============================================
read or write of an unmapped address     always
write of a read-only register            always
SCAN_CTRL write                          see section 8.1
MBIST_CTRL or MARCHk write               a BIST run is active (mbist_active high)
MARCHk write                             an element has 7 in its operation count
REPAIR_ROWS or REPAIR_COLS write         a BIST run is active, or repair_shift is high
                                         in the commit cycle, or an enabled column
                                         has a bit index of DW or more
COMMAND write                            see section 6.3
=======================================  =============================================

Requests that meet
------------------

Control packets commit one at a time, in the order they pass the node, so
two packet requests never meet. The outcomes where a packet meets an event
of the node are given below.

=============================================  ===================================
Requests in the same cycle                     Outcome
=============================================  ===================================
W1C write and the event that sets the bit      the bit is set
READ sample and a counter or status update     the READ returns the value before
                                               the update
repair register write and repair_shift high    the write is refused
repair register write during APPLY             the write is taken, and one that
                                               commits at the copy's edge or
                                               later is not copied
repair register write and repair_update        the copy takes the stage as it
                                               was before the write
repair_shift and repair_update                 the copy takes the stage as it
                                               was before the shift
ABORT and the last pass of a run ending        the run ends, finished results
                                               stand
ABORT during the exit of a finished run        taken, no effect
a second ABORT while a BIST run's entry        taken, no effect
waits for quiesce_ack after the first
SCAN_CTRL disable or ABORT and a pulse         the sequence completes, with
sequence, also in SETTLE or between launch     launch and capture, then the
and capture                                    exit runs
=============================================  ===================================

The fuse controller must not shift the repair chain while control packets
write repair registers, because a write that commits between two shift
pulses is taken.

Core handshakes
===============

The node takes the core's clock and memories only after a quiesce
handshake, and gives them back only through a core reset. While the node
holds the core, the core clock gate is closed except for scan pulses, and
every collar drives its memory from the March engine, which sends no
request outside a run.

Entry
-----

Enabling the scan host, BIST_START and APPLY run the entry. The node raises
quiesce_req and waits for quiesce_ack high. At the edge at which it sees
the acknowledge the collars switch to the engine, and the core clock gate
closes at the next edge (edge G), which carries the core's last
free-running pulse. For the scan host, scan_mode and core_scan_en rise at
edge G, the scan-out register loads the chain tails at edge G + 1 and
STATUS.SCAN_READY rises at edge G + 2, so the first shift pulse comes at
edge G + 4 or later. For a BIST run, the engine starts. For APPLY, the copy
is made.

The entry is a four-phase handshake. quiesce_req stays high until the node
sees quiesce_ack high, and a new entry starts only after the node has seen
quiesce_ack low, so no acknowledge of an earlier entry can reach a later
one. A disable or an ABORT that commits at or before the edge at which the
node sees quiesce_ack is kept until that edge. The node then leaves the
entry at once without taking the core. quiesce_req falls at that edge, the
collars stay functional and the core clock keeps running, and the node is
idle again, with STATUS.BUSY low, in the cycle after it sees quiesce_ack
low. An aborted BIST run then ends with BIST_DONE set, every memory NOT_RUN
and neither mbist_pass nor mbist_fail.

A core that never raises quiesce_ack keeps the node in its entry until
rst_n, also after a disable or an ABORT. Software then reads STATUS.BUSY as
one and STATUS.SCAN_READY as zero, and for a BIST run STATUS.BIST_ACTIVE as
one, and every start is refused. A disable is still taken and clears
SCAN_CTRL.ENABLE at once, and an ABORT is still taken, but neither changes
the core ports until the acknowledge comes.

Exit
----

Disabling the scan host, the end of a BIST run, an abort and the end of
APPLY run the exit. core_scan_en and scan_mode fall and core_reset_req rises
while the core clock is still stopped and the collars still hold the
memories. At the edge at which the node sees core_reset_ack high the
collars return to functional, core_clk pulses again from the second edge
after it, and core_reset_req falls at the third, so the core receives at
least two clock edges with its reset asserted. The node then waits for
core_reset_ack low,
drops quiesce_req and waits for quiesce_ack low. The node is idle again,
and STATUS.BUSY falls, in the cycle after it sees quiesce_ack low.

No core_clk pulse occurs from the last scan pulse or BIST operation to the
edge at which the node sees core_reset_ack, and the collars hold the
memories until that edge.

The acknowledge inputs pass a two-flop synchronizer, so each wait takes at
least two cycles after the input changes.

Scan host
=========

Configuration
-------------

The scan host is configured by SCAN_CTRL. A write while the scan host is
enabled (ENABLE reads one) is refused unless it has ENABLE zero, and then it
changes only ENABLE and disables the host. A write while the host is
disabled is refused when SETTLE is outside 1 to 6, when PACKET_WORDS is
zero, or when the slice does not fit in the payload, that is when
SLICE_OFFSET plus the slice length (N in UNLOAD mode, 3N in COMPARE mode) is
more than PACKET_WORDS x W. A write with ENABLE one is also refused while the
node is busy or a BIST run is active. A taken write with ENABLE one clears
SCAN_PACKETS, SCAN_FAILS, SCAN_FIRST_FAIL, SCAN_FAIL_CHANNELS, STATUS.SCAN_FAIL
and STATUS.OVERRUN and runs the entry. Disabling runs the exit, and
STATUS.SCAN_READY falls at the edge at which the disabling write commits.

PACKET_WORDS also sets the length of SCAN packets in the node's framing.
It matters only while the host is enabled, and must then equal the
stream's payload length.

Slice layout
------------

A node's slice is a run of consecutive payload bits that starts at
SLICE_OFFSET, which may be any bit. The slice bit s is payload bit
SLICE_OFFSET + s, and channel j is core_scan_in[j] and core_scan_out[j].

=======  ===========  ====================================================
Mode     Slice bits   Contents
=======  ===========  ====================================================
UNLOAD   N            bit j: scan-in of channel j, replaced on the way out
                      by the scan-out of channel j
COMPARE  3N           bit j: scan-in of channel j; bit N+j: expected value
                      of channel j; bit 2N+j: care bit of channel j
=======  ===========  ====================================================

The scan-out bits inserted for a packet, and compared in it, are the chain
tails as they were before that packet's own shift pulse. The first packet
after the entry thus unloads the tails that the core held when it was
stopped. In COMPARE mode the slice passes unchanged, and channel j fails
when its care bit is set and its scan-out bit differs from its expected
bit. A packet with at least one failing channel is a failing packet.

Taking a slice
--------------

A slice is taken when STATUS.SCAN_READY is high in the cycle of its first
word, the first word of the slice being payload word SLICE_OFFSET div W,
and its packet completes. A SCAN packet that passes while the host is
disabled is ignored and passes unchanged. A SCAN packet that completes
while the host is enabled but was not yet ready in the cycle of its slice's
first word, during the entry, is an overrun (section 8.5), because its core
would lag the stream by one shift. The entry counts from the commit of the
enabling write, so this includes a packet that completes while the node
still waits for quiesce_ack. The tester must therefore read
STATUS.SCAN_READY from every node before it starts a stream.

The slice bits are held until the last payload word of the packet has
arrived. Then, for a taken slice:

* SCAN_PACKETS counts it at edge L + 1, and in COMPARE mode a failing
  packet sets
  STATUS.SCAN_FAIL, counts in SCAN_FAILS and, if it is the first since
  enable, records its number (the SCAN_PACKETS value before the count) in
  SCAN_FIRST_FAIL and its failing channels in SCAN_FAIL_CHANNELS, all at
  the same edge.
* The scan-in bits drive core_scan_in and one core_clk pulse follows with
  core_scan_en high.
* After a packet with CAPTURE set, core_scan_en falls for SETTLE cycles and
  a launch and a capture pulse follow on consecutive edges.
* The scan-out register reloads from the settled chain tails.

Pulse timing
------------

With L the cycle of the last payload word of a taken slice and S the value
of SETTLE, the node drives the core as listed below.

=========================  ==================  =================================
Event                      Without capture     With capture
=========================  ==================  =================================
core_scan_in changes       edge L              edge L
shift pulse                edge L + 1          edge L + 1
core_scan_en falls         none                edge L + 2
launch pulse               none                edge L + 2 + S
capture pulse              none                edge L + 3 + S
core_scan_en rises         none                edge L + 4 + S
scan-out register loads    edge L + 2          edge L + 4 + S
=========================  ==================  =================================

core_scan_en is thus low for exactly S cycles before the launch edge, and
the chain tails have one full cycle to settle after the last pulse before
the scan-out register loads them.

Spacing rule
------------

The first word of the node's next slice must arrive in cycle L + 4 or
later after a packet without capture, and in cycle L + S + 6 or later after
a packet with capture. A stream that keeps this rule never reads a stale
tail, and its shift pulses are at least four cycles apart. The rule holds
per node, so a stream must keep it for the node with the largest
requirement.

A slice whose first word arrives earlier is an overrun. If its packet
completes, the node sets STATUS.OVERRUN and STATUS.SCAN_FAIL at edge L + 1,
inserts no unload bits, shifts nothing and counts nothing, and from then on
takes no slice until the host is disabled and enabled again.
STATUS.SCAN_READY falls at edge L + 1 of the overrunning packet, later SCAN
packets pass unchanged and the core clock stays stopped. After an overrun
in the entry, STATUS.SCAN_READY does not rise when the entry ends. An
overrun in a packet that is cut short leaves no trace.

A stream sustains one shift per packet whenever its packets keep the
spacing rule. On a stream without idle words the next slice's first word
arrives H + (SLICE_OFFSET div W) + 1 cycles after L, so the rule holds with
no idle words when that sum is at least 4 and no capture follows.

Memory BIST
===========

March program
-------------

The program is up to eight March elements, held in MARCH0 to MARCH3. Each
element has the layout below. The program ends at the first element whose
operation count is zero.

=======  ==========  ==========================================================
Bits     Field       Meaning
=======  ==========  ==========================================================
15       DOWN        0 addresses ascending from 0, 1 descending from 2^AW - 1
14:12    COUNT       operations per address, 1 to 6, 0 ends the program
11:0     OPS         operation k in bits 2k+1:2k, for k below COUNT
=======  ==========  ==========================================================

An operation has two bits. Bit 1 is one for a write and zero for a read,
and bit 0 is one for the inverse of the background and zero for the
background itself. A read expects the data named by its bit 0. The reset
program is March C-, 10N operations, as listed below.

=========  ==========  ======================
Register   Value       Elements
=========  ==========  ======================
MARCH0     0x200C1002  (w0), up (r0, w1)
MARCH1     0xA00C2009  up (r1, w0), down (r0, w1)
MARCH2     0x1000A009  down (r1, w0), (r0)
MARCH3     0x00000000  none
=========  ==========  ======================

Backgrounds
-----------

The background gives the value of bit b of the word at address a. The
inverse background is its complement.

======  ===============  ==========================
Code    Background       Bit b at address a
======  ===============  ==========================
0       solid            0
1       checkerboard     (a mod 2) xor (b mod 2)
2       row stripe       a mod 2
3       column stripe    b mod 2
======  ===============  ==========================

Run
---

BIST_START runs the entry. The engine then tests the memories selected by
MBIST_CTRL.SELECT one at a time, in index order. For each memory it runs the
program in a test pass, and, with REPAIR_EN set, in a verify pass where the
analysis found a repair (section 10). Within an element the engine issues
one operation per clk cycle, reads and writes back to back, every address
taking the element's operations in order before the next address. Between
two elements it inserts at most two idle cycles. When the last pass has
drained, the run ends with the exit. mbist_active rises at the edge at
which BIST_START commits and falls in the cycle in which STATUS.BUSY falls,
so it covers the entry and the exit. MBIST_CTRL and the program hold for
the whole run. STATUS.BIST_DONE is set at the end of every run, also an
aborted one.

Every read is compared with its expected word. A read whose data differs
is a failing read, and its failing bits are the XOR of the two words. In the
test pass every failing read counts in the memory's fail count, and the
first failing read of the run is recorded in MBIST_FIRST and
MBIST_FIRST_BITS0 and 1. The reads of a verify pass are compared but do
not count. BIST_START clears STATUS.BIST_DONE, mbist_pass, mbist_fail, the
fail counts, the first-fail record and MBIST_RESULT at the edge at which it
commits.

A pass over a memory of 2^AW words with a program of P operations takes at
most P x 2^AW + 2E cycles from its first to its last memory request, with E
the number of elements. For March C- on a 1,024-word memory that is at most
10 x 1,024 + 12 cycles, inside the limit of 10 x 1,024 + 32.

Result codes
------------

Each memory has a result code in MBIST_RESULT.

====  =================  ======================================================
Code  Name               Meaning
====  =================  ======================================================
0     NOT_RUN            not selected, not reached, or stopped by ABORT
1     GOOD               no failing read in the test pass
2     FAIL               failing reads, REPAIR_EN clear
3     REPAIRED           failing reads, repair found, verify pass clean
4     UNREPAIRABLE       failing reads and no repair with the spares
5     FAIL_AFTER_REPAIR  repair found, failing reads in the verify pass
====  =================  ======================================================

When the run ends without abort, mbist_pass is set if every selected
memory is GOOD or REPAIRED and mbist_fail is set otherwise. Either is set
in the cycle mbist_active falls, together with STATUS.BIST_DONE. An ABORT
that stops the run leaves both clear. An ABORT that commits in the cycle in
which the last selected memory's last pass is decided, or later during the
exit, no longer stops the run (section 6.5), so mbist_pass or mbist_fail is
set as without it.

Abort
-----

ABORT during a run stops the engine: it issues no memory request after the
cycle following the commit of the ABORT. The pipeline drains and the exit
follows. Memories that had finished keep their codes, and the memory under
test and those after it read NOT_RUN.

Reads issued before the engine stops are still compared, and their failing
reads count in the fail count and the first-fail record, also for a memory
that reads NOT_RUN. An ABORT in the cycle in which a memory's last pass is
decided leaves that memory's code standing. A pass is decided after its
last read has been compared and, for a test pass, after the analysis has
ended. The analysis runs after every test pass, also with REPAIR_EN clear,
and ends at most 1 + C(SR + SC, SR) x (2 x SR x SC + SR + SC) cycles after
the pass's last fail record reaches it, which is 73 cycles with two spare
rows and two spare columns and 3 cycles when either count is zero. At the
ports this gives two firm limits. An ABORT that commits at or before the
edge of a pass's last memory request stops the run before that pass is
decided, and an ABORT that commits at or after the edge at which
core_reset_req rises for the exit leaves every code standing. An ABORT in the cycle in which
a repair is found starts no verify pass and loads no repair, so that memory
reads NOT_RUN and, with REPAIR_EN, its active stage is restored from its
staging stage (section 10.1).

Collars outside a run
---------------------

While the node does not hold the core, each collar passes func_mem_en,
func_mem_we, func_mem_addr and func_mem_wdata to the memory unchanged, in
the same cycle. func_mem_rdata always equals mem_rdata. While the node holds
the core, functional requests are ignored and the memory sees only the
engine's requests.

Redundancy analysis and repair
==============================

Repair stages
-------------

Each memory has two repair stages, each holding the enable and address of
every spare row and the enable and bit index of every spare column. The
staging stage is what REPAIR_ROWS m and REPAIR_COLS m read and write and
what the serial repair chain shifts. The active stage drives mem_row_en,
mem_row_addr, mem_col_en and mem_col_idx at all times. Reset clears both
stages.

The active stage changes only while the node holds the core, in these
cases:

* With REPAIR_EN set, the active stage of a memory clears when its test
  pass starts, so that the pass sees the bare array, and its staging stage
  keeps the previous repair. When the analysis finds a repair, the active
  stage loads it for the verify pass. A REPAIRED result then copies it into
  the staging stage, and a GOOD result clears both stages. Every other
  outcome (UNREPAIRABLE, FAIL_AFTER_REPAIR, or an ABORT during the memory's
  passes) restores the active stage from the staging stage, so the core
  never gets back a memory with less repair than it had.
  An ABORT that commits in or after the cycle in which a memory's test
  pass starts, also before its first request, restores that memory's
  active stage, and an ABORT that goes out with the start touches no
  stage.
* ``repair_update`` copies every staging stage into its active stage when
  it is sampled at an edge at which core_reset_req is high and the collars
  hold the memories: in the release, from the end of reset (or from the
  edge after core_reset_req rises, if it is still low then) up to and
  including the edge at which the collars return to functional, and in
  every exit, from the edge after core_reset_req rises up to and including
  that edge. In the release with repair_wait high, the collars return at
  the edge at which the node has both seen core_reset_ack high and taken a
  repair_update.
* APPLY runs the entry, copies every staging stage into its active stage
  and runs the exit.

A ``repair_update`` at any other time, also during APPLY's entry and copy,
is ignored and sets STATUS.REPAIR_STRAY. APPLY's exit is an exit like any
other. A repair_update that stays high for several edges counts at each
of them.

Serial repair chain
-------------------

The chain holds every staging stage. Chain bit 0 is the bit that repair_so
shows, and the fields follow from bit 0 upward: memory 0 before memory 1,
within a memory spare rows 0 to SR-1 and then spare columns 0 to SC-1, and
within an entry its address or bit index from the least significant bit,
then its enable. A column entry holds CW = clog2(DW) index bits, and the
upper index bits of REPAIR_COLS and mem_col_idx read zero. A pulse of
repair_shift sampled at a clk edge moves every bit one place toward bit 0
and takes repair_si into the last bit, so bit 0 leaves first. The chain is
NUM_MEMS x (SR x (AW + 1) + SC x (CW + 1)) bits long, 68 bits in the
default build. While a BIST run is active, repair_shift is ignored. A
column index of DW or more that is shifted in is not checked, and its
effect in the memory is undefined.

A fuse controller loads a repair after every rst_n as follows. It holds
repair_wait high, and from the third clk edge at which rst_n is high it
shifts the chain in with repair_shift and repair_si and then, with
core_reset_req high, pulses repair_update for one cycle. The node copies the staging stages into the
active stages, opens the core clock and releases the core as in section
4.3. To read a repair for programming, the
fuse controller shifts the chain out on repair_so and shifts the same bits
back in.

Analysis
--------

The analysis takes the failing reads of a memory's test pass. A failing
read marks one failing cell per failing bit, at its address and bit index.
At the end of the pass the node chooses a set of at most SR spare rows and
SC spare columns that covers every failing cell, where a row covers every
cell at its address and a column every cell at its bit index. Among the
covering sets it takes the one with the fewest spares in total, then the one
with more rows, then the one whose sorted row addresses are lowest in
lexicographic order, then the one whose sorted column indices are lowest.
Spare rows take the chosen addresses in ascending order from spare row 0
and spare columns take the chosen indices in ascending order from spare
column 0. Unused spares have their enable and address or index zero. If no
covering set exists, the memory is UNREPAIRABLE.

Input bridge
============

With IN_ASYNC = 1 the input ports are sampled at the rising edge of
``sn_in_clk`` and the words cross into clk through an eight-word dual-clock
FIFO. Only valid words are written, so idle words take no space. The write
and read pointers are Gray coded and each crosses through a two-flop
synchronizer.

Latency and rate
----------------

A word that is sampled into an empty FIFO reaches the link after the third
clk edge that follows its sampling edge, or, for a word written before the
reset handshake ends, after the third clk edge that follows the end of the
handshake. It leaves on ``sn_out`` one clk cycle later. The bridge passes
one word per clk cycle while it holds words. A synchronizer that resolves
late adds one cycle of its own clock to every figure in this section.

``sn_in_clk`` may run at any frequency up to 800 MHz (a period of
1,250 ps), slower or faster than clk. Consecutive valid words must be at
least one clk period apart. A stream with ``sn_in_clk`` at or below the clk
frequency always keeps this rule, also with a valid word in every cycle,
and with a faster ``sn_in_clk`` the tester inserts idle words. A stream
that keeps the rule never overflows. Because the crossing can shift a word
by one clk cycle, an idle gap can shrink by one cycle behind the bridge, so
a stream for nodes behind a bridge keeps the scan spacing rule of section
8.5 with one more cycle.

Overflow
--------

A word that meets a full FIFO is dropped together with every later word of
its packet. The words of the packet that were written before it are passed
on, so the nodes downstream see a short packet and drop it. The next start
of packet that is written carries the overflow marker, and the node sets
STATUS.OVERFLOW when it reads that word. A start of packet that meets a
full FIFO is dropped with its packet, and the marker waits for the next
one. An overflow is therefore reported only when a later packet passes.

Resets
------

A reset of either side empties both halves of the bridge. The side in reset
asks the other through a handshake, and each pointer is cleared at an edge
of its own clock at which the other side is held, so that no synchronizer
sees it jump. The input side leaves its acknowledge state at the third
``sn_in_clk`` edge after the clk edge that clears the read pointer, so with
a fast ``sn_in_clk`` it runs again before the next clk edge. Every hold of
the clk side carries a sequence bit, and the input side returns it with its
acknowledge, so the clk side never takes the acknowledge of an earlier hold
as the answer to a later one. Packets in flight in the bridge are lost, and
after the handshake the input takes words again from the next start of
packet. The table gives the effect of each reset alone.

=====================  =====================================================
Event                  Effect
=====================  =====================================================
sn_in_rst_n falls      Words sampled from the ``sn_in_clk`` edge after the
                       first edge that samples it low are dropped, together
                       with the rest of the packet then being written. The
                       reset takes effect two ``sn_in_clk`` edges after
                       that first edge. The clk side may pass on words
                       written earlier for three more clk cycles and then
                       stops, and the remaining words are lost. The clk
                       side of the node keeps its state.
sn_in_rst_n rises      The input takes words again at most 8 ``sn_in_clk``
                       cycles plus 6 clk cycles after the first
                       ``sn_in_clk`` edge that samples it high.
rst_n falls            The bridge stops passing words when the node enters
                       reset. Words in the FIFO and words that reach the
                       input while the node is in reset are never forwarded.
rst_n rises            The input takes words again at most 7 ``sn_in_clk``
                       cycles plus 2 clk cycles after the node leaves reset.
=====================  =====================================================

A reset shorter than the other side's synchronizer is stretched by the
handshake, so a pulse of one cycle still empties the FIFO and the bounds
above still hold. A packet that starts before the input takes words again
is dropped whole or carried whole, never in part and never twice, and a
packet that starts in the first cycle after a reset may be dropped.
The first packet that starts after the bound is carried. The clk side sees
at most one short packet per reset. A pending overflow marker, or a marked
start of packet that the reset flushes from the FIFO, is lost, and that
overflow is not reported.

An input reset that takes effect while the handshake of an earlier reset is
ending can make the input side answer the hold of that handshake after the
clk side has dropped it. The input then takes words for a few cycles until
the clk side holds it again, and a second handshake flushes those words.
They belong to packets that start before the input takes words again, which
are dropped whole or carried whole as stated above.

Integration rule
----------------

``sn_in_rst_n`` may be asserted at any time. ``rst_n`` must not be
asserted while the handshake of an earlier reset is still running, unless
``sn_in_rst_n`` is asserted at the same time. The handshake ends at most 8
``sn_in_clk`` cycles plus 9 clk cycles after ``sn_in_rst_n`` rises, and at
most 7 ``sn_in_clk`` cycles plus 5 clk cycles after the node leaves reset.
After resets that overlap, the second handshake of section 11.3 can
follow, and rst_n must also wait for its end. The last handshake ends at
most 8 ``sn_in_clk`` cycles plus 9 clk cycles after the later of the two
releases (the first ``sn_in_clk`` edge that samples sn_in_rst_n high, or
the node leaving reset). Overlapping resets, as at
power-up, may be released in either order. A node reset that breaks this
rule can make the clk side clear its pointer on an acknowledge that the
input side has already withdrawn, while the input side writes.

Protocol model
==============

The packet protocol was model-checked with Murphi before the link and the
bridge were written (``make model``). The model holds a tester, node A, the
bridge, node B and a sink, with packets of every type, broadcast, READ to a
missing node, short packets from an upstream reset and from an overflow at
every word position, a reset of each side of the bridge alone and two
resets in one run. Every synchronizer is a sampler with unbounded delay. It
checks that packets leave in order with nothing added, duplicated or
replayed, that a write commits once and only from a complete packet, that
every complete READ to an existing node gets exactly one response, and that
framing recovers at the next start of packet. A planted commit on the last
data word and a planted read-pointer clear by rst_n are both caught.

The model is cut to keep each run under five minutes: bus width 16 only
(the two-word header of width 8 is not modelled), PACKET_WORDS of 2, a FIFO
of two words and two packets per run. Register values, REFUSED and CAPTURE
are not modelled, and both scan hosts are always enabled. The run with all
packet types detects deadlock as a stuck state instead of checking
liveness.

The model found two cases that the design settles as stated above. A reset
inside the handshake of an earlier reset could make the bridge answer a
stale hold, which the integration rule of section 11.4 excludes. A packet
cut at a bridge has already acted in the nodes before it, which section 5.1
tells the tester to handle. Its writer also settled these points: after its
reset a node and the bridge drop words until the next start of packet, the
words of a packet written before an overflow are passed on, a start of
packet that meets a full FIFO moves the marker to the next one, a reset
discards a pending marker, and nodes skip a reserved packet until the next
start of packet.
