# Montbretia-LBIST

Montbretia-LBIST is a repository of hand-written SystemVerilog DFT IP for
the cores of a safety-rated SoC. It holds three blocks, each usable alone.

| Block | Top level | State |
|---|---|---|
| At-speed logic BIST controller in an IEEE 1500 wrapper | `mlb_top` | release 1.0 |
| Scan network node with memory BIST, redundancy analysis and repair | `mlb_sn_top` | release 1.0 |
| Lockstep and rollback subsystem with scan checkpoints | `mlb_ls_top` | in development, every unit built and laid out |

## LBIST controller

The LBIST controller serves one core with 8 to 64 scan chains of up to
1,024 cells. A 32-bit PRPG loads the chains through a phase shifter,
launch-on-capture double pulses test the core, and the X-masked responses
are folded into a 32-bit MISR and compared on chip against stored window
signatures.

```
         IEEE 1500 serial port                       APB4, irq
  WRCK WRSTN SelectWIR ... WSI/WSO                       |
              |                                          |
        +-----v-----+   register-access crossing   +-----v------+
        |  mlb_wsp  |<---------------------------->|  mlb_regs  |<-- quiesce_ack
        |  WIR, WBY |                              |            |<-- core_reset_ack
        +-----+-----+                              +-----+------+
              | modes                                    | config, status, ring
        +-----v-----+                              +-----v------+     +----------+
 soc -->|  mlb_wbr  |--> core_func_in              |  mlb_seq   |---->| mlb_occ  |--> core_clk
 I/O <--| boundary  |<-- core_func_out             | run FSM,   |     | clock    |--> core_scan_en
 WPI -->| register  |--> WPO                       | sig. ring  |     | control  |
        +-----^-----+                              +--+------+--+     +----------+
              | isolate, run bits                     |      |
              |                             +---------v-+  +-v---------+
              +-----------------------------| mlb_prpg  |  |  mlb_cmp  |<-- core_scan_out
                                  WPI ----->| PRPG, PS  |  | mask, MISR|
                            (mlb_edt)       +-----+-----+  +-----------+
                                                  |
                                                  v core_scan_in
```

### Features

- IEEE 1500 wrapper with a 4-bit WIR, WBY and a boundary register of one
  cell per functional input and output, in serial and parallel (8 segments
  on WPI/WPO) configurations, with inward and outward EXTEST, preload, a
  private isolating bypass and a private register-access instruction.
- 32-bit PRPG with seed reload per window, a three-tap phase shifter into
  every chain and weighted-random bias per group of chains.
- Per-chain X-mask, XOR space compactor onto 32 lines and a 32-bit MISR.
- On-chip clock control: shift at one quarter of clk, launch-on-capture
  pairs of exactly two pulses after a programmed scan-enable settle.
- Up to 16 pattern windows with a 16-word signature ring, a per-window fail
  map and the first failing window.
- APB4 register port with interrupt, quiesce and core-reset handshakes with
  the core's functional logic, and abort at any phase.
- Production-scan decompressor (mlb_edt) fed from four tester channels.

### Build options

The top level `mlb_top` takes the parameters below.

| Parameter | Range | Default |
|---|---|---|
| NUM_CHAINS | 8 to 64, multiple of 8 | 32 |
| MAX_CHAIN_LENGTH | 2 to 1,024 | 1,024 |
| NUM_FUNC_IN, NUM_FUNC_OUT | 1 to 256 | 32, 32 |
| SAFE_IN, SAFE_OUT | one bit per cell | all zero |
| PAR_PORT_EN | parallel WBR configuration | 1 |
| WINDOW_SIG_EN | 16-word signature ring | 1 |
| EDT_EN | production-scan decompressor | 1 |

File lists are `rtl/mlb.f` (every build) and `rtl/mlb_noedt.f` (builds
with EDT_EN = 0). The bound assertion checkers are listed in
`rtl/mlb_sva.f` and `rtl/mlb_sva_noedt.f`. For synthesis,
`syn/mlb_clock_gate_asap7.sv` replaces `rtl/mlb_clock_gate.sv`. Software
sees the block through `sw/mlb_regs.h`.

### Documents

| Document | Contents |
|---|---|
| doc/interface.rst | ports, registers, wrapper, run sequence and arithmetic |
| doc/design_review.rst | review findings, fixes and the tests that cover them |
| doc/verification.rst | testbench, test plan, formal proofs |
| doc/coverage.rst | code coverage method, figures and exclusions |
| doc/mutants.rst | mutation testing method and results |
| doc/faultcov.rst | fault coverage and aliasing of the testbench core |
| doc/implementation.rst | synthesis and timing results |

