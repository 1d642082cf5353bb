=====================================
Montbretia-LBIST interface datasheet
=====================================

.. sectnum::

Design
======

Montbretia-LBIST is an at-speed logic BIST controller inside an IEEE 1500
wrapper. One instance sits beside each core. A pseudo-random pattern
generator (PRPG) loads the core's scan chains through a phase shifter, a
launch-on-capture pair of functional-clock pulses tests the core, and the
unloaded responses are X-masked, compacted onto 32 lines and folded into a
32-bit multiple-input signature register (MISR). At the end of every pattern
window the MISR is compared on chip with a stored signature. Software or a
tester starts a run through APB or through the 1500 register access and
reads the verdict.

All behaviour in this document is seen at the ports of ``mlb_top``. A value
given here is the one that tests check.

Parameters and build options
============================

The top level takes the parameters below. The three build options are
independent of each other.

=================  ==========================================  ==========
Parameter          Range                                       Default
=================  ==========================================  ==========
NUM_CHAINS         8 to 64, a multiple of 8                    32
MAX_CHAIN_LENGTH   2 to 1,024                                  1,024
NUM_FUNC_IN        1 to 256 (at least 8 with PAR_PORT_EN)      32
NUM_FUNC_OUT       1 to 256 (at least 8 with PAR_PORT_EN)      32
SAFE_IN            one bit per input cell                      all zero
SAFE_OUT           one bit per output cell                     all zero
PAR_PORT_EN        0 or 1, parallel WBR configuration          1
WINDOW_SIG_EN      0 or 1, 16-entry window signature ring      1
EDT_EN             0 or 1, production-scan decompressor        1
=================  ==========================================  ==========

With PAR_PORT_EN the sum NUM_FUNC_IN + NUM_FUNC_OUT must be a multiple of 8.
A build option that is off removes its logic. Its outputs are driven low and
its inputs are ignored. WPI and WPO are present in every build.

Ports
=====

The ports of ``mlb_top`` are listed below. Directions are seen from the
controller.

==================  =====  ============  ===========================================
Port                Dir    Width         Function
==================  =====  ============  ===========================================
clk                 in     1             functional and capture clock, also PCLK
rst_n               in     1             clk-domain reset, active low, also PRESETn
WRCK                in     1             1500 wrapper clock, asynchronous to clk
WRSTN               in     1             1500 wrapper reset, active low
SelectWIR           in     1             selects the WIR
ShiftWR             in     1             shift the selected register
CaptureWR           in     1             capture into the selected register
UpdateWR            in     1             update from the selected register
WSI                 in     1             serial data in
WSO                 out    1             serial data out
WPI                 in     8             parallel data in
WPO                 out    8             parallel data out
PSEL                in     1             APB select
PENABLE             in     1             APB enable
PWRITE              in     1             APB write
PADDR               in     8             APB byte address
PWDATA              in     32            APB write data
PSTRB               in     4             APB write strobes
PPROT               in     3             APB protection, ignored
PREADY              out    1             APB ready
PRDATA              out    32            APB read data
PSLVERR             out    1             APB error
irq                 out    1             interrupt, level, active high
quiesce_req         out    1             asks the core to stop functional traffic
quiesce_ack         in     1             core has stopped, asynchronous
core_reset_req      out    1             asks the SoC to hold the core in reset
core_reset_ack      in     1             core is in reset, asynchronous
core_clk            out    1             gated clk to the core
core_scan_en        out    1             scan enable to the core
core_scan_in        out    NUM_CHAINS    scan chain heads
core_scan_out       in     NUM_CHAINS    scan chain tails
soc_func_in         in     NUM_FUNC_IN   functional inputs from the SoC
core_func_in        out    NUM_FUNC_IN   functional inputs to the core
core_func_out       in     NUM_FUNC_OUT  functional outputs from the core
soc_func_out        out    NUM_FUNC_OUT  functional outputs to the SoC
lbist_pass          out    1             last run passed
lbist_fail          out    1             last run failed
==================  =====  ============  ===========================================

Clocks and resets
=================

Clock domains
-------------

``clk`` runs at 320 MHz in the reference flow. ``core_clk`` is ``clk``
through an integrated clock gate and belongs to the same domain. A
``core_clk`` pulse at a clk edge means that ``core_clk`` rises together with
that edge. ``WRCK`` runs at up to 50 MHz and is asynchronous to ``clk``. It
may stop at any time, and it may never have run since power-up.

Every signal that crosses between WRCK and clk is a level. The
register-access request and acknowledge pass two-flop synchronizers and
each holds until the other side has answered. The read data and error bit
hold from the acknowledge until the next request and are sampled without a
synchronizer once the acknowledge has been seen. The instruction decodes
(inward EXTEST and the isolating bypass) pass two-flop synchronizers and
hold while their instruction is active. The crossings therefore need no
least clk frequency and work at any ratio of clk to WRCK. A slower clk only keeps a register access busy for longer, and the
WRSTN rule of section 4.2 is given in cycles of both clocks.

The WRCK-domain inputs are sampled at the rising edge of WRCK. WSO changes
after a rising edge of WRCK or a change of SelectWIR, and otherwise holds
until the next rising edge.

Reset of one domain
-------------------

