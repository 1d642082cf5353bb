====================================================
Montbretia lockstep and rollback subsystem datasheet
====================================================

.. sectnum::

Design
======

The lockstep and rollback subsystem serves one pair of identical cores.
The main core drives the SoC. The checker core runs the same inputs DELAY
clk cycles later, and the subsystem compares every output of the main
core, delayed by the same DELAY cycles, with the checker's. A mismatch
means a fault in one of the two cores. The subsystem cannot tell which, so
it isolates the outputs, rolls both cores back to the last checkpoint and
lets them run again. A second mismatch before the next good checkpoint, or
a fault in the recovery itself, is fatal: both cores are held in reset and
a complementary alarm pair tells the SoC.

A checkpoint copies the state of both cores through their scan chains. The
cores are stopped at the same point of their instruction stream, every
chain is shifted around its own loop for exactly CHAIN_LENGTH shifts, so
that the state is unchanged at the end, and the main core's scan-out stream
is written into one bank of a two-bank checkpoint store. During the same
shift the two cores' scan-out streams are compared bit by bit, so a
checkpoint also compares the whole state of the pair, including faults
that have not reached an output yet. A restore shifts the good bank into
both cores.

All behaviour in this document is seen at the ports of ``mlb_ls_top``. A
value given here is the one that the tests check. Register names are
written in capitals and fields as REGISTER.FIELD. Cycle t of clk is the
time from one rising edge of clk to the next, and "from cycle t" means that
the value is taken at the rising edge that starts cycle t.

Parameters
==========

The top level takes the parameters below.

==============  ==================================================  ========
Parameter       Range                                               Default
==============  ==================================================  ========
NUM_INPUTS      1 to 1,024 SoC-to-core bits                         64
NUM_OUTPUTS     COMPARE_GROUPS to 1,024 core-to-SoC bits            64
SAFE_OUT        one value per output bit                            all zero
DELAY           1 to 3 clk cycles                                   2
COMPARE_GROUPS  1 to 16                                             8
NUM_CHAINS      0, 1, 2, 4, 8, 16, 32 or 64                         8
CHAIN_LENGTH    2 to 1,024                                          512
SE_SETTLE       1 to 15 clk cycles                                  4
==============  ==================================================  ========

Below, D stands for DELAY, G for COMPARE_GROUPS, NC for NUM_CHAINS, L for
CHAIN_LENGTH and S for SE_SETTLE. Every chain of a core must hold exactly L
scan cells. NC = 0 removes the scan path, the checkpoint store and the
shift logic. Every rollback then restarts both cores from reset, and the
subsystem is a lockstep checker with restart. With NC = 0 the scan ports
keep a width of one, the subsystem drives main_scan_in, checker_scan_in and
both scan enables low, and it ignores the scan-out ports.

The constants below follow from the parameters and are used throughout.

===========  ============================================  ====================
Name         Value                                         Default build
===========  ============================================  ====================
WORDS        ceil(L x NC / 32), store words per bank       128
AW           ceil(log2(WORDS)), 0 for one word             7
R            max(1, NC / 4), CRC bits per clk cycle        2
PAD          WORDS x 32 - L x NC, zero bits of last word   0
POST         max(S, 2)                                     4
===========  ============================================  ====================

Ports
=====

The ports of ``mlb_ls_top`` are listed below. Directions are seen from the
subsystem. Every port is synchronous to clk. A port of the checker core has
the same function as the main core's port of the same name.