### Layout

Outside CI, `make synth`, `make faultcov` and `make pnr` measure area,
timing, fault coverage and layout. `make pnr` lays out each block's whole
default build: the LBIST (`rtl/mlb.f`, all three options present,
EDT_EN = 1) from `syn/config.mk` and `syn/constraints.sdc`, and the scan
network node (`rtl/mlb_sn.f`, default parameters) from `syn/sn_config.mk`
and `syn/sn_constraints.sdc`, and the lockstep subsystem (`rtl/mlb_ls.f`,
default parameters, with its RAM macro) from `syn/ls_config.mk` and
`syn/ls_constraints.sdc`. At about 3,800, 4,700 and 2,500 placed cells all
are far below 40,000, so no block is reduced or split. It fails unless
every signal net is routed, the router reports no DRC violation, and the
routed design with extracted parasitics shows, at both the slow (WC) and
the fast (BC) corner, no negative setup or hold slack and no max-slew,
max-capacitance or max-fanout violation. The slew and capacitance limits
are those of the ASAP7 libraries, and the fanout limit of 32 is set in
the constraints. A report section that is missing or cannot be read also
fails it. The synthesized netlist is then simulated from unknown values in
Icarus.

### Measured results

Every figure below was measured on the current RTL by the make target
named in the last column.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Controller area, EDT_EN = 0, without boundary cells, 32 chains | under 5,000 cells | 3,249 cells | make synth |
| Same at 64 chains | | 3,820 cells | make synth |
| Boundary cell | | 6 cells, 1.0 um2 | make synth |
| Worst setup slack, clk at 320 MHz, slow corner, after synthesis | 0 or more | +780 ps (64 chains), +803 ps (32 chains) | make synth |
| Top-level runs from random initial state | all pass | 85 of 85 | make test |
| Pattern overhead beyond 4L | at most 8 cycles | S + 2 cycles, 3 to 8 for S = 1 to 6 | make test |
| Stuck-at coverage, 1,024 patterns, testbench core | at least 90 % | 99.83 % | make faultcov |
| Transition coverage, same run | at least 70 % | 96.94 % | make faultcov |
| MISR aliasing among 2,000 sampled detected faults | none | none | make faultcov |
| RTL line coverage (procedural lines) | at least 90 % | 100 % (529) | make coverage |
| RTL branch coverage | at least 90 % | 100 % (219) | make coverage |
| Test-plan cover points | all | 44 of 44 | make coverage |
| Mutants | all killed or proved equivalent | 31 killed, 1 equivalent, of 32 rows that plant | make mutants |
| Formal proofs (capture pulses, wrapper transparency) | all proved | 3 unbounded proofs and 2 covers pass | make formal |
| Layout, default build: nets routed, router DRC | all routed, 0 | all routed, 0 | make pnr |
| Max-slew, max-capacitance and max-fanout violations, WC and BC, after routing | 0 | 0, 0 and 0 at both corners (worst slew 202 ps against 320 ps) | make pnr |
| Worst setup slack at flops and ports, WC and BC, after routing | 0 or more | +444 / +886 ps | make pnr |
| Worst hold slack, WC and BC, after routing | 0 or more | +20.7 / +10.8 ps | make pnr |
| Synthesized netlist from X in Icarus, one top-level run | control outputs known, run passes | both pass | make pnr |

Over all endpoints the setup slack after routing is 0.0 ps at both
corners. That figure is the time borrowed by the boundary update latches
(121 ps at WC of their 10 ns high phase), which open at the WRCK edge that
launches the shift stage. The implementation datasheet gives the details.

### Release 1.0

Release 1.0 contains the LBIST controller `mlb_top` with every feature and
build option listed above: the RTL and its bound checkers, the testbenches
and model, the documents, the register header and the synthesis and layout
setup. The ID register reads 0x4D4C4210. Bits 31:8 hold the block code
0x4D4C42 ("MLB"), and bits 7:4 and 3:0 hold the major and minor release
numbers, which software reads through `MLB_ID_MAJOR_MASK` and
`MLB_ID_MINOR_MASK` in `sw/mlb_regs.h`. The interface datasheet (section
6.2) defines the fields.

