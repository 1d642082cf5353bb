# ============================================================================
# test_mlb_seq.py : sequencer and clock controller unit tests
# ============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.utils import get_sim_time
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

WINDOW_SIG_EN = int(os.environ.get("MLB_WINDOW_SIG_EN", "1"))
EDT_EN = int(os.environ.get("MLB_EDT_EN", "1"))
MAX_CHAIN_LENGTH = int(os.environ.get("MLB_MAX_CHAIN_LENGTH", "1024"))

CLK_PERIOD_PS = 3124
RING_DEPTH = 16
MASK32 = 0xFFFFFFFF
ENTRY_LIMIT = 24
ABORT_LIMIT = 4

# ----------------------------------------------------------------------------
# Result codes
# ----------------------------------------------------------------------------
CODE_NONE = 0
CODE_PASS = 1
CODE_FAIL = 2
CODE_ABORTED = 3
CODE_ERR_ZERO_SEED = 4
CODE_ERR_CHAIN_LENGTH = 5
CODE_ERR_WINDOW_COUNT = 6
CODE_ERR_WINDOW_PATTERNS = 7
CODE_ERR_SETTLE = 8
CODE_ERR_MODE = 9

# levels and strobes sampled in the middle of every clk cycle
TRACED = [
    "core_scan_en",
    "isolate",
    "quiesce_req",
    "quiesce_ack",
    "core_reset_req",
    "core_reset_ack",
    "prpg_load",
    "prpg_step",
    "misr_sample",
    "misr_clear",
    "mask_load",
    "reload_event",
    "done_event",
    "idle",
    "armed",
    "set_held",
    "edt_active",
    "edt_mode",
    "edt_shift_tick",
    "cmd_start",
    "cmd_abort",
    "cmd_arm",
    "edt_aligned",
    "code",
]


def misr_mix(value, index):
    """Stand-in compaction step, only its order sensitivity matters."""
    return ((value * 0x01000193) ^ (index * 0x9E3779B1) ^ (value >> 7)) & MASK32