``rst_n`` is synchronized to clk inside the block and takes effect two clk
cycles after it changes. ``WRSTN`` is synchronous to WRCK, and in addition
it clears the WIR, the wrapper mode and the register-access request without any WRCK
edge. WRSTN must be low at power-up.

The table gives the effect of each reset alone.

==========  ====================================================================
Reset       Effect
==========  ====================================================================
rst_n       A run ends at once. The wrapper stays isolated, because isolate
            has reset value one. A high core_reset_req stays high, and a low
            one rises once core_reset_ack is low. core_clk runs free,
            also under inward EXTEST until the release below has ended
            (section 5.3). core_scan_en is low, quiesce_req, lbist_pass,
            lbist_fail and irq are low, and every register takes its reset
            value. PREADY is low while the synchronized reset is active and
            in the first clk cycle after it ends. After reset the controller
            raises core_reset_req if it is still low, waits for core_reset_ack
            high, releases the isolation, drops core_reset_req, and waits for
            core_reset_ack low and then for quiesce_ack low. Until the
            release has ended STATUS.BUSY reads one and START is refused. A
            1500 register access that was raised before or during the reset
            completes with the error bit and is not executed.
WRSTN       The WIR returns to bypass, WBY and RACC clear and the
            register-access request drops. The WBR shift and update stages
            keep their contents, which reach no functional output until a
            test instruction is loaded. The wrapper becomes transparent
            unless a run isolates it. A run in progress continues. A
            register access that WRSTN withdraws is executed whole or not at
            all.
==========  ====================================================================

In reset and in the release, ``core_reset_req`` rises only while
``core_reset_ack`` is low, at the earliest two clk cycles after it falls.
The release takes core_reset_ack only while core_reset_req is high, so an
acknowledge that is still high from a request that fell before the reset
is not taken. At power-up core_reset_ack must be low or follow
core_reset_req. In four-state simulation core_reset_req is known once
core_reset_ack has been low for three clk cycles of the synchronized reset.

An APB transfer that starts in the first cycle after rst_n rises is held by
PREADY low until the synchronized reset ends, and then completes against
the reset values. A 1500 instruction shifted in the first WRCK cycles after
WRSTN rises takes effect normally.

WRSTN withdraws a register-access request without waiting for the clk side.
The access is executed if WRSTN falls more than one clk period after its
UpdateWR edge, and an executed access keeps its effect. If WRSTN falls
earlier, the access may or may not be executed, and RACC keeps no record of
which because WRSTN clears it. At the rated clocks an access is therefore
executed whenever WRSTN is launched from a later WRCK edge than its UpdateWR
edge. The clk side acknowledges every request that it has seen, even after
WRSTN has withdrawn it. This acknowledge drops within five clk cycles after
WRSTN falls, and the next access must therefore be updated at least five clk
cycles and two WRCK cycles after WRSTN falls. At the rated clocks the WIR
load that WRSTN makes necessary takes longer than that.

Integration rules
-----------------

The SoC must not assert ``rst_n`` from ``core_reset_req``, or the verdict of
the run would be lost. It must answer ``core_reset_req`` after every rst_n,
or the block stays busy. The wrapper test instructions (EXTEST and the
isolating bypass) switch the functional path when they are updated, so they
must be entered with the core idle. The block does not quiesce the core for
them.

IEEE 1500 wrapper
=================

The wrapper follows the structure of the IEEE 1500 summary (section
3.7.1): a wrapper instruction register (WIR), a one-bit bypass register
(WBY) and a wrapper boundary register (WBR) of one cell per functional input
and output, in serial and parallel configurations. Opcodes and the private
data register are our own.

WIR operation
-------------

The WIR is 4 bits. With SelectWIR high, CaptureWR loads ``0001`` into the
shift stage, ShiftWR shifts WSI into bit 3 with bit 0 on WSO, and UpdateWR
decodes the shift stage into the active instruction at that WRCK edge. With
SelectWIR low, the same controls act on the data register that the active
instruction selects. If more than one of CaptureWR, ShiftWR and UpdateWR is
high at an edge, capture takes precedence over shift and shift over update.

The active instruction changes only at an UpdateWR edge with SelectWIR high.
SelectWIR falling in mid-shift leaves the active instruction unchanged and
switches only the shift path. Every mode select is held in its own flop,
loaded at the WIR update, so no decode glitch reaches a functional output or
the clk domain. WRSTN low clears these flops without a WRCK edge.

The instructions are listed below. Any other opcode decodes as WS_BYPASS.

======  ==================  ==========  ===================================
Opcode  Instruction         Register    Functional path
======  ==================  ==========  ===================================
0x0     WS_BYPASS           WBY         transparent
0x1     WS_PRELOAD          WBR serial  transparent
0x2     WS_EXTEST_IN        WBR serial  input cells drive the update stage
0x3     WP_EXTEST_IN        WBR par.    input cells drive the update stage
0x4     WS_EXTEST_OUT       WBR serial  output cells drive the update stage
0x5     WP_EXTEST_OUT       WBR par.    output cells drive the update stage
0x8     WS_REG_ACCESS       RACC        transparent
0x9     WS_ISOLATE_BYPASS   WBY         cells drive SAFE_IN and SAFE_OUT
======  ==================  ==========  ===================================