The release differs from the earlier RTL, whose ID read 0x4D4C4201, as
follows.

- The boundary-register update gate runs on WRCK instead of inverted WRCK,
  so clock-tree synthesis buffers the update strobe. The update latches
  open in the WRCK high phase after the UpdateWR edge, so an EXTEST output
  now changes after that rising edge rather than after the falling edge
  that follows it.
- The ID register carries the release.
- Every Verilator simulation, unit and top-level, starts from a random
  initial state seeded from the test's fixed seed.
- `make pnr` also checks slew, capacitance and fanout at both corners, and
  the constraints set a fanout limit of 32.

### Changes after release 1.0

The RTL differs from release 1.0 in the points below, and its ID register
still reads 0x4D4C4210.

- Under inward EXTEST, core_clk is stopped only while the controller is
  idle. A run clocks the core as in section 7 of the datasheet, from the
  edge after quiesce_req rises to the edge at which STATUS.DONE is set, and
  core_clk runs free in the release after rst_n, so that the core can
  answer the quiesce and reset handshakes on its own clock (section 5.3).
- After rst_n, core_reset_req rises only while core_reset_ack is low, and
  the release takes only an acknowledge of the request that it holds. The
  release also waits for quiesce_ack low before the controller goes idle
  (datasheet section 4.2).

### Known issues

No test fails and no target is missed. The items below are open.

| Item | Reason |
|---|---|
| Routed netlist not simulated | The routed netlist needs an SDF-annotated simulation. `make pnr` simulates the synthesized netlist only. |
| Four-state tests run after elaboration | Icarus 13 cannot read interface ports, so X behaviour is checked on the Yosys-elaborated netlist, not on the RTL text. |

## Scan network node

The scan network node serves one core on a one-way packet bus. Nodes are
chained, the tester drives the head and reads the tail, and every node
passes each word on with one clk cycle of latency. A node's scan host
shifts the core's scan channels by one cycle per scan packet, so every core
on the chain shifts from one packet stream. Its memory BIST tests the
core's memories with programmable March algorithms at speed, finds a repair
with built-in redundancy analysis and drives the memories' repair inputs.

```
  sn_in_* --> [mlb_sn_bridge] --> +-------------+ --> sn_out_*
   (IN_ASYNC, sn_in_clk)          | mlb_sn_link |
                                  +--+-------+--+
                       control words |       | payload words
                             +-------v---+ +-v-----------+     +-------------+
 quiesce_req/ack <---------->|mlb_sn_regs| | mlb_sn_scan |<--->| mlb_sn_occ  |--> core_clk
 core_reset_req/ack <------->| handshakes| | slices, unld|     | pulses, SE  |--> core_scan_en
 repair_update, repair_wait->+--+-----+--+ +------+------+     +-------------+
                                |     |           +--> core_scan_in, <-- core_scan_out
                    +-----------v+   +v---------------+
                    |mlb_mbist_seq|->|mlb_mbist_repair |<--> repair_shift/si/so
                    | March engine|  | staging, active |--> mem_row_*, mem_col_*
                    +--+-------+--+  +-------^---------+
                       |       |             |
            +----------v--+  +-v-------------+--+
 func_mem_* |mlb_mbist_   |  | mlb_mbist_bira   |
  <-------->|collar, one  |  | redundancy       |
 mem_* <--->|per memory   |  | analysis         |
            +-------------+  +------------------+
```

### Features

- Packet bus of 8, 16 or 32 bits with valid and start of packet, WRITE,
  READ and SCAN packets, broadcast, in-flight read data and status, and no
  effect from a packet cut short anywhere.
- Optional input bridge (IN_ASYNC) with an 8-word Gray-coded dual-clock
  FIFO, overflow marking and a reset handshake between the domains.
- Scan host for up to 32 channels: a slice at any bit offset of the
  payload, UNLOAD and COMPARE modes with care bits, launch-on-capture
  pairs after a programmed settle, a per-node spacing rule with overrun
  detection, fail counts and the first failing packet.
- Quiesce, entry, exit and release handshakes that never let the core run
  a cycle unreset after a test, with the core clock gate closed in reset.
- Memory BIST for up to four memories: eight March elements of up to six
  operations, up and down order, four backgrounds, read latency 1 or 2,
  one operation per cycle, fail counts and the first fail.