def window_signatures(length, windows, patterns):
    """Signatures from the sample count rule: no sample in the first load."""
    per_window = length * patterns
    signatures = []
    value = 0
    for window in range(windows):
        if WINDOW_SIG_EN:
            value = 0
        for sample in range(window * per_window + 1, (window + 1) * per_window + 1):
            value = misr_mix(value, sample)
        signatures.append(value)
    return signatures


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.trace = {}
        self.edge = 0
        self.mid = {name: 0 for name in TRACED}
        self.pending = dict(self.mid)
        self.recorded = Event()
        self.quiesce_delay = 3
        self.reset_delay = 3
        self.auto_quiesce = True
        self.auto_reset = True
        self.history = deque(maxlen=64)
        self.misr = 0
        self.samples = 0
        self.first_edge_time = None

    # ------------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        self.configure(length=4, windows=1, patterns=1, settle=2, expected=0)
        for name in ["cmd_start", "cmd_abort", "cmd_arm", "ring_push", "ring_pop"]:
            getattr(dut, name).value = 0
        dut.ring_wdata.value = 0
        dut.quiesce_ack.value = 0
        dut.core_reset_ack.value = 0
        dut.seed_zero.value = 0
        dut.misr.value = 0
        dut.edt_aligned.value = 0
        dut.extest_in.value = 0
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._responder())
        await self.reset()

    def configure(self, length, windows, patterns, settle, reload=0, mode=0, expected=None):
        dut = self.dut
        dut.chain_length.value = length
        dut.window_count.value = windows
        dut.window_patterns.value = patterns
        dut.settle.value = settle
        dut.reload.value = reload
        dut.mode.value = mode
        if expected is not None:
            dut.expected.value = expected

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await self.wait_for(lambda mid: mid["idle"], 200, "post-reset release")

    # ------------------------------------------------------------------------
    # Monitor, handshake responder and MISR stand-in
    # ------------------------------------------------------------------------
    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            mid = {name: int(getattr(dut, name).value) for name in TRACED}
            self.pending = mid
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.edge += 1
            if self.first_edge_time is None:
                self.first_edge_time = get_sim_time("ps")
            mid["pulse"] = int(dut.core_clk.value)
            mid["rst_n"] = int(dut.rst_n.value)
            self.trace[self.edge] = mid
            self.mid = mid
            event, self.recorded = self.recorded, Event()
            event.set()

    async def _responder(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            # values of the cycle that this edge ends
            mid = self.pending
            self.history.append((mid["quiesce_req"], mid["core_reset_req"]))
            if self.auto_quiesce and len(self.history) >= self.quiesce_delay:
                dut.quiesce_ack.value = self.history[-self.quiesce_delay][0]
            if self.auto_reset and len(self.history) >= self.reset_delay:
                dut.core_reset_ack.value = self.history[-self.reset_delay][1]
            if mid["misr_clear"]:
                self.misr = 0
            elif mid["misr_sample"]:
                self.samples += 1
                self.misr = misr_mix(self.misr, self.samples)
            dut.misr.value = self.misr

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def now_edge(self):
        """Number of the clk edge being processed, from the simulation time."""
        return 1 + round((get_sim_time("ps") - self.first_edge_time) / CLK_PERIOD_PS)

    async def strobe(self, name):
        """High for exactly one clk cycle, returns the edge that ends it."""
        signal = getattr(self.dut, name)
        await RisingEdge(self.dut.clk)
        signal.value = 1
        await RisingEdge(self.dut.clk)
        signal.value = 0
        return self.now_edge()

    async def wait_for(self, predicate, limit, what):
        for _ in range(limit):
            await self.recorded.wait()
            if predicate(self.mid):
                edge = self.edge
                await RisingEdge(self.dut.clk)
                return edge
        raise AssertionError(f"watchdog: {what} not seen within {limit} cycles")

    async def push(self, word):
        await RisingEdge(self.dut.clk)
        self.dut.ring_push.value = 1
        self.dut.ring_wdata.value = word
        await RisingEdge(self.dut.clk)
        self.dut.ring_push.value = 0

    async def pop(self):
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        head = int(self.dut.ring_head.value)
        await RisingEdge(self.dut.clk)
        self.dut.ring_pop.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.ring_pop.value = 0
        return head

    async def load_expected(self, signatures):
        if WINDOW_SIG_EN:
            for word in signatures:
                await self.push(word)
        else:
            self.dut.expected.value = signatures[-1]

    async def wait_done(self, limit, what):
        """Wait for the done event and the edge at which the verdict shows."""
        done = await self.wait_for(lambda mid: mid["done_event"], limit, what)
        await self.cycles(1)
        return done

    async def run(self, length, windows, patterns, settle, reload=0, mode=0, limit=None):
        """Start a run and wait for its done event, returns the start edge."""
        self.configure(length, windows, patterns, settle, reload, mode)
        self.samples = 0
        begin = await self.strobe("cmd_start")
        if limit is None:
            limit = 400 + windows * patterns * (4 * length + settle + 2) + 4 * length
        await self.wait_done(limit, "done_event")
        return begin

    # ------------------------------------------------------------------------
    # Trace queries
    # ------------------------------------------------------------------------
    def after(self, name, edge):
        """Value that a flop output holds after the given edge."""
        return self.trace[edge + 1][name]

    def edges(self, name, first, last):
        return [edge for edge in range(first, last + 1) if self.trace[edge][name]]

    def rises(self, name, first, last):
        return [
            edge
            for edge in range(first, last)
            if self.after(name, edge) and not self.after(name, edge - 1)
        ]

    def falls(self, name, first, last):
        return [
            edge
            for edge in range(first, last)
            if not self.after(name, edge) and self.after(name, edge - 1)
        ]


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


# ============================================================================
# Checks from the run sequence
# ============================================================================
def check_run(bench, begin, length, settle, loads_expected, stalls=(), reseeds=()):
    """Pattern timing, entry and exit order of one completed run."""
    end = bench.edge - 1
    isolate_on = bench.rises("isolate", begin, end)
    assert len(isolate_on) == 1, f"isolate rises {isolate_on}"
    entry = isolate_on[0]

    loads = bench.rises("core_scan_en", entry, end)
    assert len(loads) == loads_expected, f"{len(loads)} loads, expected {loads_expected}"
    assert loads[0] - entry <= ENTRY_LIMIT, f"first load {loads[0] - entry} cycles after isolate"

    # core clock runs up to the edge after isolate, then only the pattern pulses
    assert bench.trace[entry]["pulse"] and bench.trace[entry + 1]["pulse"]
    expected_pulses = set()
    expected_steps = set()
    expected_samples = set()
    for index, start in enumerate(loads):
        for shift in range(1, length + 1):
            expected_pulses.add(start + 4 * shift - 1)
            expected_steps.add(start + 4 * shift)
            if index > 0:
                expected_samples.add(start + 4 * shift - 2)
        for edge in range(start, start + 4 * length):
            assert bench.after("core_scan_en", edge), f"scan enable low at {edge} in load {index}"
        assert not bench.after("core_scan_en", start + 4 * length)
        if index + 1 < len(loads):
            expected_pulses.add(start + 4 * length + settle)
            expected_pulses.add(start + 4 * length + settle + 1)
            period = loads[index + 1] - start
            if index + 1 not in stalls:
                assert period == 4 * length + settle + 2, f"pattern period {period} at load {index}"
            else:
                assert period > 4 * length + settle + 2

    last = loads[-1] + 4 * length
    actual_pulses = set(bench.edges("pulse", entry + 2, last))
    assert actual_pulses == expected_pulses, (
        f"pulses differ: extra {sorted(actual_pulses - expected_pulses)[:8]}, "
        f"missing {sorted(expected_pulses - actual_pulses)[:8]}"
    )
    assert set(bench.edges("prpg_step", entry, last)) == expected_steps
    assert set(bench.edges("misr_sample", entry, last)) == expected_samples

    # entry loads the set once before the first shift
    assert bench.edges("prpg_load", entry, loads[0]) == [entry + 1]
    assert bench.edges("misr_clear", entry, loads[0]) == [entry + 1]
    assert bench.edges("mask_load", entry, loads[0]) == [entry + 1]
    assert bench.edges("reload_event", entry, loads[0]) == [entry + 1]
    reload_loads = [edge for edge in bench.edges("prpg_load", loads[0], last)]
    assert reload_loads == [loads[index] for index in reseeds], f"reseeds at {reload_loads}"

    check_exit(bench, last, end)
    return entry, loads


def check_exit(bench, last, end):
    """Exit order after the last scan activity of a run."""
    reset_on = bench.rises("core_reset_req", last, end)
    assert len(reset_on) == 1, f"core_reset_req rises {reset_on}"
    free = [edge for edge in bench.edges("pulse", last + 1, end)]
    assert free and free[0] <= reset_on[0], "core clock not free before core_reset_req"
    assert not bench.after("core_scan_en", reset_on[0])

    isolate_off = bench.falls("isolate", last, end)
    assert len(isolate_off) == 1
    assert bench.trace[isolate_off[0]]["core_reset_ack"], "isolation released outside core reset"
    reset_off = bench.falls("core_reset_req", last, end)
    assert reset_off == [isolate_off[0] + 1], "core_reset_req not dropped the cycle after isolate"

    quiesce_off = bench.falls("quiesce_req", last, end)
    assert len(quiesce_off) == 1
    assert quiesce_off[0] > reset_off[0]
    assert not bench.trace[quiesce_off[0]]["core_reset_ack"], "quiesce dropped before reset ack low"

    done = bench.edges("done_event", last, end + 1)
    assert len(done) == 1, f"done events {done}"
    assert done[0] > quiesce_off[0]
    assert not bench.trace[done[0]]["quiesce_ack"], "done before quiesce_ack low"
    assert bench.trace[done[0] + 1]["idle"]


def check_verdict(bench, code, fail_map=0, first_fail=0):
    dut = bench.dut
    assert int(dut.code.value) == code, f"code {int(dut.code.value)}, expected {code}"
    assert int(dut.fail_map.value) == fail_map, f"fail map {int(dut.fail_map.value):#x}"
    assert int(dut.first_fail.value) == first_fail
    assert int(dut.lbist_pass.value) == (code == CODE_PASS)
    assert int(dut.lbist_fail.value) == (code == CODE_FAIL)
    assert int(dut.pass_.value if hasattr(dut, "pass_") else dut.lbist_pass.value) == (code == CODE_PASS)
    assert int(dut.idle.value) == 1
    assert int(dut.armed.value) == 0


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def pattern_timing(dut):
    """Cycle-exact load, capture and window timing over L, S, W and P."""
    bench = await new_bench(dut)
    cases = [(1, 1, 1, 1), (2, 1, 2, 2), (1, 6, 3, 1), (2, 2, 1, 3), (5, 4, 2, 2), (3, 3, 4, 1)]
    for length, settle, windows, patterns in cases:
        signatures = window_signatures(length, windows, patterns)
        await bench.load_expected(signatures)
        begin = await bench.run(length, windows, patterns, settle)
        check_run(bench, begin, length, settle, windows * patterns + 1)
        check_verdict(bench, CODE_PASS)
        assert bench.samples == windows * patterns * length


@cocotb.test()
async def config_errors(dut):
    """Every refused configuration and the order of the checks."""
    bench = await new_bench(dut)
    good = dict(length=2, windows=1, patterns=1, settle=1)
    cases = [
        (dict(good, seed_zero=1), CODE_ERR_ZERO_SEED),
        (dict(good, length=0), CODE_ERR_CHAIN_LENGTH),
        (dict(good, length=MAX_CHAIN_LENGTH + 1), CODE_ERR_CHAIN_LENGTH),
        (dict(good, windows=0), CODE_ERR_WINDOW_COUNT),
        (dict(good, windows=17), CODE_ERR_WINDOW_COUNT),
        (dict(good, patterns=0), CODE_ERR_WINDOW_PATTERNS),
        (dict(good, settle=0), CODE_ERR_SETTLE),
        (dict(good, settle=7), CODE_ERR_SETTLE),
        (dict(good, seed_zero=1, length=0, windows=0, patterns=0, settle=0), CODE_ERR_ZERO_SEED),
        (dict(good, length=0, windows=0, patterns=0, settle=0), CODE_ERR_CHAIN_LENGTH),
        (dict(good, windows=0, patterns=0, settle=0), CODE_ERR_WINDOW_COUNT),
        (dict(good, patterns=0, settle=7), CODE_ERR_WINDOW_PATTERNS),
    ]
    if EDT_EN:
        # zero seed is only checked in LBIST mode
        cases.append((dict(good, seed_zero=1, settle=0, mode=1), CODE_ERR_SETTLE))
    else:
        cases.append((dict(good, mode=1), CODE_ERR_MODE))
        cases.append((dict(good, mode=1, settle=0), CODE_ERR_SETTLE))
    for setting, code in cases:
        setting = dict(setting)
        dut.seed_zero.value = setting.pop("seed_zero", 0)
        mode = setting.pop("mode", 0)
        bench.configure(**setting, mode=mode)
        begin = await bench.strobe("cmd_start")
        done = await bench.wait_done(20, "refused start")
        check_verdict(bench, code)
        for name in ["quiesce_req", "isolate", "core_reset_req", "core_scan_en"]:
            assert not bench.edges(name, begin, done), f"{name} moved on a refused start"
        assert not bench.edges("prpg_load", begin, done)
    dut.seed_zero.value = 0
    bench.configure(length=1, windows=1, patterns=1, settle=1)
    await bench.load_expected(window_signatures(1, 1, 1))
    await bench.run(1, 1, 1, 1)
    check_verdict(bench, CODE_PASS)


@cocotb.test()
async def abort_in_quiesce_wait(dut):
    """Abort before quiesce_ack: request held until the ack, no isolation."""
    bench = await new_bench(dut)
    bench.auto_quiesce = False
    bench.configure(length=2, windows=1, patterns=1, settle=2)
    begin = await bench.strobe("cmd_start")
    await bench.cycles(5)
    await bench.strobe("cmd_abort")
    await bench.cycles(10)
    assert bench.mid["quiesce_req"], "quiesce_req dropped before the ack"
    dut.quiesce_ack.value = 1
    await bench.wait_for(lambda mid: not mid["quiesce_req"], 10, "quiesce_req drop")
    await bench.cycles(6)
    assert not bench.mid["done_event"] and not bench.mid["idle"]
    dut.quiesce_ack.value = 0
    done = await bench.wait_done(10, "done")
    check_verdict(bench, CODE_ABORTED)
    assert not bench.edges("isolate", begin, done)
    assert not bench.edges("core_reset_req", begin, done)
    assert all(bench.trace[edge]["pulse"] for edge in range(begin, done))
    bench.auto_quiesce = True


@cocotb.test()
async def abort_in_entry(dut):
    """Abort in the entry cycle and in the ring rotation ends through the exit."""
    bench = await new_bench(dut)
    delays = [0, 3] if WINDOW_SIG_EN else [0]
    for delay in delays:
        bench.auto_quiesce = False
        bench.configure(length=3, windows=2, patterns=1, settle=2)
        await bench.strobe("cmd_start")
        await bench.wait_for(lambda mid: mid["quiesce_req"], 10, "quiesce_req")
        dut.quiesce_ack.value = 1
        await bench.cycles(delay)
        abort_edge = await bench.strobe("cmd_abort")
        bench.auto_quiesce = True
        await bench.wait_done(200, "done")
        check_verdict(bench, CODE_ABORTED)
        assert bench.rises("isolate", abort_edge - delay - 3, abort_edge)
        assert not bench.edges("core_scan_en", abort_edge - delay - 3, bench.edge)
        check_exit(bench, abort_edge, bench.edge - 1)
        reset_on = bench.rises("core_reset_req", abort_edge, bench.edge)[0]
        assert reset_on - abort_edge <= ABORT_LIMIT


@cocotb.test()
async def abort_in_load(dut):
    """Abort at every phase of a shift cycle stops after the next pulse."""
    bench = await new_bench(dut)
    for offset in range(0, 8):
        bench.configure(length=6, windows=1, patterns=2, settle=3)
        await bench.strobe("cmd_start")
        await bench.wait_for(lambda mid: mid["core_scan_en"], 60, "load")
        # the second load compacts, so abort in its middle
        await bench.wait_for(lambda mid: not mid["core_scan_en"], 60, "capture")
        await bench.wait_for(lambda mid: mid["core_scan_en"], 60, "second load")
        await bench.cycles(4 + offset)
        abort_edge = await bench.strobe("cmd_abort")
        await bench.wait_done(200, "done")
        check_verdict(bench, CODE_ABORTED)
        scan_off = bench.falls("core_scan_en", abort_edge - 1, bench.edge)[0]
        assert scan_off - abort_edge <= ABORT_LIMIT, f"abort took {scan_off - abort_edge} cycles"
        shift_pulses = [e for e in bench.edges("pulse", abort_edge, scan_off)]
        assert len(shift_pulses) <= 1
        # no shift cycle is cut: the exit starts right after a step edge
        assert bench.trace[scan_off]["prpg_step"]
        check_exit(bench, scan_off, bench.edge - 1)


@cocotb.test()
async def abort_in_capture(dut):
    """Abort around the launch pulse never separates it from the capture."""
    bench = await new_bench(dut)
    length, settle = 2, 6
    # abort strobe in the cycle that ends at launch + offset
    for offset in [-3, -1, 0, 1]:
        bench.configure(length=length, windows=1, patterns=2, settle=settle)
        await bench.strobe("cmd_start")
        await bench.wait_for(lambda mid: mid["core_scan_en"], 60, "load")
        scan_off = await bench.wait_for(lambda mid: not mid["core_scan_en"], 60, "capture")
        fell = scan_off - 1
        launch = fell + settle
        target = launch + offset
        while bench.now_edge() < target - 1:
            await RisingEdge(dut.clk)
        dut.cmd_abort.value = 1
        await RisingEdge(dut.clk)
        dut.cmd_abort.value = 0
        abort_edge = bench.now_edge()
        await bench.wait_done(200, "done")
        check_verdict(bench, CODE_ABORTED)
        assert abort_edge == target
        if offset >= -1:
            # the launch enable is set in the cycle before the launch edge
            assert not bench.edges("pulse", fell + 1, launch - 1), "pulse during settle"
            assert bench.trace[launch]["pulse"] and bench.trace[launch + 1]["pulse"]
        assert not bench.rises("core_scan_en", fell, bench.edge)
        reset_on = bench.rises("core_reset_req", fell, bench.edge)[0]
        assert reset_on - abort_edge <= ABORT_LIMIT + 1
        check_exit(bench, fell, bench.edge - 1)


@cocotb.test()
async def reload_arm_early(dut):
    """ARM before the boundary: no stall, reseed and remask at the boundary."""
    bench = await new_bench(dut)
    length, settle, windows, patterns = 2, 2, 3, 2
    await bench.load_expected(window_signatures(length, windows, patterns))
    bench.configure(length, windows, patterns, settle, reload=1)
    bench.samples = 0
    begin = await bench.strobe("cmd_start")
    for window in range(1, windows):
        await bench.wait_for(lambda mid: mid["core_scan_en"], 100, "load")
        await bench.cycles(3)
        assert not bench.mid["set_held"] and not bench.mid["armed"]
        arm_edge = await bench.strobe("cmd_arm")
        await bench.cycles(2)
        assert bench.trace[arm_edge + 1]["armed"] and bench.trace[arm_edge + 1]["set_held"]
        reload_edge = await bench.wait_for(lambda mid: mid["reload_event"], 200, "reload")
        await bench.cycles(2)
        assert not bench.trace[reload_edge + 1]["armed"]
    await bench.wait_done(400, "done")
    check_verdict(bench, CODE_PASS)
    loads = bench.rises("core_scan_en", begin, bench.edge)
    reseeds = [window * patterns for window in range(1, windows)]
    check_run(bench, begin, length, settle, windows * patterns + 1, reseeds=reseeds)
    # remask at the end of the first load of each new window
    for index in reseeds:
        start = loads[index]
        assert bench.edges("mask_load", start, start + 4 * length + settle) == [start + 4 * length]
        assert bench.edges("reload_event", start, start + 4 * length) == [start + 4 * length]


@cocotb.test()
async def reload_arm_late(dut):
    """ARM after the boundary: the boundary stalls with the clock stopped."""
    bench = await new_bench(dut)
    length, settle, windows, patterns = 1, 1, 2, 1
    await bench.load_expected(window_signatures(length, windows, patterns))
    bench.configure(length, windows, patterns, settle, reload=1)
    bench.samples = 0
    begin = await bench.strobe("cmd_start")
    await bench.wait_for(lambda mid: mid["core_scan_en"], 100, "load")
    await bench.wait_for(lambda mid: not mid["core_scan_en"], 100, "capture")
    await bench.cycles(30)
    stall_end = bench.edge
    await bench.strobe("cmd_arm")
    await bench.wait_done(400, "done")
    check_verdict(bench, CODE_PASS)
    loads = bench.rises("core_scan_en", begin, bench.edge)
    assert loads[1] > stall_end
    check_run(bench, begin, length, settle, 3, stalls=(1,), reseeds=(1,))
    assert not bench.edges("pulse", loads[0] + 4 * length + settle + 2, loads[1])


@cocotb.test()
async def reload_zero_seed(dut):
    """An armed zero seed ends the run with the zero-seed code."""
    bench = await new_bench(dut)
    bench.configure(length=2, windows=2, patterns=1, settle=2, reload=1)
    begin = await bench.strobe("cmd_start")
    await bench.wait_for(lambda mid: mid["core_scan_en"], 100, "load")
    dut.seed_zero.value = 1
    await bench.strobe("cmd_arm")
    await bench.wait_done(400, "done")
    dut.seed_zero.value = 0
    check_verdict(bench, CODE_ERR_ZERO_SEED)
    loads = bench.rises("core_scan_en", begin, bench.edge)
    assert len(loads) == 1
    check_exit(bench, loads[0] + 8, bench.edge - 1)


@cocotb.test()
async def abort_in_boundary_wait(dut):
    """Abort while a boundary waits for ARM is taken at once."""
    bench = await new_bench(dut)
    bench.configure(length=2, windows=2, patterns=1, settle=2, reload=1)
    await bench.strobe("cmd_start")
    await bench.wait_for(lambda mid: mid["core_scan_en"], 100, "load")
    await bench.wait_for(lambda mid: not mid["core_scan_en"], 100, "capture")
    await bench.cycles(20)
    abort_edge = await bench.strobe("cmd_abort")
    await bench.wait_done(200, "done")
    check_verdict(bench, CODE_ABORTED)
    first_free = bench.edges("pulse", abort_edge, bench.edge)[0]
    assert first_free - abort_edge <= 2
    check_exit(bench, abort_edge, bench.edge - 1)


@cocotb.test()
async def abort_in_exit(dut):
    """Abort once the exit has begun has no effect on the verdict."""
    bench = await new_bench(dut)
    bench.reset_delay = 12
    await bench.load_expected(window_signatures(1, 1, 1))
    bench.configure(length=1, windows=1, patterns=1, settle=1)
    bench.samples = 0
    await bench.strobe("cmd_start")
    await bench.wait_for(lambda mid: mid["core_reset_req"], 200, "exit")
    await bench.strobe("cmd_abort")
    await bench.wait_done(200, "done")
    check_verdict(bench, CODE_PASS)
    bench.reset_delay = 3


@cocotb.test()
async def ring_push_pop(dut):
    """Push drops the head, sixteen pops return every entry in order."""
    if not WINDOW_SIG_EN:
        assert int(dut.ring_head.value) == 0
        return
    bench = await new_bench(dut)
    rng = random.Random(7)
    words = [rng.getrandbits(32) for _ in range(RING_DEPTH + 3)]
    for word in words:
        await bench.push(word)
    expected = words[-RING_DEPTH:]
    for _ in range(2):
        got = [await bench.pop() for _ in range(RING_DEPTH)]
        assert got == expected


@cocotb.test()
async def ring_after_full_run(dut):
    """W = 4 after W = 16 compares the last four pushes oldest first."""
    bench = await new_bench(dut)
    length, settle = 1, 1
    full = window_signatures(length, 16, 1)
    await bench.load_expected(full)
    await bench.run(length, 16, 1, settle)
    check_verdict(bench, CODE_PASS)

    short = window_signatures(2, 4, 1)
    await bench.load_expected(short)
    await bench.run(2, 4, 1, settle)
    check_verdict(bench, CODE_PASS)
    if WINDOW_SIG_EN:
        got = [await bench.pop() for _ in range(RING_DEPTH)]
        assert got == short + full[4:], "ring order after the run"


@cocotb.test()
async def compare_fail_map(dut):
    """A wrong expected word sets its fail bit and FIRST_FAIL."""
    bench = await new_bench(dut)
    length, windows, patterns = 2, 5, 2
    signatures = window_signatures(length, windows, patterns)
    wrong = list(signatures)
    if WINDOW_SIG_EN:
        wrong[3] ^= 1 << 9
        wrong[1] ^= 1
        await bench.load_expected(wrong)
        await bench.run(length, windows, patterns, 2)
        check_verdict(bench, CODE_FAIL, fail_map=0b01010, first_fail=1)
        got = [await bench.pop() for _ in range(RING_DEPTH)]
        assert got[:windows] == signatures
    else:
        dut.expected.value = signatures[-1] ^ 0x80000000
        await bench.run(length, windows, patterns, 2)
        check_verdict(bench, CODE_FAIL, fail_map=1, first_fail=0)
    await bench.load_expected(signatures)
    await bench.run(length, windows, patterns, 2)
    check_verdict(bench, CODE_PASS)


@cocotb.test()
async def reset_in_run(dut):
    """rst_n in mid-load keeps the core in reset until the release is done."""
    bench = await new_bench(dut)
    bench.configure(length=8, windows=2, patterns=2, settle=2)
    await bench.strobe("cmd_start")
    await bench.wait_for(lambda mid: mid["core_scan_en"], 100, "load")
    await bench.cycles(5)
    bench.auto_reset = False
    dut.core_reset_ack.value = 0
    dut.rst_n.value = 0
    await bench.cycles(3)
    dut.rst_n.value = 1
    await bench.cycles(1)
    low = bench.edge
    await bench.cycles(12)
    for edge in range(low + 1, bench.edge):
        mid = bench.trace[edge]
        assert mid["isolate"] and mid["core_reset_req"] and not mid["idle"]
        assert mid["pulse"] and not mid["core_scan_en"] and not mid["quiesce_req"]
    assert int(dut.code.value) == CODE_NONE
    dut.core_reset_ack.value = 1
    await bench.wait_for(lambda mid: not mid["isolate"], 10, "isolate release")
    await bench.cycles(6)
    assert not bench.mid["idle"]
    dut.core_reset_ack.value = 0
    idle = await bench.wait_for(lambda mid: mid["idle"], 10, "idle")
    await bench.cycles(4)
    isolate_off = bench.falls("isolate", low, idle)
    assert bench.falls("core_reset_req", low, idle) == [isolate_off[0] + 1]
    assert not bench.edges("done_event", low, idle + 2)
    bench.auto_reset = True
    await bench.load_expected(window_signatures(1, 1, 1))
    await bench.run(1, 1, 1, 1)
    check_verdict(bench, CODE_PASS)


@cocotb.test()
async def edt_session(dut):
    """EDT mode waits for the tester marker and ticks with the PRPG steps."""
    bench = await new_bench(dut)
    if not EDT_EN:
        return
    length, settle = 2, 2
    await bench.load_expected(window_signatures(length, 1, 2))
    bench.configure(length, 1, 2, settle, mode=1)
    bench.samples = 0
    begin = await bench.strobe("cmd_start")
    await bench.wait_for(lambda mid: mid["isolate"], 40, "isolate")
    await bench.cycles(30)
    assert not bench.mid["core_scan_en"] and bench.mid["edt_active"] and bench.mid["edt_mode"]
    marker = await bench.strobe("edt_aligned")
    await bench.wait_done(400, "done")
    check_verdict(bench, CODE_PASS)
    loads = bench.rises("core_scan_en", begin, bench.edge)
    assert loads[0] == marker
    end = bench.edge
    assert bench.edges("edt_shift_tick", begin, end) == bench.edges("prpg_step", begin, end)
    assert not bench.mid["edt_active"]


@cocotb.test()
async def extest_stops_clock(dut):
    """Inward EXTEST stops the free-running core clock outside a run."""
    bench = await new_bench(dut)
    dut.extest_in.value = 1
    await bench.cycles(4)
    first = bench.edge
    await bench.cycles(10)
    assert not bench.edges("pulse", first + 1, bench.edge)
    assert int(dut.extest_sync.value) == 1
    dut.extest_in.value = 0
    await bench.cycles(4)
    first = bench.edge
    await bench.cycles(10)
    assert len(bench.edges("pulse", first + 1, bench.edge)) == 10


@cocotb.test()
async def code_holds_until_done(dut):
    """CODE reads NONE from START until the done event, then the result."""
    bench = await new_bench(dut)

    # abort in mid-load
    bench.configure(length=6, windows=1, patterns=2, settle=3)
    begin = await bench.strobe("cmd_start")
    await bench.wait_for(lambda mid: mid["core_scan_en"], 60, "load")
    await bench.cycles(5)
    await bench.strobe("cmd_abort")
    done = await bench.wait_done(200, "done")
    codes = [bench.trace[edge]["code"] for edge in range(begin + 1, done + 1)]
    assert all(code == CODE_NONE for code in codes), f"code before done: {sorted(set(codes))}"
    assert bench.trace[done + 1]["code"] == CODE_ABORTED

    # abort once the exit has begun
    bench.reset_delay = 12
    await bench.load_expected(window_signatures(1, 1, 1))
    bench.configure(length=1, windows=1, patterns=1, settle=1)
    bench.samples = 0
    begin = await bench.strobe("cmd_start")
    await bench.wait_for(lambda mid: mid["core_reset_req"], 200, "exit")
    await bench.strobe("cmd_abort")
    done = await bench.wait_done(200, "done")
    codes = [bench.trace[edge]["code"] for edge in range(begin + 1, done + 1)]
    assert all(code == CODE_NONE for code in codes), f"code before done: {sorted(set(codes))}"
    assert bench.trace[done + 1]["code"] == CODE_PASS
    bench.reset_delay = 3


@cocotb.test()
async def set_held_until_entry(dut):
    """The next-window set is held from START until the entry has loaded it."""
    bench = await new_bench(dut)
    bench.auto_quiesce = False
    await bench.load_expected(window_signatures(2, 1, 1))
    bench.configure(length=2, windows=1, patterns=1, settle=2)
    bench.samples = 0
    begin = await bench.strobe("cmd_start")
    await bench.cycles(10)
    held = [bench.trace[edge]["set_held"] for edge in range(begin + 1, bench.edge + 1)]
    assert all(held), "set released before the quiesce acknowledge"

    dut.quiesce_ack.value = 1
    loaded = await bench.wait_for(lambda mid: mid["mask_load"], 40, "entry mask load")
    assert all(bench.trace[edge]["set_held"] for edge in range(begin + 1, loaded + 1)), \
        "set released before the entry loaded it"
    await bench.cycles(3)
    assert not bench.mid["set_held"], "set still held after the entry loaded it"
    bench.auto_quiesce = True
    await bench.wait_done(400, "done")
    check_verdict(bench, CODE_PASS)

    # a refused start releases the set by its done event
    bench.configure(length=0, windows=1, patterns=1, settle=2)
    await bench.strobe("cmd_start")
    done = await bench.wait_done(20, "refused start")
    check_verdict(bench, CODE_ERR_CHAIN_LENGTH)
    assert not bench.trace[done + 1]["set_held"], "set held after a refused start"