===================  ===  ===========  ===================================================
Port                 Dir  Width        Function
===================  ===  ===========  ===================================================
clk                  in   1            clock of the subsystem, the APB port and both cores
rst_n                in   1            reset, active low
psel                 in   1            APB select
penable              in   1            APB enable
pwrite               in   1            APB write
paddr                in   8            APB byte address
pwdata               in   32           APB write data
pstrb                in   4            APB write strobes
pprot                in   3            APB protection, ignored
prdata               out  32           APB read data
pready               out  1            APB ready
pslverr              out  1            APB error
irq                  out  1            interrupt, level, active high
soc_in               in   NUM_INPUTS   SoC inputs of the pair
soc_out              out  NUM_OUTPUTS  outputs of the pair to the SoC
recovery_req         out  1            asks the SoC to close the pair's transactions
recovery_ack         in   1            the SoC has closed the pair's transactions
fault_event          out  1            one-cycle pulse per rollback entry (section 6.4)
alarm_p              out  1            alarm, high in the fatal state
alarm_n              out  1            complement of alarm_p
main_clk             out  1            clk through the main core's clock gate
main_rst_n           out  1            main core reset, active low
main_in              out  NUM_INPUTS   main core inputs, equal to soc_in
main_out             in   NUM_OUTPUTS  main core outputs
main_quiesce_req     out  1            asks the main core to quiesce
main_quiesce_ack     in   1            the main core is quiesced
main_scan_en         out  1            main core scan enable
main_scan_in         out  NC           main core scan-in, one per chain
main_scan_out        in   NC           main core scan-out, one per chain
checker_clk          out  1            clk through the checker core's clock gate
checker_rst_n        out  1            checker core reset
checker_in           out  NUM_INPUTS   checker core inputs
checker_out          in   NUM_OUTPUTS  checker core outputs
checker_quiesce_req  out  1            checker quiesce request
checker_quiesce_ack  in   1            checker quiesce acknowledge
checker_scan_en      out  1            checker core scan enable
checker_scan_in      out  NC           checker core scan-in
checker_scan_out     in   NC           checker core scan-out
===================  ===  ===========  ===================================================

main_in is soc_in through wires, and soc_out is main_out or the hold
register through one two-input multiplexer, so the subsystem adds no
latency to the main core. main_scan_in and checker_scan_in carry defined
values only in the cycles of a shift pulse (section 7.3).

Core requirements
-----------------

Both cores are identical, every flop that holds state is on a scan chain
with a reset value, and every chain has L cells. A core's flops are
clocked by its core clock. Its outputs depend only on its flops and
on its inputs. A core that sees its quiesce request high finishes its
current work, raises its quiesce acknowledge and then keeps its state and
its acknowledge unchanged for as long as the request stays high. It drops
its acknowledge after it sees the request low. The subsystem drops a
quiesce request before the acknowledge only at a rollback entry, after
which the core's state is replaced by a restore or a core reset. Memories inside a core are not
part of a checkpoint (section 10.1).

Stagger
=======

The checker runs exactly D cycles behind the main core. Four signals
reach the main core from the subsystem's registers: its inputs, its run
enable, its reset and its quiesce request. The checker receives the same
four through a shift register of D stages that advances every clk cycle,
in every state and in reset:

* checker_in in cycle t equals soc_in in cycle t - D,
* checker_rst_n and checker_quiesce_req in cycle t equal main_rst_n and
  main_quiesce_req in cycle t - D,
* the checker's run enable in cycle t equals the main core's run enable
  in cycle t - D.

A core's clock gate passes the clk edge that ends cycle t when the core's
run enable or a shift pulse is high in cycle t. The core clocks stop low.
The one exception to the D-cycle stagger is the shift pulse of a
checkpoint or restore, which reaches both cores in the same cycle and only
while both are stopped. Scan enable is also common to both cores:
main_scan_en and checker_scan_en are equal in every cycle.

A second shift register of D stages carries main_out and
main_quiesce_ack, so that in cycle t the compare sees the main core's
values of cycle t - D against the checker's values of cycle t.

Compare
=======

Groups
------

The outputs are split into G contiguous groups. Group g holds the output
bits from floor(g x NUM_OUTPUTS / G) up to floor((g + 1) x NUM_OUTPUTS /
G) - 1. The quiesce acknowledges are compared as one more bit of group
G - 1. In every cycle t the compare takes the exclusive OR of each bit
pair, ORs the bits of each group, and loads the group register at the end
of cycle t with the result ANDed with COMPARE_ON of cycle t. Any set bit
of the group register in cycle t + 1 is a mismatch event, except the bit
of a self-test flip (section 5.3).

Mask windows
------------

COMPARE_ON is high in cycle t when all of the following hold:

* checker_rst_n is high,
* the state is RUN or CKPT_QUIESCE, or the state is CKPT_STOP in one of
  its first D + 1 cycles,
* the main core's run enable has been high in at least D + 1 cycles,
  cycle t included, since the last checkpoint or rollback enabled it
  again, or there has been no checkpoint or rollback since reset.