WSO shows WIR bit 0 while SelectWIR is high. Otherwise it shows bit 0 of the
selected register: WBY, the serial WBR tail or RACC bit 0. Under the
parallel instructions WSO shows WBY. WBY captures zero.

Boundary register
-----------------

The serial chain runs from WSI through input cells 0 to NUM_FUNC_IN-1 and
then output cells 0 to NUM_FUNC_OUT-1 to WSO. Shift moves each cell's value
one cell towards WSO. Capture loads every cell from its functional input
(CFI): input cells capture ``soc_func_in`` and output cells capture
``core_func_out``. Update copies each shift-stage value into its update
stage in the high phase of WRCK that follows the UpdateWR edge, so an
EXTEST output changes after that rising edge and is stable by the falling
edge. The update stage holds during shift and capture. Capture and shift
never act together in the WBR, because capture takes precedence.

In the parallel configuration the serial order is cut into 8 segments of
(NUM_FUNC_IN + NUM_FUNC_OUT)/8 cells. Segment k takes WPI[k] at its head and
drives WPO[k] from its tail. WPO is zero when no parallel instruction is
active and no production-scan session runs. Without PAR_PORT_EN the
parallel instructions decode as bypass.

Functional path
---------------

Each cell drives its functional output (CFO) from the first row that holds,
as given below. ``isolate`` is set by the clk domain during a run and after
rst_n (section 7). ``run_bits`` are PRPG bits defined in section 8.

=========================  ============================  =========================
Condition                  Input cell i (core_func_in)   Output cell j (soc_func_out)
=========================  ============================  =========================
isolate                    run_bits[i]                   SAFE_OUT[j]
WS_ISOLATE_BYPASS          SAFE_IN[i]                    SAFE_OUT[j]
inward EXTEST (0x2, 0x3)   update stage                  core_func_out[j]
outward EXTEST (0x4, 0x5)  soc_func_in[i]                update stage
otherwise                  soc_func_in[i]                core_func_out[j]
=========================  ============================  =========================

While an inward EXTEST instruction is active and the controller is idle,
the clk domain stops ``core_clk`` through a synchronizer, so the core is
static while its inputs are driven and its outputs captured. A run and the
release after rst_n need the core to answer their handshakes, so core_clk
runs free through them as in section 7. The timing is given below.

=================================  ===========================================
Event                              core_clk under inward EXTEST
=================================  ===========================================
START passes the check             first pulse at the clk edge after the one
                                   at which quiesce_req rises
run ends                           last pulse at the clk edge at which
                                   STATUS.DONE is set
rst_n                              runs free from the reset, last pulse at the
                                   clk edge at which STATUS.BUSY falls
START refused                      no pulse
=================================  ===========================================

Register access over 1500
-------------------------

WS_REG_ACCESS selects RACC, a 39-bit shift register that reaches every
register of section 6. Bit 0 is nearest WSO, and bits enter at bit 38. The
frame fields are given below.

=======  =========================  ==========================================
Bits     Shifted-in frame           Captured status
=======  =========================  ==========================================
31:0     write data                 read data when done, otherwise zero
37:32    word address (PADDR/4)     bit 32 busy, 33 done, 34 error, 35 overrun
38       write (1) or read (0)      zero
=======  =========================  ==========================================

UpdateWR copies the frame into a request stage and raises a four-phase
request into the clk domain, but only when no request is in flight (busy
low). It also clears done, error and overrun. An UpdateWR while busy is
ignored and sets overrun. The clk side executes the access exactly as an
APB access to the same address, stores the read data and the error bit, and
then acknowledges. ``done`` rises when the synchronized acknowledge is seen,
and ``busy`` falls once the acknowledge has dropped again. The read data
and error bit are stable from the time done is seen until the next accepted
update. The read data of a write access, and of a request refused at
reset exit, is not defined. The clk side executes a request only on a rising request that it
has seen low since its own reset. A request that is already high when
rst_n ends is acknowledged with the error bit and not executed.

An access needs WRCK to run for the request and acknowledge to pass. If
WRCK stops, the access completes on the clk side and the WRCK side sees it
when WRCK resumes.

Registers
=========

All registers are 32 bits at word-aligned byte offsets. Unused bits read
zero and are ignored on write. The access types are RW (read and write), RO
(read only, writes ignored without error), WO (write only, reads zero), W1C
(write one to clear) and the side-effect accesses of SIG_DATA.

Register map
------------

The map below lists every register. "Config" marks a register whose write
is refused while the controller is not idle.

======  ===============  =======  ============  ======  ==============================
Offset  Name             Access   Reset         Config  Contents
======  ===============  =======  ============  ======  ==============================
0x00    ID               RO       0x4D4C4210    no      block identifier and release
0x04    CONFIG           RO       build         no      build parameters
0x08    CTRL             RW       0             yes     run options
0x0C    CMD              WO       0             no      START, ABORT, ARM
0x10    STATUS           RO/W1C   0             no      run state and result
0x14    IRQ_EN           RW       0             no      interrupt enables
0x18    SEED             RW       0             set     PRPG seed
0x1C    CHAIN_LENGTH     RW       MAX_CHAIN_L.  yes     shifts per load, L
0x20    WINDOW_COUNT     RW       1             yes     windows per run, W
0x24    WINDOW_PATTERNS  RW       1             yes     patterns per window, P
0x28    SE_SETTLE        RW       2             yes     scan-enable settle, S
0x2C    WEIGHT           RW       0             yes     weight code per chain group
0x30    MASK_NEXT0       RW       0             set     X-mask of chains 31 to 0
0x34    MASK_NEXT1       RW       0             set     X-mask of chains 63 to 32
0x38    SIG_DATA         special  undefined     run     signature ring access
0x3C    EXPECTED         RW       0             yes     expected signature
0x40    FAIL_INFO        RO       0             no      fail map and first failing window
0x44    MISR             RO       0             no      current MISR value
======  ===============  =======  ============  ======  ==============================

