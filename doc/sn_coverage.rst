==================================================
Montbretia scan network node coverage datasheet
==================================================

.. sectnum::

Method
======

Code coverage of the scan network node is measured by Verilator on the
node's own testbenches. ``make coverage`` calls
``scripts/code_coverage.py sn``, which rebuilds each selected bench with
``--coverage-line --coverage-user`` under ``build/coverage_sn``, runs its
tests, merges the data of every simulation with ``verilator_coverage`` and
prints the figures. The benches, their builds, the network configurations
and the test lists are imported from the runners, so a test added to a
runner is measured without any change here. Each network test runs in a
process of its own with the runner's build arguments, seed and plusargs.
Its time limit is twice the runner's, because an instrumented model runs
slower.

The runs are listed below.

==========================  =================================================
Bench                       Builds and tests
==========================  =================================================
``dv/sn/unit/mbist``        saturate
``dv/sn/tests`` (network)   default and async, every test
``dv/sn/tests`` (network)   w8 and w32, the packet and scan tests
==========================  =================================================

The other builds are left out to keep the run short. They are the mbist
builds lat1, lat2, small and words1k, every build of the bira and bridge
benches, the network configurations mem1k and rRcC, and the w8 and w32
runs of the handshake, BIST, repair and reset tests. The bus width changes
only the link's framing and the scan host's slice placement, so w8 and w32
add nothing outside those two modules. ``scripts/code_coverage.py sn --all``
measures every build, configuration and test. On the first implementation
the runs left out added no line, branch or cover point to the listed ones. The saturate build is kept
because only its 2,048-word memory reaches the saturation of a memory's
fail count.

Only the RTL units in ``rtl/`` are counted, that is the node's units and the
shared wrappers ``mlb_clock_gate``, ``mlb_sync`` and ``mlb_reset_sync``. The
checkers in ``rtl/sva``, the testbench, the LBIST's testbench core, the
package and the interfaces are not. A point is identified by its file, line,
column and kind, and its counts are summed over every instance and every
build, so a generate branch counts once it is taken in any build.

Metrics
=======

Lines, branches and the conditions that fail the run are those of the
Montbretia-LBIST coverage datasheet (section Metrics), with the node's
files and ``dv/code_coverage/sn_exclusions.txt``. Annotated sources are
written to ``build/coverage_sn/annotated``.

A network test listed in ``dv/sn/tests/known_failures.txt`` that fails is
reported as KNOWN and does not fail the run, as in the network runner, and
its data is merged. A listed test that passes fails the run.

Every simulation starts from a random state, and the synchronized resets
reach the logic two edges after time zero. The default arms of the state
machines with unused encodings (the handshake sequencer, the clock control,
the March engine, the analysis and both halves of the bridge) are taken in
those first cycles when a state register powers up with such an encoding.
They are therefore covered and need no exclusion. The arms stay in the RTL
to give synthesis and such a power-up a defined recovery state.

Results
=======

The table gives the figures that ``scripts/code_coverage.py sn``, the
node's part of ``make coverage``, measured on the RTL committed with this
datasheet, after the exclusions of section 4. Every test of the listed runs
passed, and none is listed as a known failure.

====================  ==============  =======  ==============  ========
File                  Lines           Line     Branches        Branch
====================  ==============  =======  ==============  ========
mlb_clock_gate.sv       3 / 3         100 %      2 / 2         100 %
mlb_mbist_bira.sv     203 / 203       100 %     54 / 54        100 %
mlb_mbist_collar.sv     6 / 6         100 %      8 / 8         100 %
mlb_mbist_repair.sv    16 / 16        100 %      0 / 0         n/a
mlb_mbist_seq.sv      144 / 144       100 %     58 / 58        100 %
mlb_reset_sync.sv       3 / 3         100 %      0 / 0         n/a
mlb_sn_bridge.sv       87 / 87        100 %     36 / 36        100 %
mlb_sn_link.sv         60 / 60        100 %     18 / 18        100 %
mlb_sn_occ.sv          15 / 15        100 %      8 / 8         100 %
mlb_sn_regs.sv        215 / 215       100 %     71 / 71        100 %
mlb_sn_scan.sv        124 / 124       100 %     28 / 28        100 %
mlb_sync.sv             7 / 7         100 %      2 / 2         100 %
Total                 883 / 883       100 %    285 / 285       100 %
====================  ==============  =======  ==============  ========

Continuous assignments carry no line point, so the top level, the
collar's request select and the repair ports contribute no lines, and
their logic is checked by the model comparisons instead.

Exclusions
==========

Exclusions are kept in ``dv/code_coverage/sn_exclusions.txt`` as a file and
line followed by the reason. Every excluded point belongs to a constant
function. Verilator instruments the function body, but the function is
called only to compute a localparam at elaboration, so the point can never
be hit in simulation. The excluded functions are listed below.

====================  ==================  ===========================================
File                  Lines               Function
====================  ==================  ===========================================
mlb_mbist_bira.sv     57, 59              ``ones()``, bit count of a spare order
mlb_mbist_bira.sv     65, 67, 68          ``count_orders()``, for ``ORDERS``
mlb_mbist_bira.sv     78, 81, 82          ``build_orders()``, for ``SPARE_ORDERS``
mlb_mbist_seq.sv      38, 39              ``odd_bits()``, for ``ODD_BITS``
mlb_sn_regs.sv        68                  ``word_range()``, for the register map
mlb_sn_regs.sv        119, 121, 122, 123  ``excess_table()``, for ``EXCESS``
====================  ==================  ===========================================