After a checkpoint or rollback that re-enables the main core in cycle r,
COMPARE_ON is therefore low in cycles r to r + D - 1 and high from r + D.
The compare of cycle r + D sets the main core's outputs of cycle r against
the checker's first outputs after the resume. Each core computes them from
the same checkpointed, restored or reset state, with the same inputs and
scan enable low, so a main output that differs in cycle r is a mismatch
like any other (section 6.4).
The group register is all zero in every cycle whose compare was masked.
A mismatch is thus taken only while the pair runs and in a checkpoint
before its shifting starts, and a mismatch that lasts through a rollback
starts exactly one rollback (L1 in the review table). STATUS.COMPARE_ON
reads COMPARE_ON of the cycle of the read.

Self-test and injection
-----------------------

SELFTEST tests the compare path of every group. Its flips invert the
checker's value of the lowest output bit of a group at the compare. In the
G cycles after the SELFTEST command's access cycle, group 0, 1 and so on up
to G - 1 is flipped in turn, one per cycle, and the group register shows
each flip one cycle later. The bit of the flipped group in the group
register is not a mismatch event. When the last group has been seen,
SELFTEST_RESULT is loaded with one bit per group that fired and
STATUS.SELFTEST_BUSY falls. The load happens in the cycle 2 + G cycles
after the command's access cycle, STATUS.SELFTEST_BUSY is high in the
G + 1 cycles between, and EVENTS.SELFTEST_FAIL is set in the cycle of the
load if any group did not fire.

A real mismatch in any group other than the flipped one during a
self-test is a mismatch event as usual. It ends the self-test in the cycle
of the rollback entry without loading SELFTEST_RESULT or setting
SELFTEST_FAIL, and STATUS.SELFTEST_BUSY is low from the next cycle. A real
difference in the flipped group during its one flip cycle is missed in
that cycle, because the group's bit is taken as the flip's. A real
difference in the flipped bit itself cancels the flip, so the group does
not fire and the self-test reports it as failed. A difference that lasts
longer is seen in the next cycle.

The flip made in the cycle of a rollback entry still sets its bit in the
group register one cycle later. The self-test has ended by then, so that
bit is not excluded. It has no effect, because the state is then
RB_WAIT_LOW or FATAL, where no mismatch event is taken.

INJECT with group g flips the lowest output bit of group g in the cycle
after the command's access cycle, and the set group bit in the cycle after
that is a mismatch event like any other, with isolation, rollback, counts
and interrupts. Software uses it to exercise the whole recovery path.

Isolation and the hold register
-------------------------------

soc_out is main_out while ISOLATE is low and the hold register while it is
high. While ISOLATE is low the hold register loads main_out every cycle.
While ISOLATE is high it keeps its value, except that it loads SAFE_OUT at
a rollback entry, in reset and at the entry to the fatal state. ISOLATE is
high in reset and low from the second cycle after it (section 9).

A checkpoint stops the main core, and ISOLATE rises one cycle after the
main core's run enable falls, so the hold register holds main_out of the
first stopped cycle and soc_out does not change during the checkpoint.
At a rollback entry in cycle e, soc_out is SAFE_OUT from cycle e + 1.
ISOLATE falls in the cycle in which the main core resumes, the first RUN
cycle after a checkpoint or rollback.

Sequences
=========

States
------

STATUS.STATE shows the state of the sequencer. The codes are listed below.

====  ================  ======================================================
Code  State             Meaning
====  ================  ======================================================
0     RUN               the pair runs, the compare is live
1     CKPT_QUIESCE      quiesce request raised, waiting for the acknowledge
2     CKPT_STOP         main core stopped, the checker catches up
3     CKPT_SHIFT        scan enable, settle, shifts, settle
4     RB_WAIT_LOW       rollback, waiting for recovery_ack low
5     RB_WAIT_HIGH      rollback, recovery_req high, waiting for recovery_ack
6     RB_RESTORE        rollback, restoring the current bank
7     RB_CORE_RESET     rollback, both cores in reset with their clocks
8     RB_RELEASE        rollback, recovery_req low, waiting for recovery_ack low
15    FATAL             both cores in reset, alarm raised
====  ================  ======================================================

Every other code is unused.

Run
---