- Redundancy analysis with up to two spare rows and two spare columns per
  memory, must-repair rules on the fly and an optimal final allocation,
  a verify pass, and repair registers with staging and active stages, a
  serial chain for a fuse controller and a wait-for-repair strap.

### Build options

The top level `mlb_sn_top` takes the parameters below.

| Parameter | Range | Default |
|---|---|---|
| BUS_WIDTH | 8, 16 or 32 | 16 |
| IN_ASYNC | input bridge from sn_in_clk | 0 |
| NUM_CHANNELS | 0 to 32 | 8 |
| NUM_MEMS | 0 to 4 | 2 |
| MEM_ADDR_WIDTH, MEM_DATA_WIDTH | 4 to 14, 8 to 64 | 10, 32 |
| MEM_READ_LATENCY | 1 or 2 | 1 |
| SPARE_ROWS, SPARE_COLS | 0 to 2 each | 2, 2 |

The node's file list is `rtl/mlb_sn.f`, which also names the wrappers it
shares with the LBIST, so the node can be taken alone. Its checkers are
listed in `rtl/mlb_sn_sva.f`. Software sees the node through
`sw/mlb_sn_regs.h`.

### Documents

| Document | Contents |
|---|---|
| doc/sn_interface.rst | ports, packets, registers, handshakes, scan host, BIST, repair, bridge |
| doc/sn_design_review.rst | review findings, fixes and the tests that cover them |
| doc/sn_verification.rst | model, testbench, test plan, formal proofs |
| doc/sn_coverage.rst | code coverage method, figures and exclusions |
| doc/sn_mutants.rst | mutation testing method and results |
| doc/sn_implementation.rst | synthesis and timing results |

### Measured results

Every figure below was measured on the current RTL by the make target named
in the last column.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Node area, default build, flat and hierarchical | under 5,000 cells (plan limit) | 4,617 flat and 4,732 hierarchical | make synth-sn |
| Node area, default build, hierarchical, against the plan's unit budgets | 3,950 cells | 4,732 cells. mlb_mbist_bira 1,604 against 900, mlb_mbist_seq 675 against 600, mlb_sn_scan with mlb_sn_occ 707 against 400 and mlb_sn_link 268 against 250 are over, the other three within | make synth-sn |
| Worst setup slack, clk at 320 MHz and sn_in_clk at 800 MHz, slow corner, after synthesis, eight builds | 0 or more | +490 ps, register to register +726 ps or more | make synth-sn |
| March C- on 1,024 words, first to last memory request | at most 10 x 1,024 + 32 cycles | 10,245 cycles | make BLOCKS=sn test |
| Top-level runs from random initial state, 11 configurations | all pass | 211 of 211 | make BLOCKS=sn test |
| Unit bench runs (March engine, analysis and repair, bridge) | all pass | 47 + 43 + 33 pass | make BLOCKS=sn test |
| Layout, default build: nets routed, router DRC | all routed, 0 | all 5,396 routed, 0 | make pnr |
| Max-slew, max-capacitance and max-fanout violations, WC and BC, after routing | 0 | 0, 0 and 0 at both corners (worst slew 191 ps against 320 ps) | make pnr |
| Worst setup slack, WC and BC, after routing | 0 or more | +1,145 / +1,202 ps | make pnr |
| Worst hold slack, WC and BC, after routing | 0 or more | +26.6 / +7.0 ps | make pnr |
| Hold buffers, total and on mem_rdata | no target | 363 and 128 | make pnr |
| Synthesized netlist from X in Icarus, reset and one packet and March run | control outputs known, run passes | both pass | make pnr |
| Protocol model (Murphi, three size settings) | no error, under 5 minutes each | all pass, 61 to 105 s each | make model |
| RTL line coverage (procedural lines) | at least 90 % | 100 % (883) | make BLOCKS=sn coverage |
| RTL branch coverage | at least 90 % | 100 % (285) | make BLOCKS=sn coverage |
| Test-plan cover points | all | 151 of 151 | make BLOCKS=sn coverage |
| Formal proofs (short packets commit nothing, framing, capture pulses, shift spacing, bridge order and resets) | all proved | 4 unbounded proofs, 1 proof to 34 steps and 5 covers pass | make BLOCKS=sn formal |
| Mutants (30 rows that plant, across the nine units) | all killed or proved equivalent | 28 killed, 2 proved equivalent | make BLOCKS=sn mutants |

### Release 1.0