"Set" marks SEED and MASK_NEXT, whose writes are refused while the next
window set is held (STATUS.ARMED, or from an accepted START until the entry
sequence has loaded the set). "Run" marks SIG_DATA, whose accesses are
refused while the controller is not idle. MASK_NEXT1 exists only when
NUM_CHAINS is above 32, and mask bits of chains at or above NUM_CHAINS read
zero. SIG_DATA exists only with WINDOW_SIG_EN and EXPECTED only without it.
An offset that does not exist in the build is unmapped.

Fields
------

The fields of the registers with more than one field are given below.

===========  =======  =========================================================
Register     Bits     Field
===========  =======  =========================================================
ID           31:8     block code, 0x4D4C42 ("MLB")
ID           7:4      MAJOR, release major number
ID           3:0      MINOR, release minor number
CONFIG       6:0      NUM_CHAINS
CONFIG       18:8     MAX_CHAIN_LENGTH
CONFIG       24       PAR_PORT_EN
CONFIG       25       WINDOW_SIG_EN
CONFIG       26       EDT_EN
CTRL         0        RELOAD, per-window reseed and remask under ARM
CTRL         1        MODE, 0 LBIST, 1 production scan (EDT)
CMD          0        START
CMD          1        ABORT
CMD          2        ARM
STATUS       0        BUSY (RO), controller not idle
STATUS       1        DONE (W1C), a run or a refused start has ended
STATUS       2        RELOADED (W1C), the next-window set has been taken
STATUS       3        ARMED (RO), ARM is pending
STATUS       4        PASS (RO), equal to lbist_pass
STATUS       5        FAIL (RO), equal to lbist_fail
STATUS       6        EXTEST_IN (RO), inward EXTEST active, synchronized
STATUS       7        ISOLATE (RO), isolating bypass active, synchronized
STATUS       11:8     CODE (RO), result code of the last run
IRQ_EN       0        DONE enable
IRQ_EN       1        RELOADED enable
CHAIN_LEN.   10:0     L
WINDOW_CNT.  4:0      W
WINDOW_PAT.  15:0     P
SE_SETTLE    2:0      S
WEIGHT       2g+1:2g  weight code of chain group g (chains c with c mod 8 = g)
FAIL_INFO    15:0     FAIL_MAP, bit k set when window k mismatched
FAIL_INFO    19:16    FIRST_FAIL, lowest set bit of FAIL_MAP, zero if none
===========  =======  =========================================================

The release of the block is MAJOR.MINOR, so release 1.0 reads 0x10 in
ID[7:0]. Software identifies the block by the block code and reads the
release from MAJOR and MINOR (``MLB_ID_MAJOR_MASK`` and
``MLB_ID_MINOR_MASK`` in ``sw/mlb_regs.h``).

``irq`` is high while (STATUS.DONE and IRQ_EN.DONE) or (STATUS.RELOADED and
IRQ_EN.RELOADED). A write of one to DONE or RELOADED that executes in the
cycle in which the event sets that bit leaves the bit set, because the event
takes precedence over the clear.

The result codes in STATUS.CODE are listed below. CODE, PASS, FAIL and
FAIL_INFO clear when a START is accepted.

====  ========================  ==============================================
Code  Name                      Meaning
====  ========================  ==============================================
0     NONE                      no run has ended since reset or START
1     PASS                      every window signature matched
2     FAIL                      at least one window signature mismatched
3     ABORTED                   the run ended on CMD.ABORT
4     ERR_ZERO_SEED             SEED was zero at START or at an armed boundary
5     ERR_CHAIN_LENGTH          L was 0 or above MAX_CHAIN_LENGTH
6     ERR_WINDOW_COUNT          W was 0 or above 16
7     ERR_WINDOW_PATTERNS       P was 0
8     ERR_SETTLE                S was 0 or above 6
9     ERR_MODE                  MODE was EDT in a build without EDT_EN
====  ========================  ==============================================

Commands
--------

A CMD write with exactly one bit set issues that command. A write of zero
has no effect, and a write with more than one of bits 2:0 set is refused.

START is accepted only when idle. It clears CODE, PASS, FAIL and FAIL_INFO
and checks the configuration in the order of codes 4 to 9 (the zero-seed
check applies in LBIST mode only). A failed check ends the start with that
code and DONE, and nothing moves on the core side. Otherwise the run
begins.

ABORT is accepted at any time and has no effect when idle or once the exit
sequence has begun. Section 7.8 gives when it is taken.

ARM is refused when idle, when CTRL.RELOAD is zero, or while the entry
sequence has not yet taken the set. ARM while ARMED is accepted and has no
effect. ARMED clears when a boundary takes the set and whenever the
controller returns to idle.