In RUN the main core's run enable is high, main_rst_n is high and
main_quiesce_req is low. The interval timer counts the cycles spent in RUN
since RUN was last entered and saturates at 2^24 - 1. The timer is due
when CKPT_INTERVAL is not zero and the timer is at least CKPT_INTERVAL.
The timer is zero in the first RUN cycle, so with nothing else waiting the
quiesce request of a timer checkpoint rises CKPT_INTERVAL + 1 cycles after
RUN is entered. A checkpoint is pending from the cycle after an accepted
CKPT command until the checkpoint starts or a rollback starts, so its
quiesce request rises two cycles after the access at the earliest.

A checkpoint starts at the end of a RUN cycle t in which the timer is due
or a checkpoint is pending, main_quiesce_ack is low, no self-test is
running, no SELFTEST command is accepted in cycle t and no mismatch event
is taken in cycle t. A self-test runs while STATUS.SELFTEST_BUSY is high,
so a checkpoint can start at the end of the cycle in which SELFTEST_RESULT
shows the result. With NC = 0 no checkpoint ever starts.

Checkpoint
----------

Let the checkpoint start at the end of cycle q - 1. Let a be the first
cycle in which main_quiesce_ack is high, from cycle q on. The sequence is:

=================================  ============================================================
Cycle                              Action
=================================  ============================================================
q                                  CKPT_QUIESCE, main_quiesce_req high
q to a                             waiting for the acknowledge
a + 1                              CKPT_STOP, main core's run enable low
a + 2                              ISOLATE high
a + D + 1                          checker's run enable low
a + D + 3                          CKPT_SHIFT, scan enable high to both cores
a + D + 3 + S + 4k + 3             shift pulse k to both cores, k from 0 to L - 1
a + D + 3 + S + 4L                 scan enable low
c = a + D + 3 + S + 4L + POST      last cycle of CKPT_SHIFT, the result is decided
c + 1                              RUN: commit, main_quiesce_req low, main core's run enable high,
                                   ISOLATE low
=================================  ============================================================

If no acknowledge has been seen in cycles q to q + QUIESCE_TIMEOUT,
EVENTS.CKPT_LATE is set at the end of cycle q + QUIESCE_TIMEOUT and the
wait goes on. It is set also when a mismatch event is taken in that cycle. The checker's quiesce
request and run enable follow through the stagger, so the checker stops D
cycles after the main core at the same point of its stream.

During CKPT_SHIFT each core's scan-in is its own scan-out, so every chain
rotates L times and ends with its original contents. The main core's
scan-out stream is written to the bank that is not current, the two
cores' scan-out streams are compared bit by bit, and the CRC of section
7.4 is accumulated. A core's scan-out is sampled in the cycle three cycles
before each shift pulse.

In cycle c the subsystem decides. If the two streams were equal, at c + 1
the written bank becomes current and valid, its CRC becomes the stored CRC,
CKPT_COUNT increments, the rollbacks-since-checkpoint count clears,
EVENTS.CKPT_DONE is set and the state is RUN. The main core resumes with
its quiesce request low at its first edge, and the checker follows D
cycles later. If the streams differed, cycle c is a rollback entry
(section 6.4) with EVENTS.CKPT_DIFF set at c + 1, the written bank is not
made current, and the rollback restores the current bank if it is valid.

The checkpoint time, from the main core's acknowledge (cycle a) to its run
enable (cycle c + 1), is 4L + S + POST + D + 4 cycles. That is at most
4L + 2S + D + 5, within the plan's 4L + 2S + 2D + 16 in every build. For
the default build it is 2,062 cycles against 2,076, and for NC = 1, L = 33,
S = 4 and D = 2 it is 146 cycles against 160.

A mismatch event during CKPT_QUIESCE or CKPT_STOP is a rollback entry as
in RUN. No mismatch event is taken in CKPT_SHIFT. A checkpoint that is cut
short by a mismatch, a state difference or a reset never changes the
current bank, its valid bit or the stored CRC.

Rollback entry
--------------

A rollback entry happens in cycle e when a mismatch event is taken in RUN,
CKPT_QUIESCE or CKPT_STOP, or when a checkpoint finds a state difference
(e = c). At e + 1:

* the main core's run enable is low and main_quiesce_req is low, unless
  the entry is fatal, in which case the FATAL outputs of section 6.6 hold
  from e + 1,
* ISOLATE is high and the hold register holds SAFE_OUT,
* fault_event is high for this one cycle,
* MISMATCH_COUNT increments, and FIRST_MISMATCH loads the group register
  of cycle e if it was zero. The group register is zero in the cycle of a
  state difference, so a state difference leaves FIRST_MISMATCH as it was,
* a pending checkpoint and a running self-test are dropped,
* the state is FATAL with cause LIMIT if the rollbacks-since-checkpoint
  count in cycle e is at least ROLLBACK_LIMIT, else RB_WAIT_LOW. A
  ROLLBACK_LIMIT of zero makes every entry fatal.

For a mismatch whose first differing main output is in cycle t0, the
compare sees it in t0 + D, the mismatch event is in e = t0 + D + 1, and
fault_event, SAFE_OUT on soc_out, the stopped main core and, where the
limit is reached, the alarm all appear in cycle t0 + D + 2. Where the
entry is not fatal, the main core's last clock edge ends cycle t0 + D + 1
and the checker's ends cycle t0 + 2D + 1.

Rollback
--------

Each of the three waits below starts its own count at zero in its first
cycle. In a wait cycle the condition is checked first. If it does not
hold and the count equals RECOVERY_TIMEOUT, the next cycle is FATAL with
cause TIMEOUT, otherwise the count increments.

1. RB_WAIT_LOW, from e + 1: waits for recovery_ack low. Seen in cycle x,
   recovery_req is high from x + 1 and the state is RB_WAIT_HIGH.
2. RB_WAIT_HIGH: waits for recovery_ack high. Let h be the first cycle
   with recovery_ack high, and s the first cycle in which neither core's
   run enable is high (D cycles after the main core's run enable fell).
   The count runs only in cycles with recovery_ack low. The recovery
   starts in cycle y = max(h, s) + 1.
3. With a valid current bank, RB_RESTORE from y: scan enable is high
   from y, the shift pulses are in cycles y + S + 4k + 3 for k from 0 to
   L - 1, both cores' scan-in carry the store's data, scan enable is low
   from y + S + 4L, and in cycle c = y + S + 4L + POST the CRC recomputed
   over the words read is compared with the stored CRC. A difference makes
   c + 1 FATAL with cause CRC, else RB_RELEASE from c + 1. recovery_req
   stays high in RB_RESTORE.
4. Without a valid bank (before the first checkpoint, after a reset, or
   with NC = 0), RB_CORE_RESET from y: main_rst_n is low and the main core's
   run enable is high in cycles y to y + 3, and RB_RELEASE from y + 4 with
   main_rst_n high and the run enable low, so that the main core stops in
   its reset state. The checker sees the same D cycles later (L2 in the
   review table). recovery_req stays high in RB_CORE_RESET.
5. RB_RELEASE: recovery_req is low and the wait is for recovery_ack low.
   Seen in cycle l, at l + 1 the state is RUN, the main core's run enable
   is high, ISOLATE is low, ROLLBACK_COUNT and the rollbacks-since-checkpoint
   count increment and EVENTS.ROLLBACK_DONE is set.

The rollback time from the mismatch event (cycle e) to the main core's run
enable (cycle l + 1), without the SoC's acknowledge waits (x = e + 1,
h = x + 1, l = c + 1), is 4L + S + POST + D + 4 cycles, as for a
checkpoint. That is within the plan's 4L + 2S + 2D + 24 in every build,
and for the default build it is 2,062 cycles against 2,084.

A restored core holds the state of its checkpoint, which was taken while
it was quiesced, and both cores resume with their quiesce request low.
After a rollback by core reset both cores resume from their reset state.
After the entry, the first mismatch event can be taken in cycle l + D + 2,
from the compare of cycle l + D + 1.

Fatal state
-----------

In FATAL the main core's run enable is high and main_rst_n is low, so both
cores are held in reset with their clocks running (the checker D cycles
later). ISOLATE is high with SAFE_OUT in the hold register, recovery_req,
scan enable and main_quiesce_req are low, and the alarm pair shows the
fatal code. STATUS.FATAL_CAUSE names the cause and EVENTS.FATAL is set in
the first FATAL cycle. fault_event pulses at an entry to FATAL with cause
LIMIT, which is a rollback entry, and stays low at an entry with cause
TIMEOUT or CRC. Only rst_n leaves FATAL.