Release 1.0 contains the scan network node `mlb_sn_top` with every feature
and build option listed above: the RTL and its bound checkers, the model,
the network testbench and unit benches, the formal jobs and the protocol
model, the documents, the register header and the synthesis and layout
setup. The ID register reads 0x00534E10. Bits 31:8 hold the block code
0x00534E ("SN"), and bits 7:4 and 3:0 hold the major and minor release
numbers, as in the LBIST controller. Software reads them through
`MLB_SN_ID_BLOCK_MASK`, `MLB_SN_ID_MAJOR_MASK` and `MLB_SN_ID_MINOR_MASK`
in `sw/mlb_sn_regs.h`. The node datasheet (section 6.2) defines the fields.

The release differs from the earlier RTL, whose ID read 0x534E0001, as
follows.

- A disable or ABORT during the entry no longer drops quiesce_req before
  the acknowledge. The node keeps the stop until it sees quiesce_ack, then
  leaves the entry without stopping the core clock or switching a collar,
  and is idle only after it has seen quiesce_ack low. A late acknowledge
  can no longer stop the clock of a core that has not quiesced for the
  next entry, and the integration rule that forbade one is withdrawn.
- A core that never acknowledges keeps the node in its entry until rst_n.
  The datasheet (section 7.1) states what STATUS then shows.
- The ID register carries the release.

### Changes after release 1.0

The RTL and constraints differ from release 1.0 in the points below, and
the ID register still reads 0x00534E10.

- A SCAN packet that completes while the scan entry waits for quiesce_ack
  is an overrun and sets OVERRUN and SCAN_FAIL (datasheet section 8.3).
- After rst_n, core_reset_req rises only while core_reset_ack is low, and
  the release takes only an acknowledge of the request that it holds. A
  fuse controller therefore pulses repair_update in the release while
  core_reset_req is high (sections 4 and 10).
- sn_out_data is defined only while sn_out_valid is high (section 5.1). In
  an idle cycle it no longer repeats the idle input word, and shows zero or
  the first word of a READ reply that is being loaded.
- sn_in_clk runs at up to 800 MHz (section 11.1). The constraints time it
  at that rate and bound the bridge's pointer and FIFO read crossings by
  one period of the faster clock, in place of asynchronous clock groups.

### Known issues

No test fails and the plan's area limit is met, but four units are over
their own budgets. The items below are open.

| Item | Reason |
|---|---|
| Four units over their area budgets | mlb_mbist_bira (1,604 cells against 900), mlb_mbist_seq (675 against 600), mlb_sn_scan with mlb_sn_occ (707 against 400) and mlb_sn_link (268 against 250), 4,732 in all against the budgets' 3,950. The analysis' fail-list compares, record decode, candidate sort and rank compare, and the scan host's 146 flops with its rotator, already exceed their budgets, and the datasheet's features are all built. |
| Cell counts move between builds | ABC restructures the logic of every unit when any unit changes, so a unit's count can move by several tens of cells after an edit elsewhere. The hierarchical default build is 268 cells under the limit. |
| Constant and duplicate port bits between units | Some unit outputs are constant in the default build or carry the same net as another output (for example scan_mode and the scan host's active flag, the top bit of each column index, the engine's memory select on two interfaces). Each such bit costs a buffer or tie cell in the hierarchical build, about 20 cells in all. |
| The link relies on the scan host's unload mask | The link takes WRITE data words and forwards bus words through the inverse of the unload mask, so both rely on the scan host keeping the mask at zero outside SCAN payload words. The link's checker asserts this in simulation, and the link proof assumes it. |
| Mutant rows 26 and 27 plant the same fault | Their two lines became one in an area rework, and they were moved in place rather than drawn again, so they differ only in their test. |
| Hold buffers on mem_rdata | mem_rdata is timed from the fakeram's clock-to-output (218 ps) at both corners, and 128 of the layout's 363 hold buffers sit on it. They serve the slow corner, where the collars' clock insertion grows, because the memory's own clock latency is not modelled. |
| A core that never acknowledges holds the node | A disable or ABORT waits for quiesce_ack, so the node leaves such an entry only at rst_n. The datasheet asks the core to answer every quiesce_req. |
| sn_in_rst_n must be synchronous to sn_in_clk | The bridge samples it once to stop writing at the next edge, so that no packet is carried in part around a short reset. |
| Bridge proof bounded for overlapping resets | The bridge's order, fill, packet and reset properties are proved without bound for resets of one side at a time, and to 34 steps with overlapping resets. Synchronizer skew is not modelled. The latency and reset bounds are measured at four clock ratios, not proven. |
| Protocol model cut to bus width 16 | The Murphi model leaves out the two-word header of width 8, register values, REFUSED and CAPTURE, and runs with a two-word FIFO. |
| Repair chain and packet writes | A repair register write that commits between two shifts of the serial chain is taken. An integration rule forbids shifting the chain while packets write repair registers. |