Line numbers of an entry must be updated when the RTL above them moves. A
stale entry fails the run rather than excluding some other line.

Cover points
============

The node's test plan cover points are listed in
``dv/code_coverage/sn_cover_points.txt`` in the format of the LBIST's
``cover_points.txt``. The script binds one checker per module into every
instance of the module and compiles it into the coverage builds only. A
node's cover property counts only from the seventh edge of its clock in
each simulation, because the flops and the synchronized resets start from
random values and an earlier sample could show a state that no stimulus
made. A point that names a bus width or a read latency can only be hit in a
build with that parameter. The READ to a missing node is recognized by the
testbench's node_id straps (5, 17 and 42).

The groups and their hit counts in the measured run are given below.

==========================  ===========================================  ===============
Group                       Points                                       Fewest hits
==========================  ===========================================  ===============
Packet types                WRITE, READ, SCAN and reserved at bus        129 (reserved
                            widths 8, 16 and 32                          at 8 and 32)
Addressing and framing      broadcast WRITE and READ, WRITE and READ     21 (short READ)
                            to a missing node, refused READ, a packet
                            cut in its header, WRITE, READ and SCAN,
                            tail words dropped after reset, overflow
                            marker taken
Refused accesses            one point per refusal rule of the register   1 (SCAN_CTRL,
                            map, SCAN_CTRL and COMMAND, and a READ of    MBIST_CTRL and
                            an unmapped address (22 points)              MARCHk during a
                                                                         run, repair
                                                                         shift)
Commands and meets          ABORT of a run and of the scan host, ABORT   1 (W1C write and
                            in the exit of a run, W1C write and READ     READ meeting an
                            meeting a stray repair_update, a disable     update)
                            during a pulse sequence
Handshake sequencer         every state, entry and exit for scan, BIST   1 (update before
                            and APPLY, abandoned entry (also at the      the acknowledge,
                            edge quiesce_ack is seen), release with      rst_n in mid-run)
                            repair_wait (also with the update before
                            the acknowledge), rst_n in mid-scan and in
                            mid-run
repair_update and verdicts  update taken in the release and in an exit,  2 (update meeting
                            stray update, update meeting a repair        a repair write)
                            write, pass, fail, stopped and abandoned
                            verdicts
Scan host                   UNLOAD and COMPARE slices, unaligned slice,  4 (rst_n in a
                            compare pass and fail (first and later),     capture)
                            overrun by spacing and in the entry,
                            flagged and cut short, slice after an
                            overrun, SCAN while disabled, shift pulse,
                            capture at SETTLE 1 to 6, rst_n in a
                            capture
March engine                every result code, next memory, repair       1 (ABORT when the
                            found, ABORT with the start, in the test     repair is found)
                            and the verify pass, in the analysis, at
                            the decision and when the repair is found,
                            every background, six-operation and eighth
                            element, read latency 2, fail count
                            saturated, functional request passed and
                            ignored, failing read
Redundancy analysis         must-repair row and column, cell listed,     1 (list full)
                            list full, spares exhausted, covering and
                            failing order, better order found
Repair stages               chain shift, shift ignored in a run, stage   2 (shift meeting
                            write, copy, shift meeting an update,        an update)
                            active clear, load, commit and restore
Input bridge                overflow, words dropped to the next start    25 (output-side
                            of packet, marker read, input-side reset     reset)
                            alone, output-side reset alone
==========================  ===========================================  ===============

The regression missed a few points, which have their own tests in
``dv/sn/tests/test_sn_coverage_gaps.py``, run in the default configuration.
Each checks its result against the model or a rule of the datasheet.

* ``test_status_meets_update`` sends a READ of STATUS and a W1C write of
  REPAIR_STRAY with a stray repair_update sampled from two edges before to
  two edges after the READ's sample cycle and the write's commit. The READ
  must show the bit only for an update before its sample cycle, and the bit
  must stay set when the update meets the clearing write.
* ``test_fail_list_overflow`` plants 2 x SR x SC + 1 stuck cells on
  separate addresses and bits, which fill the analysis' fail list, and
  checks the run against the model, with the memory UNREPAIRABLE.
* ``test_abort_across_pass_end`` commits an ABORT at every edge from one
  edge before the last read of a pass through the drain, and bisects the
  analysis up to the exit. The memory must read NOT_RUN with its stages
  restored before the cycle in which the pass is decided and keep its code
  from that cycle on, with the change happening once. It does so for a FAIL
  after the test pass and a REPAIRED after the verify pass, and checks that
  every ABORT between the test pass and the verify pass leaves NOT_RUN.
  These runs bring an ABORT into the engine's drain, which no other test
  reaches, and into its analysis, pass-start and element states, which only
  the mbist unit bench reached before.

The measured run took 11 minutes on five job slots of a machine shared
with other jobs, builds included, and an earlier run took 13 minutes on
two cores. A run with
``--all`` on the node's first implementation took 38 minutes on eight cores
and gave the same figures as the default run of that time. It was not
repeated on the current RTL.