The alarm pair has two codes, shown below. Every other combination means
a broken alarm wire.

=======  =======  ==========================================
alarm_p  alarm_n  Meaning
=======  =======  ==========================================
0        1        no fatal fault
1        0        fatal, the pair is held in reset
=======  =======  ==========================================

Both alarm outputs come from their own flops. They show the fatal code
from the first FATAL cycle.

Checkpoint store
================

Layout
------

The store holds two banks of WORDS words of 32 bits in a one-port RAM of
2 x 2^AW words, and bank b starts at word address b x 2^AW. Bit i of a
bank's stream, with i = k x NC + n for shift k and chain n, is bit i mod 32
of word floor(i / 32). Bit k x NC + n is the value of main_scan_out[n]
sampled before shift pulse k, and is the value given to scan-in n of both
cores at shift pulse k of a restore. The PAD bits above L x NC in the last
word are written as zero and are not part of the CRC, and a restore reads
them and drops them (L3 in the review table).

The store keeps the current bank, a valid bit for it and the stored CRC.
After reset no bank is valid and the current bank is 0. A checkpoint
writes the bank that is not current. Only a committed checkpoint makes it
current and valid. The current bank is never written.

Accesses
--------

The store sees at most one access per clk cycle. A checkpoint writes WORDS
words in address order and a restore reads WORDS words in address order,
from word 0 of the bank. A shift starts only after the decision cycle of
the one before it or after a reset, so the accesses of two shifts never
interleave.
Let t_k be the cycle three cycles before shift pulse k. In a checkpoint a
word is written in the cycle after the sampling of its last slice, t_k + 1.
This holds for the last word too, whose PAD bits are written as zero. In a
restore a word is read in the cycle t_k of its first slice. With NC = 64 a
slice is two words: words 2k and 2k + 1 are written in t_k + 1 and
t_k + 2, and read in t_k and t_k + 1.

Shift pulses
------------

A shift pulse is a clock pulse to both cores with scan enable high. Shift
pulse k comes at the clock edge that ends the cycle named in section 6.3
or 6.5, one every four clk cycles. main_scan_in and checker_scan_in are
valid in that cycle and keep their value in the cycle after it, which gives
the delayed core clocks their hold margin. S cycles of scan enable precede the first pulse,
and at least S cycles follow the last one before the core runs again.

CRC
---

The CRC is CRC-32 with the reflected polynomial 0xEDB88320 and the
register preset to all ones, without final inversion, taken over the
L x NC bits of the stream in order from bit 0. The pad bits are not part of
it. For one bit b the register r becomes (r >> 1) xor 0xEDB88320 when
(r xor b) is odd, and r >> 1 otherwise. Where PAD is zero the stored value
is therefore the one's complement of the IEEE 802.3 CRC-32 of the bank's
words written as little-endian bytes. The register takes R bits per clk
cycle. A restore takes its CRC over the same L x NC bits of the words as
read.

Registers
=========

The APB port has no wait states outside reset. Every register is 32 bits
wide. Unused bits read zero. Access types are RW (read and write), RO
(read only), WO (write only, reads zero) and W1C (write one to clear).

Register map
------------

The register map is listed below, with byte addresses.

=======  ================  =======  ===========  ==========================
Address  Name              Access   Reset        Write refused while
=======  ================  =======  ===========  ==========================
0x00     ID                RO       0x4D4C5301   always
0x04     CONFIG            RO       build        always
0x08     CTRL              RW       0x00000001   checkpoint or rollback
0x0C     CKPT_INTERVAL     RW       0            checkpoint or rollback
0x10     QUIESCE_TIMEOUT   RW       0x000003FF   checkpoint or rollback
0x14     RECOVERY_TIMEOUT  RW       0x000003FF   checkpoint or rollback
0x18     COMMAND           WO       0            see section 8.3
0x1C     STATUS            RO       see below    always
0x20     EVENTS            W1C      0            never
0x24     FIRST_MISMATCH    W1C      0            never
0x28     SELFTEST_RESULT   RO       0            always
0x2C     CKPT_COUNT        RO       0            always
0x30     ROLLBACK_COUNT    RO       0            always
0x34     MISMATCH_COUNT    RO       0            always
=======  ================  =======  ===========  ==========================