Signature ring
--------------

With WINDOW_SIG_EN the block holds 16 words of 32 bits as a ring. A
SIG_DATA write pushes the word at the tail and drops the head. A SIG_DATA
read returns the head and moves it to the tail, so 16 reads return every
entry in order and leave the ring unchanged. The ring has no reset. Its use
in a run is given in section 7.6.

A run that ends with PASS or FAIL leaves the ring in the order of section
7.6, and a START that ends in its configuration check or in the quiesce wait
leaves it unchanged. After a run that ABORT, an ERR_ZERO_SEED at a window
boundary or rst_n ended once isolate was set, the contents and order of the
ring are undefined, and software writes all 16 words again before it relies
on them.

Access errors
-------------

An access error changes nothing and sets no status bit. A refused read
returns zero. APB ends the
transfer with PSLVERR and the 1500 access reports its error bit. The causes
are listed below.

==========================================  ======================================
Access                                      Refused when
==========================================  ======================================
any                                         offset unmapped in the build
any APB access                              PADDR[1:0] not zero (unmapped offset)
any write                                   PSTRB is not 0xF (APB only)
CTRL and every "Config" register            controller not idle
CMD with more than one command bit          always
CMD.START                                   controller not idle
CMD.ARM                                     see section 6.3
SEED, MASK_NEXT0, MASK_NEXT1                next-window set held
SIG_DATA read or write                      controller not idle
==========================================  ======================================

APB and 1500 on one register
----------------------------

APB has zero wait states outside reset. A 1500 request that is ready in a
cycle with an APB access phase (PSEL and PENABLE high) waits, and executes
in the next cycle without one. Both accesses complete, in this execution
order. When both write one register the later one stays. When both touch
the ring each is a separate push or pop, in the same order.

Run sequence
============

Entry
-----

After an accepted START with a good configuration the controller raises
``quiesce_req`` and waits for ``quiesce_ack`` (two-flop synchronized). It
then sets ``isolate``. The last free-running core_clk pulse is at the clk
edge after the one at which isolate rises. The controller loads the PRPG
from SEED (in production-scan mode it clears the PRPG instead, section 9), loads the active mask from MASK_NEXT, clears the MISR, sets
STATUS.RELOADED, releases the next-window set and, with WINDOW_SIG_EN,
rotates the ring 16 - W times. The first load begins at most 24 cycles
after isolate is set.

Load and capture
----------------

A load is L shift cycles of four clk cycles each. Let R be the clk edge at
which a load begins. Then, for i from 1 to L:

* ``core_scan_en`` is high from edge R to edge R + 4L,
* the shift pulse i of ``core_clk`` is at edge R + 4i - 1,
* the MISR samples ``core_scan_out`` at edge R + 4i - 2, so it sees the
  chain tail before pulse i shifts it out,
* the PRPG advances at edge R + 4i, so ``core_scan_in`` and ``run_bits``
  are stable for three cycles before each pulse.

A capture follows the load. ``core_scan_en`` stays low, the launch pulse is
at edge R + 4L + S and the capture pulse at edge R + 4L + S + 1. The next
load begins at edge R' = R + 4L + S + 2, where core_scan_en rises again.
The pattern period is therefore 4L + S + 2 cycles, and no other
``core_clk`` pulse occurs from entry to exit. The PRPG does not advance
between the last shift of a load and the first shift of the next, so
``run_bits`` hold through launch and capture.

A run has N = W x P patterns. The load of pattern p+1 unloads the response
of pattern p. The first load of a run compacts nothing. After the capture
of the last pattern, one more load (the final unload) runs with the PRPG
still advancing and no capture.

Scan chain order
----------------

In a load, shift i sends the PRPG output of section 8 for the PRPG state
after i - 1 advances. After the load, chain cell j (cell 0 next to
core_scan_in, cell L-1 next to core_scan_out) holds the value sent by
shift L - j. The MISR sample before pulse i sees the value that the previous capture
left in cell L - i.

Windows
-------

Window k (0 to W-1) holds patterns kP to kP + P - 1. Its responses are
unloaded one load later than its stimuli are loaded, so the last response
of window k is compacted in the first load of window k+1 (or in the final
unload). After that load's last MISR sample, the window k signature is
complete and is compared (section 7.6). With WINDOW_SIG_EN the MISR is then
cleared. All window work is done inside the capture cycles, so the pattern
period is unchanged.

Per-window reload
-----------------

With CTRL.RELOAD zero the PRPG and the active mask simply continue across
windows. With CTRL.RELOAD one, every boundary waits before the first load
of window k+1 until ARMED is set. While it waits, core_scan_en is low and
core_clk is stopped, and an abort is taken at once. When ARMED is set the
boundary takes the set as one decision. A zero SEED ends the run with
ERR_ZERO_SEED through the exit sequence. Window k is then not compared, and
FAIL_MAP keeps the bits of the windows compared before it. Otherwise the PRPG is loaded from
SEED before the first shift of that load, MASK_NEXT is copied into the
active mask at the end of that load (after the last response of window k
has been compacted under the old mask), ARMED clears and STATUS.RELOADED is
set. The set stays held until then. In production-scan mode an armed boundary copies MASK_NEXT only.
Software writes the set, then sets ARM, and then waits for RELOADED
before it writes the next set. A boundary always loads the PRPG from SEED,
so a SEED that was not rewritten repeats the previous window's stimulus. The
outcome never depends on when ARM is written.