## Lockstep and rollback subsystem

The lockstep and rollback subsystem serves one pair of identical cores in
delayed lockstep. The main core drives the SoC, and the checker core runs
the same inputs DELAY clk cycles later. Every output of the main core,
delayed by the same DELAY cycles, is compared with the checker's. On a
mismatch the subsystem isolates the SoC outputs to SAFE_OUT, rolls both
cores back to their last checkpoint and lets them run again. A checkpoint
stops both cores at the same point of their stream and shifts every scan
chain once around its own loop, writing the main core's state into one
bank of a two-bank checkpoint RAM and comparing the two cores' states bit
by bit. A second fault before the next good checkpoint, or a fault in the
recovery itself, is fatal: both cores are held in reset and a
complementary alarm pair tells the SoC.

```
 soc_in ------+-----------------------------------------------> main_in
              |   +----------------+
              +-->| mlb_ls_stagger |--> checker_in, checker_rst_n,
 main_out --+---->| checker input  |    checker_quiesce_req
            |     | line, main     |
            |     | output line    |--+ main_out, DELAY cycles late
            |     +----------------+  |
            |     +----------------+  |
            +---->|   mlb_ls_cmp   |<-+---------------------- checker_out
 soc_out <--------| groups, masks, |
                  | self-test, hold|
                  +-------+--------+
                          | mismatch
 APB4, irq  +-----------+ | +------------+     +------------+
 <--------->|mlb_ls_regs|<+>| mlb_ls_seq |---->| mlb_ls_occ |--> main_clk, checker_clk
            +-----------+   | run, ckpt, |     | gates, SE, |--> main/checker_scan_en
 recovery_req/ack <-------->| rollback,  |     | pulses     |
 fault_event, alarm_p/n <---| fatal      |     +------------+
                            +-----+------+
                                  |
                  +---------------v--+    +----------------+
 main/checker  -->|   mlb_ls_scan    |<-->|  mlb_ls_store  |--> mlb_ram_sp
 scan_out     <-->| select, compare, |    | two banks, CRC |    (one-port RAM)
 scan_in          | CRC-32, packing  |    +----------------+
                  +------------------+
```

### Features

- Delayed lockstep with DELAY of 1 to 3 clk cycles, with no latency added to
  main_in or soc_out while the pair runs. The checker's inputs, run enable,
  reset and quiesce request pass one delay line, so the checker is the main
  core DELAY cycles late also across stops, checkpoints, restores and
  resets.
- Grouped output compare (1 to 16 groups) with mask windows, a self-test
  that walks every group, fault injection into any group, an output hold
  register and SAFE_OUT isolation at most DELAY + 2 cycles after the main
  core's first differing output.
- Scan checkpoints by the interval timer or by command, with a quiesce
  handshake, a bitwise state compare of both cores and a CRC-32 of the
  stored state, into a two-bank store of whole 32-bit words padded with
  zeros. The current bank is never written.
- Rollback by restore from the current bank with a CRC check, or by a core
  reset with running clocks before the first checkpoint and in the build
  without chains, with a four-phase recovery handshake to the SoC and a
  timeout on each of its waits.
- Escalation by ROLLBACK_LIMIT, fatal state with both cores in reset and a
  complementary alarm pair, an APB4 register file with refusals, sticky
  events, saturating counts and an interrupt.

### Build options

The top level `mlb_ls_top` takes the parameters below.

| Parameter | Range | Default |
|---|---|---|
| NUM_INPUTS, NUM_OUTPUTS | 1 to 1,024 | 64, 64 |
| SAFE_OUT | one value per output bit | all zero |
| DELAY | 1 to 3 | 2 |
| COMPARE_GROUPS | 1 to 16 | 8 |
| NUM_CHAINS | 0, 1, 2, 4, 8, 16, 32 or 64 | 8 |
| CHAIN_LENGTH | 2 to 1,024 | 512 |
| SE_SETTLE | 1 to 15 | 4 |