"Checkpoint or rollback" means every state other than RUN and FATAL.

Fields
------

The fields of each register are listed below.

================  =======  =====================================================
Register          Bits     Field
================  =======  =====================================================
ID                31:8     BLOCK, 0x4D4C53
ID                7:4      MAJOR release, 0
ID                3:0      MINOR release, 1
CONFIG            1:0      DELAY
CONFIG            7:4      COMPARE_GROUPS - 1
CONFIG            14:8     NUM_CHAINS
CONFIG            26:16    CHAIN_LENGTH
CONFIG            31:28    SE_SETTLE
CTRL              3:0      ROLLBACK_LIMIT, reset 1
CTRL              13:8     IRQ_ENABLE, one bit per EVENTS bit, reset 0
CKPT_INTERVAL     23:0     clk cycles of RUN between checkpoints, 0 for off
QUIESCE_TIMEOUT   15:0     cycles before EVENTS.CKPT_LATE
RECOVERY_TIMEOUT  15:0     cycles of each recovery_ack wait before FATAL
COMMAND           0        CKPT
COMMAND           1        SELFTEST
COMMAND           2        INJECT
COMMAND           3        CLEAR_ROLLBACKS
COMMAND           11:8     GROUP, for INJECT
STATUS            3:0      STATE, section 6.1
STATUS            4        BANK_VALID, the current bank holds a checkpoint
STATUS            5        BANK_CURRENT, the current bank
STATUS            9:8      FATAL_CAUSE, 0 none, 1 LIMIT, 2 TIMEOUT, 3 CRC
STATUS            12       SELFTEST_BUSY
STATUS            13       CKPT_PENDING
STATUS            14       COMPARE_ON
STATUS            19:16    ROLLBACKS, rollbacks since the last checkpoint
EVENTS            0        CKPT_DONE
EVENTS            1        CKPT_DIFF, a checkpoint found a state difference
EVENTS            2        CKPT_LATE, a quiesce wait passed QUIESCE_TIMEOUT
EVENTS            3        ROLLBACK_DONE
EVENTS            4        SELFTEST_FAIL
EVENTS            5        FATAL
FIRST_MISMATCH    G-1:0    group register at the first mismatch event
SELFTEST_RESULT   G-1:0    groups that fired in the last complete self-test
CKPT_COUNT        15:0     committed checkpoints, saturating
ROLLBACK_COUNT    15:0     completed rollbacks, saturating
MISMATCH_COUNT    15:0     mismatch events and state differences, saturating
================  =======  =====================================================

The reset value of STATUS is 0 in every field. With NC = 0, CKPT_INTERVAL
reads zero and ignores writes, which are refused only in the states of the
register map, and STATUS.BANK_VALID stays low.
STATUS.ROLLBACKS saturates at 15. FIRST_MISMATCH loads only while it is
zero, so it keeps the first vector until software clears it. A write that
clears FIRST_MISMATCH in the cycle of a mismatch event clears first, and
the register then loads the group register. During a self-test
FIRST_MISMATCH also holds the flipped group's bit when that flip shows in
the group register in the cycle of the mismatch event. irq is high while
any EVENTS bit is set whose IRQ_ENABLE bit is set.

Access rules
------------

A transfer completes in its access phase (psel and penable high), and a
write takes effect at the clock edge that ends it. pslverr is high in the
access phase of a refused transfer and is defined only in an access phase, and a refused transfer changes
nothing. A transfer is refused when:

* the address is not in the register map or is not a multiple of four,
* it writes a register that is RO, or a register whose write is refused in
  the current state,
* it writes with pstrb other than 0xF,
* it writes COMMAND with other than exactly one of bits 3:0 set,
* it writes a command that cannot start, as listed below.

A read of COMMAND returns zero and is not refused. A refused read returns
zero.

================  ===========================================================
Command           Refused unless, in the access cycle
================  ===========================================================
CKPT              the state is RUN and NC is not zero
SELFTEST          the state is RUN, COMPARE_ON is high and
                  STATUS.SELFTEST_BUSY is low