Signatures and verdict
----------------------

With WINDOW_SIG_EN the entry rotates the ring 16 - W times, so that the
last W words pushed are compared oldest first. At the end of window k the
head is compared with the MISR, the ring shifts with the MISR value as the
new tail, FAIL_MAP bit k is set on a mismatch and the MISR clears. After the
last window the ring is rotated 16 - W more times, so that 16 reads of
SIG_DATA return the actual signatures of windows 0 to W-1 first, in window
order, followed by the other entries. The MISR register reads zero after
such a run.

Without WINDOW_SIG_EN the MISR is never cleared during a run, and at the
end it is compared with EXPECTED. A mismatch sets FAIL_MAP bit 0.

The run passes when FAIL_MAP is zero. The compare is written so that an
unknown MISR or expected bit gives a mismatch in a four-state simulator.

Exit
----

The exit sequence runs after the verdict, after an abort taken after the
quiesce acknowledge, and after an in-run error. core_scan_en is low and
core_clk runs free. ``core_reset_req`` rises and the controller waits for
``core_reset_ack``. It then clears ``isolate``, drops core_reset_req in the
next cycle, waits for core_reset_ack low, drops ``quiesce_req`` and waits for
quiesce_ack low. Only then are CODE, lbist_pass or lbist_fail and DONE set
together, ARMED cleared and the controller idle. lbist_pass and lbist_fail
hold until the next accepted START or rst_n. An aborted or errored run sets
neither.

Abort
-----

A CMD.ABORT write is taken in the cycle in which it executes (the APB
access phase, or the cycle in which a 1500 access executes) and acts at the
clk edge that ends that cycle. The controller's phase in that cycle selects
the row of the table below. In every row except the first two and the last,
CODE is ABORTED when the exit sequence ends. Once the exit sequence begins,
core_clk runs free within 8 cycles.

=================================  ===========================================
Phase                              Action
=================================  ===========================================
configuration check cycle          CODE ABORTED and DONE, nothing moves on
                                   the core side
waiting for quiesce_ack            keep quiesce_req high until quiesce_ack is
                                   seen high, drop it, wait for quiesce_ack
                                   low, then CODE ABORTED and DONE, with no
                                   isolation, clock stop or core reset
entry after quiesce_ack            exit sequence at the end of the current
                                   entry cycle, and the ring rotation is cut
                                   short
waiting for the EDT marker         exit sequence at once
load, the final unload included    exit sequence at the end of the current
                                   shift cycle, after its pulse and its PRPG
                                   advance at edge R + 4i, so run_bits show
                                   the advanced state until isolate clears.
                                   An ABORT in the last cycle of shift cycle
                                   i < L, the cycle that ends at edge R + 4i,
                                   also makes shift i + 1: its pulse at edge
                                   R + 4i + 3 with core_scan_en high and its
                                   advance at edge R + 4i + 4, after which
                                   the exit sequence begins
settle, before the launch          exit sequence at once
launch and capture                 exit sequence after the capture pulse, so
                                   the launch pulse is never separated from it
window boundary wait               exit sequence at once
final ring rotation to exit        no effect, the run ends with its verdict
                                   (this phase begins at edge R + 4L of the
                                   final unload, after its last shift cycle)
=================================  ===========================================

Pattern generation and compaction
=================================

The arithmetic below is bit exact. Bit j of a 32-bit state is the
coefficient of x^j. The tap tables CHAIN_TAP, WEIGHT_TAP and INPUT_TAP are
given in section 11.

PRPG
----

The PRPG is a 32-bit LFSR in Galois form on the primitive polynomial
P(x) = x^32 + x^22 + x^2 + x + 1. One advance multiplies the state by x
modulo P(x):

``s' = (s << 1) xor (s[31] ? 0x00400007 : 0)``, truncated to 32 bits.

Its reset value is zero. A zero seed would lock it, so START and an armed
boundary refuse it.

Phase shifter and weights
-------------------------

Chain c receives ``ps[c] = s[a] xor s[b] xor s[d]``, where (a, b, d) is
CHAIN_TAP[c]. With weight code w of group c mod 8 and (e, f) =
WEIGHT_TAP[c], core_scan_in[c] is given below. Weighting is off in
production-scan mode.

======  ===========  ================================
Code    Probability  core_scan_in[c]
======  ===========  ================================
0       1/2          ps[c]
1       1/4          ps[c] and s[e]
2       3/4          ps[c] or s[e]
3       1/8          ps[c] and s[e] and s[f]
======  ===========  ================================

Input cell i drives ``run_bits[i] = s[g] xor s[h]``, where (g, h) is
INPUT_TAP[i], whenever ``isolate`` is set.

Masks and compactor
-------------------

The active mask holds one bit per chain, and a set bit removes that chain
from compaction. Compactor line j (0 to 31) is the XOR over chains c with
c mod 32 = j of ``core_scan_out[c] and not mask[c]``.

MISR
----