NUM_CHAINS = 0 removes the scan path, the store and the shift logic, and
every rollback then restarts both cores from reset. The subsystem's file
list is `rtl/mlb_ls.f`, which also names the shared wrappers
(`mlb_clock_gate`, `mlb_reset_sync` and the one-port RAM `mlb_ram_sp`), so
the subsystem can be taken alone. Its checkers are listed in
`rtl/mlb_ls_sva.f`. Software sees it through `sw/mlb_ls_regs.h`.

### Documents

| Document | Contents |
|---|---|
| doc/ls_interface.rst | ports, stagger, compare, sequences, store, registers, reset, integration rules |
| doc/ls_design_review.rst | review findings, fixes and the tests that cover them |
| doc/ls_verification.rst | model, testbench, test plan, formal proofs |
| doc/ls_coverage.rst | code coverage method, figures and exclusions |
| doc/ls_mutants.rst | mutation testing method and results |
| doc/ls_implementation.rst | synthesis and timing results |

### Measured results

Every figure below was measured on the current RTL by the make target named
in the last column. Times are in clk cycles of the default build unless a
row says otherwise.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Area, default build, flat, without the RAM macro | under 3,500 cells (plan limit) | 2,165 cells | make synth |
| Area, default build, hierarchical, against the plan's unit budgets | 2,580 cells | 2,357 cells. mlb_ls_cmp 417 against 350, mlb_ls_seq 484 against 450 and mlb_ls_scan 351 against 350 are over, the other four within | make synth |
| Area, NUM_CHAINS = 0, flat | none | 1,398 cells | make synth |
| Worst setup slack, clk at 320 MHz, slow corner, after synthesis, both builds | 0 or more | +852.9 ps, register to register +2,280 ps or more | make synth |
| Layout, default build: nets routed, router DRC | all routed, 0 | all 3,537 routed, 0 | make pnr |
| Max-slew, max-capacitance and max-fanout violations, WC and BC, after routing | 0 | 0, 0 and 0 at both corners (worst slew 203 ps against 320 ps) | make pnr |
| Worst setup slack, WC and BC, after routing | 0 or more | +687.4 / +760.9 ps | make pnr |
| Worst hold slack, WC and BC, after routing | 0 or more | +26.3 / +1.0 ps | make pnr |
| Hold buffers | no target | 594, of them 428 on soc_in and 115 on pwdata | make pnr |
| Synthesized netlist from X in Icarus, reset, checkpoint, rollback and fatal | control outputs known, run passes | both pass | make pnr |
| Added latency on main_in and on soc_out while the pair runs, six builds | 0 cycles | 0 and 0 | make test |
| Main core's first differing output to SAFE_OUT and fault_event | at most DELAY + 2 | DELAY + 2 (3, 4 and 5 cycles at DELAY 1, 2 and 3) | make test |
| Checkpoint, quiesce acknowledge to run enable | at most 4 x 512 + 2 x 4 + 2 x 2 + 16 = 2,076 | 2,062 | make test |
| Rollback by restore, mismatch event to run enable without the SoC's waits | at most 2,084 | 2,062 | make test |
| Checkpoint and rollback, 64 chains of 1,024 | at most 4,124 and 4,132 | 4,110 and 4,110 | make test |
| Checkpoint and rollback with a pad in the last word: 1 chain of 33, 2 of 23, 4 of 9 | at most 160 and 168, 112 and 120, 64 and 72 | 146 and 146, 100 and 100, 50 and 50 | make test |
| Top-level runs from random initial state, 13 configurations | all pass | 147 of 147 | make test |
| Scan path unit bench, 7 builds | all pass | 35 of 35 | make test |
| Model tests | all pass | 55 of 55 | make test |
| RTL line and branch coverage, test-plan cover points | at least 90 %, 90 %, all | 100 % of 340 lines, 100 % of 149 branches, 90 of 90 cover points | make coverage |
| Formal proofs (stagger, isolation, store bank, shift count, checkpoint) | all proved | 17 unbounded proofs and 6 covers pass | make formal |
| Mutants (30 rows that plant, across the seven units) | all killed or proved equivalent, at most two waived | 29 killed, 1 waived | make mutants |

### Known issues

The subsystem is not released. The items below are open.