INJECT            as SELFTEST, and GROUP is below G
CLEAR_ROLLBACKS   the state is RUN
================  ===========================================================

A CKPT command that is accepted while a checkpoint is already pending
changes nothing. CLEAR_ROLLBACKS clears the rollbacks-since-checkpoint
count at the end of its access cycle.

Commands, timer and mismatch in one cycle
-----------------------------------------

Where several requests meet in one cycle t, the outcome is:

* A mismatch event in cycle t wins over everything. A command accepted in
  cycle t has no effect, the timer does not start a checkpoint, and a
  CKPT command accepted in t leaves no pending checkpoint.
* A SELFTEST command accepted in cycle t starts its self-test, and a
  checkpoint that is due or pending in t waits for the self-test to end.
* A CKPT command and a due timer in one cycle start one checkpoint.
* An INJECT command accepted in cycle t flips in t + 1. If a checkpoint
  starts at the end of t, the injected mismatch is taken in CKPT_QUIESCE
  or CKPT_STOP.
* A write to EVENTS in the cycle in which the same bit is set leaves the
  bit set.
* A CTRL write accepted in the cycle of a mismatch event takes effect at
  the end of that cycle, so the rollback entry is decided by the
  ROLLBACK_LIMIT in force before the write.

Reset
=====

rst_n passes through two flops, and the subsystem is in reset from the
second rising clk edge at which rst_n is sampled low until the second
rising edge at which it is sampled high. Let R be the first cycle after
the reset. rst_n has the same effect in every state, including FATAL and
the middle of a checkpoint or rollback. pready and irq are low in every
cycle in reset. The other outputs still follow normal operation in the first cycle
in reset, because the reset reaches their flops at the end of that cycle,
and show the values below from the second:

* main_rst_n is low and the main core's run enable is high, so the main
  core is reset with its clock running. The checker's reset and run enable
  come through its line and follow D cycles later,
* scan enable, main_quiesce_req, recovery_req, fault_event and pslverr
  are low, alarm_p is low and alarm_n is high,
* ISOLATE is high and soc_out is SAFE_OUT,
* every register takes its reset value, both banks are invalid, and the
  interval timer, the counts and the self-test clear,
* a transfer started during reset waits, because pready is low.

In cycle R the state is RUN, pready is high and a waiting transfer
completes against the reset values. main_rst_n is high and ISOLATE low
from R + 1, and checker_rst_n follows in R + 1 + D. COMPARE_ON is low
until checker_rst_n is high, so a SELFTEST or INJECT command in cycle R
is refused (L5 in the review table). rst_n must be low for at least 8 clk
cycles. Before the first reset has passed the two flops the outputs are
undefined.

Integration
===========

Rules
-----

The integrator of the pair must observe the rules below.

* Memories inside a core are not checkpointed. A core whose correct
  state depends on a memory must keep that memory outside the pair, or
  the software must treat it as lost at a rollback.
* A rollback does not undo what the main core did outside its flops
  after the checkpoint: memory writes, I/O and transactions that the SoC
  completed. Software takes checkpoints (CKPT command) at points from
  which its work can be repeated, and reads ROLLBACK_COUNT, EVENTS and
  STATUS.BANK_CURRENT to learn which checkpoint was restored.
* recovery_req and recovery_ack are a four-phase handshake. The SoC raises
  recovery_ack once the pair's outstanding transactions are closed and
  keeps the pair's port closed until it drops recovery_ack after
  recovery_req falls. recovery_ack must be low when it is not answering a
  request, or the rollback waits in RB_WAIT_LOW.
* The cores follow the quiesce rule of section 3.1.
* soc_in must be the same inputs for both cores. The SoC must replay its
  input stream from the restored checkpoint after a rollback, because
  the restored cores expect it.

Checked properties
------------------

Bound checkers assert the stagger (the checker's enable, reset, quiesce
request and inputs equal the main core's D cycles earlier), that soc_out
is main_out or the hold register and SAFE_OUT from every rollback entry on,
the quiesce and recovery handshakes, that the current bank is never
written, that a checkpoint is decided exactly 4L + S + POST + D + 3 cycles
after the acknowledge, that each shift accesses the words of its bank in
address order from word 0, and that the alarm outputs are always
complementary.