The MISR is a 32-bit register in Galois form on the primitive polynomial
Q(x) = x^32 + x^7 + x^6 + x^2 + 1. One sample with compactor lines d is:

``m' = (m << 1) xor (m[31] ? 0x000000C5 : 0) xor d``, truncated to 32 bits.

From a cleared MISR and samples d_0 to d_(n-1), the signature is the
remainder of the sum of d_t(x) x^(n-1-t) divided by Q(x). The reset value
is zero.

Production-scan mode
====================

With EDT_EN and CTRL.MODE one, the chains are loaded from a tester instead
of from SEED. The PRPG and the phase shifter act as a continuous-flow
decompressor: four tester channels on WPI[3:0], synchronous to clk, are
XORed into the PRPG at every advance. The masked compactor lines are folded
onto WPO[3:0] in every shift cycle, and the MISR accumulates them as in
LBIST mode. Loads, captures, windows, signature compare and verdict follow
section 7, so the expected signatures come from the test program.

Session
-------

A session begins at the edge at which ``isolate`` is set in the entry and
ends when ``isolate`` is cleared in the exit sequence. During a session the
decompressor drives WPO and takes WPI as listed below. Outside a session it
ignores WPI, and WPO behaves as given in section 5.2.

=========  =====  ========================================================
Bits       Dir    Function in a session
=========  =====  ========================================================
WPI[3:0]   in     channel word, sampled at every PRPG advance
WPI[4]     in     marker, aligns the first load to the tester
WPI[7:5]   in     ignored
WPO[3:0]   out    folded compactor lines
WPO[4]     out    ready, high from the session start until the marker
WPO[7:5]   out    zero
=========  =====  ========================================================

The run differs from LBIST mode in the following points:

* The entry clears the PRPG instead of loading SEED, and the PRPG is not
  loaded again during the run. An armed window boundary copies MASK_NEXT
  only. SEED is ignored, and a zero SEED is not an error.
* Weighting is off, as if every group had code 0.
* Every PRPG advance XORs in the channel word.
* The first load waits for the marker.

Alignment
---------

Let A be the edge at which the session begins. WPO[4] rises at A. The
tester then drives WPI[4] high for one cycle, so that it is sampled high at
edge M, with M at least A + 24. WPO[4] is low from edge M, and the first
load begins at edge R = M + 1. WPI[4] is ignored after M and outside a
session.

A marker sampled earlier than A + 24 may start the first load at another
edge and must not be sent. Until the marker arrives the controller waits
with core_clk stopped and core_scan_en low, and an abort is taken at once.
The session, and WPO[4] with it, ends when the exit sequence clears
``isolate``.

Decompressor
------------

Let R be the start edge of any load of the run (section 7.2). At edge
R + 4i, for i from 1 to L, the PRPG advances and takes the channel word w
that WPI[3:0] holds at that same edge:

``s' = (s << 1) xor (s[31] ? 0x00400007 : 0) xor (w[0] << 0) xor (w[1] << 8) xor (w[2] << 16) xor (w[3] << 24)``, truncated to 32 bits.

WPI[3:0] is sampled at no other edge, so the tester may change it anywhere
between two advances. The state is zero before the first shift of the run
and carries across loads and windows. The first shift of a run
therefore sends zero on every chain, so a test program must not place a
care bit of one in cell L - 1 of the first pattern. Chain c receives ps[c] of section 8.2,
in the scan order of section 7.3. Shift i of a load therefore sends the
state after i - 1 advances of that load, which depends on every word sent
before it in the run, those of earlier loads included. The final unload
also advances on words, and their values have no effect on the result.

The edges of one load are given below, for shift i from 1 to L.

==============  ==========================================================
Edge            Event
==============  ==========================================================
R               load begins, core_scan_en rises
R + 4i - 3      WPO[3:0] changes to the fold of d_i
R + 4i - 2      MISR sample i takes d_i
R + 4i - 1      shift pulse i
R + 4i          channel word i is sampled and the PRPG advances
==============  ==========================================================

The next load begins at edge R + 4L + S + 2.

Responses
---------

Let d_i be the compactor lines that MISR sample i of a load takes (section
8.3). WPO[3:0] holds the fold of d_i from edge R + 4i - 3 until edge R + 4i,
where the fold is

``WPO[k] = xor of d_i[j] over the lines j with j mod 4 = k``.

This equals the XOR of ``core_scan_out[c] and not mask[c]`` over the chains
c with c mod 4 = k. In the first load of a run the chains hold no response
and the MISR does not sample, so WPO[3:0] carries no information there.
Between loads WPO[3:0] follows the compactor lines with one cycle of delay
and has no defined value.

Pattern overhead
================

The overhead of a pattern beyond 4L cycles is S + 2 cycles, at most 8. The
entry and exit sequences, the final unload, ring rotations and any stall at
a window boundary are outside this figure.

Tap tables
==========

The tables below hold the contents of the constant package
``mlb_taps_pkg``. Both the package and these tables are printed by
``scripts/gen_taps.py`` (with ``--rst`` for the tables) from one fixed draw.
Every entry is a PRPG stage from 0 to 31. A build with fewer chains or
input cells uses the first rows.

The table below gives CHAIN_TAP[c] = (a, b, d) and WEIGHT_TAP[c] = (e, f)
for every chain c.