| Item | Reason |
|---|---|
| Three units over their area budgets | mlb_ls_cmp (417 cells against 350), mlb_ls_seq (484 against 450) and mlb_ls_scan (351 against 350). The total is within the plan's budget and limit. In mlb_ls_cmp each output bit still takes a flop and two gates for the hold register and the output gate, because ASAP7 has no multiplexer cell. A version with the hold register on a gated clock measured 419 cells, saved nothing and added a gated-clock register, so it was not applied. |
| Hold buffers on the SoC-side inputs | The SoC-side inputs carry the shared minimum input delay of 2 % (62.5 ps) from clk at the port, against about 210 ps of clock insertion to the flops that capture them. The layout needs 594 hold buffers, 543 of them on soc_in and pwdata, close to the flow's default repair allowance of 20 % of the instances, so `syn/ls_config.mk` raises the allowance to 40 %. The hold slack at BC is +1.0 ps. A minimum input delay that includes the SoC's own clock latency would remove most of these buffers. That is a constraint change and has not been made. |
| Gated-clock registers in an event-driven simulation | Several rarely changing registers (configuration, counts, self-test result, stored CRC, packing buffer) are clocked through clock gates. An event-driven simulator without delays can sample their data one delta late in the RTL. Verilator runs them correctly, the synthesized netlist passes its Icarus tests, and no Icarus run of the RTL has been made. |
| A core that never acknowledges the quiesce request | A checkpoint waits in CKPT_QUIESCE until the acknowledge, a mismatch or rst_n, with EVENTS.CKPT_LATE set after QUIESCE_TIMEOUT. The datasheet asks the core to answer every request. |
| Mutant row 10 waived | Removing the start clear of two scan-path counters changes no port, because the sequencer starts a shift only after the previous one's decision cycle or a reset. eqy cannot prove it, because it compares from states the sequencer never reaches. |

## Running

The tools are Verilator 5.052, Icarus Verilog 13, Yosys with read_slang,
slang, SymbiYosys and the OpenROAD flow scripts (`FLOW_HOME`). The Python
packages (cocotb, cocotbext-apb, galois, pytest) are pinned in
`dv/requirements.txt` and installed into `build/venv` by the Makefile.
kyupy 0.0.6 needs Python 3.12, so `make faultcov` creates its own venv
under `build/faultcov` from the pins in `dv/faultcov/requirements.txt`.
The scripts read the data files with Python 3.11 or later and take GNU
make 4.4 or later for the shared job slots. Verilator's C++ is compiled
through ccache (Debian's package, which `.ci/run` installs), with its cache
under `build/ccache`, so that configurations, coverage builds and mutant
copies of the same sources share their objects.

The test command, which CI runs, is:

```
make mutants coverage test formal lint elab
```

The longest targets come first, so that make starts them first. On a
clean clone with an empty HOME, `bash .ci/run` took 31 minutes on 8 cores
while two layout flows ran beside it. The last 2-core run (`taskset -c
0,1`, so JOBS was 2) took 89 minutes while other builds ran on the
machine's other cores. It was made on an earlier suite, before about 30 more
top-level runs and two bridge unit-bench tests were added across the three
blocks, and has not been repeated. A finished Verilator build keeps its
executable and drops its objects and precompiled headers, which ccache
gives back if the folder is built again, so a whole run leaves about 3 GB
under `build/`.

Each target runs every block, and `make BLOCKS=sn test` runs one. A block
is named by its data file under `dv/` (`dv/lbist.toml`, `dv/sn.toml`,
`dv/ls.toml`),
which holds its builds, runners, configurations, coverage exclusions,
formal jobs, mutant units and flow settings. Every script takes the block
as its argument and reads the rest from that file, so a new block adds a
data file and a short top runner. The runner holds the block's
configurations, file lists and testbench and leaves the rest to
`scripts/top_runner.py`, through the interface described at the head of
`dv/sn.toml`.

Make runs `JOBS` jobs at once, one per core by default (`make JOBS=2 test`
on a smaller machine). Every build, test, lint run, proof and mutant that a
script starts takes one of these slots from make's jobserver, and a
Verilator build compiles with one process, so `JOBS` bounds the whole run.
A runner started by hand counts `JOBS` slots of its own, or one per core.

Outside CI, `make synth` synthesizes and times every block, `make pnr`
runs the layout of every block, one at a time, and simulates its
synthesized netlist (`make pnr BLOCKS=sn` runs one block). `make faultcov`
measures the LBIST's fault coverage, and `make model` checks the node's
packet protocol with rumur, which it installs from Debian's packages when
it is missing.