=====  ===  ===  ===  ===  ===
Chain  a    b    d    e    f
=====  ===  ===  ===  ===  ===
0      1    9    16   10   22
1      4    11   12   2    0
2      13   19   21   8    4
3      7    20   27   10   29
4      4    5    17   24   20
5      18   21   27   5    15
6      7    9    20   8    18
7      2    4    13   1    21
8      8    13   26   21   24
9      3    5    11   13   21
10     5    15   21   23   10
11     5    9    13   24   25
12     11   15   24   23   8
13     17   20   27   13   28
14     18   23   29   3    13
15     14   18   31   26   13
16     11   16   24   10   2
17     4    6    16   25   9
18     3    10   21   4    24
19     7    12   31   0    27
20     2    16   23   29   3
21     24   30   31   28   29
22     8    13   22   7    19
23     15   18   19   24   16
24     2    6    30   16   17
25     0    15   21   2    30
26     12   25   26   28   7
27     0    3    18   30   26
28     0    21   30   3    6
29     15   25   28   10   11
30     0    17   28   19   11
31     3    7    26   4    0
32     15   22   23   6    5
33     0    19   21   30   22
34     2    21   27   8    31
35     2    16   21   20   23
36     10   21   28   7    12
37     12   13   17   22   27
38     2    23   31   3    19
39     4    18   25   12   20
40     7    10   30   15   16
41     2    7    16   25   24
42     6    26   27   17   2
43     6    10   13   9    29
44     6    9    15   8    24
45     6    19   28   23   18
46     0    2    21   19   12
47     13   15   16   17   24
48     10   13   27   5    16
49     1    21   23   20   14
50     9    20   25   28   17
51     2    8    15   10   5
52     11   15   29   27   23
53     2    3    24   17   12
54     11   16   19   12   5
55     12   15   25   18   10
56     12   14   17   29   31
57     20   21   30   4    1
58     12   29   30   31   25
59     7    15   20   30   24
60     2    5    10   23   7
61     3    23   30   2    4
62     4    7    31   25   18
63     8    18   25   12   4
=====  ===  ===  ===  ===  ===

The table below gives INPUT_TAP[i] = (g, h) for every input cell i. The row
names the first cell of a group of eight, and the column the offset within
the group, so input cell 10 takes (g, h) from row 8, column +2.

=======  =====  =====  =====  =====  =====  =====  =====  =====
Cells    +0     +1     +2     +3     +4     +5     +6     +7
=======  =====  =====  =====  =====  =====  =====  =====  =====
0        25 28  15 29  22 29   4 20  19 25   0 24   0 12  24 30
8         7 18   7 29  13 14  19 24  10 29   0 6   16 20  28 30
16       19 26   4 24   9 29   8 28   7 13   5 29  21 31   8 18
24       12 19  12 20   0 25  11 17   5 20   7 23  11 31  15 31
32       10 24  15 25   1 14   0 10  15 17  15 27  14 20  18 23
40       26 27   8 9   13 23  12 16   2 20   5 26  29 30   9 22
48        7 22  22 30  20 24   8 26   6 31   9 11  18 20  16 24
56        2 30  27 28   8 11   8 13   9 31   2 7    3 23  16 19
64       24 29  24 31   6 16   0 9    9 15  19 28  13 28   9 12
72        5 15   3 26   6 15  24 25  12 26  15 19   4 9    8 20
80       23 25  13 18  13 27   4 10   1 29   0 16   3 5    2 3
88       21 22  13 26  15 18   5 25  10 25  15 20   0 14   9 28
96       23 27   1 5    3 10   3 31  10 16  13 25  17 18  19 22
104       3 22  11 22  10 23   5 24  13 20   6 14  18 28  16 28
112       2 25   0 15   6 13  12 25   7 19  18 19   1 20  11 20
120       7 20   2 15  18 21   0 5   11 25   3 18  16 30   1 8
128      21 27   6 7    7 15  19 30  17 27   8 24  10 20   2 22
136       4 28  21 26   5 14   2 9   13 17   1 2    2 26   1 10
144      19 27  11 30  10 28  23 29   9 27  17 21   9 17  19 20
152      14 29  10 11   6 23  20 26  18 29  12 23   3 27  12 17
160       2 11   2 27  11 19   7 16  30 31   0 21  12 18   5 6
168       2 23   0 13  12 22   6 25  16 22  26 28  25 29   6 22
176      13 30   7 9    4 14   8 19   7 17  13 31  18 24   5 11
184       7 26  20 23   2 14  14 23   1 31   6 27  10 19   1 4
192       4 31   2 28   3 21   5 30  21 23  28 29  20 31   2 21
200      14 17  10 31   5 13   5 22   0 22   0 29  11 15   4 29
208      17 29  12 21   9 24   2 31  14 18  13 24  15 16  16 26
216       3 25  20 30  21 30  10 18  12 31   3 15   0 1    3 6
224       4 22  16 27  25 26  27 30  10 27   3 24  11 27   5 18
232      22 24   6 8    9 10   0 20   5 8    4 27   4 16  11 26
240       1 6    7 31  11 18  21 29  13 15  13 21  14 15   8 12
248       0 19  11 12   2 29   6 26   0 17  14 19   4 15   1 24
=======  =====  =====  =====  =====  =====  =====  =====  =====
