# =============================================================================
# test_ls_netlist.py : gate-level lockstep runs from unknown state
# =============================================================================

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.types import Logic, LogicArray

# The netlist is the default build.
NUM_INPUTS = 64
NUM_OUTPUTS = 64
SAFE_OUT = 0
DELAY = 2
GROUPS = 8
CHAINS = 8
LENGTH = 512
SETTLE = 4
PAD_CYCLES = 0
POST = max(SETTLE, PAD_CYCLES + 2)

CLK_PERIOD_PS = 3125
RESET_CYCLES = 10
RECOVERY_LAG = 3

REG = {
    "ID": 0x00, "CONFIG": 0x04, "CTRL": 0x08, "CKPT_INTERVAL": 0x0C, "QUIESCE_TIMEOUT": 0x10,
    "RECOVERY_TIMEOUT": 0x14, "COMMAND": 0x18, "STATUS": 0x1C, "EVENTS": 0x20, "FIRST_MISMATCH": 0x24,
    "SELFTEST_RESULT": 0x28, "CKPT_COUNT": 0x2C, "ROLLBACK_COUNT": 0x30, "MISMATCH_COUNT": 0x34,
}

# reset values of the register map
RESET_VALUES = {
    "ID": 0x4D4C5301,
    "CONFIG": DELAY | (GROUPS - 1) << 4 | CHAINS << 8 | LENGTH << 16 | SETTLE << 28,
    "CTRL": 0x00000001,
    "CKPT_INTERVAL": 0,
    "QUIESCE_TIMEOUT": 0x3FF,
    "RECOVERY_TIMEOUT": 0x3FF,
    "COMMAND": 0,
    "EVENTS": 0,
    "FIRST_MISMATCH": 0,
    "SELFTEST_RESULT": 0,
    "CKPT_COUNT": 0,
    "ROLLBACK_COUNT": 0,
    "MISMATCH_COUNT": 0,
}

CMD_CKPT = 1 << 0
ST_RUN = 0
ST_FATAL = 15
CAUSE_LIMIT = 1
STATUS_BANK_VALID = 1 << 4
STATUS_BANK_CURRENT = 1 << 5
STATUS_COMPARE_ON = 1 << 14
EV_CKPT_DONE = 1 << 0
EV_ROLLBACK_DONE = 1 << 3
EV_FATAL = 1 << 5

# Outputs whose value matters whatever the other outputs show. The others
# (prdata, main_in, checker_in, both scan_in) are data, qualified by pready,
# soc_in or a shift pulse.
CONTROL_OUTPUTS = ("pready", "pslverr", "irq", "soc_out", "recovery_req", "fault_event", "alarm_p", "alarm_n",
                   "main_clk", "main_rst_n", "main_quiesce_req", "main_scan_en")
CHECKER_OUTPUTS = ("checker_clk", "checker_rst_n", "checker_quiesce_req", "checker_scan_en")
SAMPLED = CONTROL_OUTPUTS + CHECKER_OUTPUTS + ("prdata", "checker_in", "main_scan_in", "checker_scan_in",
                                              "main_out", "main_quiesce_ack")

# Inputs left unknown through the reset test, all of them data or APB
# fields that psel low makes irrelevant
UNKNOWN_INPUTS = ("soc_in", "pwrite", "paddr", "pwdata", "pstrb", "pprot")

MASK_IN = (1 << NUM_INPUTS) - 1
MASK_OUT = (1 << NUM_OUTPUTS) - 1


def group_of(bit):
    return next(g for g in range(GROUPS) if bit < (g + 1) * NUM_OUTPUTS // GROUPS)


def stream(cycle):
    """soc_in of a cycle, a fixed pseudo-random sequence."""
    x = (cycle * 0x9E3779B97F4A7C15 + 0x2545F4914F6CDD1D) & ((1 << 64) - 1)
    x = ((x ^ (x >> 30)) * 0xBF58476D1CE4E5B9) & ((1 << 64) - 1)
    x = ((x ^ (x >> 27)) * 0x94D049BB133111EB) & ((1 << 64) - 1)
    return (x ^ (x >> 31)) & MASK_IN


# =============================================================================
# Core model
# =============================================================================

class Core:
    """Scan-testable core of CHAINS x LENGTH flops, as the datasheet requires.

    Flop k * CHAINS + n is the cell k shifts away from scan_out[n]. Flop 0 is
    the quiesce acknowledge and the others are a register that rotates by one
    and takes the inputs in at every functional edge. The outputs are its low
    bits XOR the inputs. The state is None until the core's first reset.
    """

    FLOPS = CHAINS * LENGTH
    WORK = FLOPS - 1
    RESET_STATE = sum(1 << bit for bit in range(1, FLOPS) if bit % 3 == 0)

    def __init__(self):
        self.state = None
        self.functional_edges = 0
        self.shift_edges = 0

    def edge(self, rst_n, scan_en, scan_in, func_in, quiesce_req, flip=None):
        if rst_n == 0:
            self.state = self.RESET_STATE
            return
        if self.state is None or None in (rst_n, scan_en):
            self.state = None
            return
        if scan_en:
            if scan_in is None:
                self.state = None
                return
            self.state = self.state >> CHAINS | scan_in << (self.FLOPS - CHAINS)
            self.shift_edges += 1
            return
        if func_in is None or quiesce_req is None:
            self.state = None
            return
        ack = self.state & 1
        if quiesce_req and ack:
            return
        work = self.state >> 1
        work = ((work << 1 | work >> (self.WORK - 1)) & ((1 << self.WORK) - 1)) ^ func_in
        if flip is not None:
            work ^= 1 << flip
        self.state = work << 1 | int(bool(quiesce_req))
        self.functional_edges += 1

    def outputs(self, func_in):
        """(func_out, quiesce_ack, scan_out), None where unknown."""
        if self.state is None:
            return None, None, None
        func_out = None if func_in is None else ((self.state >> 1) ^ func_in) & MASK_OUT
        return func_out, self.state & 1, self.state & ((1 << CHAINS) - 1)


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """SoC, APB master and both cores around the netlist.

    Inputs change at the falling edge of clk and the outputs are sampled
    after it, so samples[t] holds the values of cycle t. A core takes the
    values of cycle t at the edge of its clock that ends cycle t.
    """

    def __init__(self, dut):
        self.dut = dut
        self.samples = []
        self.main = Core()
        self.checker = Core()
        self.main_edges = 0
        self.checker_edges = 0
        self.main_seen = 0
        self.checker_seen = 0
        self.rst_schedule = {}
        self.rst_value = 0
        self.known_from = 0
        self.flips = {}
        self.recovery_ack = 0
        self.recovery_count = 0
        self.apb_queue = deque()
        self.apb_current = None
        self.apb_phase = "idle"
        self.soc_in = None
        self.on_sample = []

    @property
    def now(self):
        return len(self.samples)

    async def start(self, known_from=0):
        """Starts the clock and the bench, with the data inputs unknown before cycle known_from."""
        dut = self.dut
        self.known_from = known_from
        dut.rst_n.value = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.recovery_ack.value = 0
        self.drive_unknown_inputs()
        self.drive_cores()
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2).start())
        cocotb.start_soon(self.count_edges(dut.main_clk, "main_edges"))
        cocotb.start_soon(self.count_edges(dut.checker_clk, "checker_edges"))
        cocotb.start_soon(self.run())

    def reset(self, cycles, at):
        """rst_n low from cycle at for a number of cycles; returns R, the first cycle after the reset."""
        self.rst_schedule[at] = 0
        self.rst_schedule[at + cycles] = 1
        return at + cycles + 2

    async def count_edges(self, signal, name):
        while True:
            await RisingEdge(signal)
            setattr(self, name, getattr(self, name) + 1)

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.advance_cores()
            self.drive(self.now)
            await ReadOnly()
            self.sample()
            await RisingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # Cores
    # -------------------------------------------------------------------------
    def advance_cores(self):
        if not self.samples:
            return
        last = self.samples[-1]
        last["main_edge"] = self.main_edges != self.main_seen
        last["checker_edge"] = self.checker_edges != self.checker_seen
        self.main_seen = self.main_edges
        self.checker_seen = self.checker_edges
        if last["main_edge"]:
            self.main.edge(last["main_rst_n"], last["main_scan_en"], last["main_scan_in"], last["soc_in"],
                           last["main_quiesce_req"], self.flips.pop(last["cycle"], None))
        if last["checker_edge"]:
            self.checker.edge(last["checker_rst_n"], last["checker_scan_en"], last["checker_scan_in"],
                              last["checker_in"], last["checker_quiesce_req"])

    def drive_cores(self, checker_in=None):
        dut = self.dut
        for core, prefix, func_in in ((self.main, "main", self.soc_in), (self.checker, "checker", checker_in)):
            func_out, ack, scan_out = core.outputs(func_in)
            self.put(getattr(dut, f"{prefix}_out"), func_out, NUM_OUTPUTS)
            self.put(getattr(dut, f"{prefix}_quiesce_ack"), ack, 1)
            self.put(getattr(dut, f"{prefix}_scan_out"), scan_out, CHAINS)

    @staticmethod
    def put(handle, value, width):
        if value is None:
            handle.value = LogicArray("X" * width) if width > 1 else Logic("X")
        else:
            handle.value = value

    def drive_unknown_inputs(self):
        for name in UNKNOWN_INPUTS:
            handle = getattr(self.dut, name)
            value = handle.value
            self.put(handle, None, len(value) if isinstance(value, LogicArray) else 1)

    # -------------------------------------------------------------------------
    # Inputs and outputs
    # -------------------------------------------------------------------------
    def drive(self, cycle):
        dut = self.dut
        if cycle in self.rst_schedule:
            self.rst_value = self.rst_schedule.pop(cycle)
        dut.rst_n.value = self.rst_value

        if cycle >= self.known_from:
            self.soc_in = stream(cycle)
            dut.soc_in.value = self.soc_in
            if self.apb_phase == "idle":
                dut.pwrite.value = 0
                dut.paddr.value = 0
                dut.pwdata.value = 0
                dut.pstrb.value = 0
                dut.pprot.value = 0

        # recovery_ack follows recovery_req after RECOVERY_LAG cycles
        if self.samples:
            request = self.samples[-1]["recovery_req"]
            changed = request is not None and request != self.recovery_ack
            self.recovery_count = self.recovery_count + 1 if changed else 0
            if self.recovery_count >= RECOVERY_LAG:
                self.recovery_ack = request
                self.recovery_count = 0
        dut.recovery_ack.value = self.recovery_ack

        self.drive_apb()
        checker_in = self.dut.checker_in.value
        self.drive_cores(int(checker_in) if checker_in.is_resolvable else None)

    def drive_apb(self):
        dut = self.dut
        if self.apb_phase == "setup":
            dut.penable.value = 1
            self.apb_phase = "access"
        elif self.apb_phase == "idle" and self.apb_queue:
            self.apb_current = self.apb_queue.popleft()
            write, addr, data = self.apb_current["write"], self.apb_current["addr"], self.apb_current["data"]
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(write)
            dut.paddr.value = addr
            dut.pwdata.value = data
            dut.pstrb.value = 0xF if write else 0
            dut.pprot.value = 0
            self.apb_phase = "setup"
        elif self.apb_phase == "idle":
            dut.psel.value = 0
            dut.penable.value = 0

    def sample(self):
        entry = {"cycle": self.now, "soc_in": self.soc_in}
        for name in SAMPLED:
            value = getattr(self.dut, name).value
            entry[name] = int(value) if value.is_resolvable else None
        self.samples.append(entry)
        if self.apb_phase == "access" and entry["pready"] == 1:
            self.apb_current.update(done=True, cycle=entry["cycle"], error=entry["pslverr"],
                                    rdata=entry["prdata"])
            self.apb_phase = "idle"
        for hook in list(self.on_sample):
            if hook(entry) is False:
                self.on_sample.remove(hook)

    # -------------------------------------------------------------------------
    # APB and waiting
    # -------------------------------------------------------------------------
    async def transfer(self, write, name, data=0, limit=100):
        transfer = {"write": write, "addr": REG[name], "data": data, "done": False}
        self.apb_queue.append(transfer)
        first = self.now
        while not transfer["done"]:
            await RisingEdge(self.dut.clk)
            assert self.now - first < limit, f"APB transfer to {name} not complete after {limit} cycles"
        return transfer

    async def reg(self, name):
        transfer = await self.transfer(False, name)
        assert transfer["error"] == 0, f"read of {name} refused in cycle {transfer['cycle']}"
        assert transfer["rdata"] is not None, f"read of {name} returned an unknown value"
        return transfer["rdata"]

    async def write(self, name, value):
        transfer = await self.transfer(True, name, value)
        assert transfer["error"] == 0, f"write of {name} refused in cycle {transfer['cycle']}"
        return transfer["cycle"]

    async def until_cycle(self, cycle):
        while self.now <= cycle:
            await RisingEdge(self.dut.clk)

    async def until(self, predicate, limit, what):
        first = self.now
        while True:
            await RisingEdge(self.dut.clk)
            entry = self.samples[-1]
            if predicate(entry):
                return entry
            assert self.now - first < limit, f"{what} not seen within {limit} cycles of cycle {first}"

    def cycles(self, predicate, start, end=None):
        return [s["cycle"] for s in self.samples[start:end] if predicate(s)]


def known_outputs(bench, start, end=None):
    """Control outputs that are unknown in some cycle, with the first such cycle."""
    unknown = {}
    for entry in bench.samples[start:end]:
        names = CONTROL_OUTPUTS if entry["cycle"] < start + DELAY else CONTROL_OUTPUTS + CHECKER_OUTPUTS
        for name in names:
            if entry[name] is None and name not in unknown:
                unknown[name] = entry["cycle"]
    return unknown


async def check_registers(bench, expected):
    for name, value in expected.items():
        seen = await bench.reg(name)
        assert seen == value, f"{name} reads 0x{seen:08x}, expected 0x{value:08x}"


def check_lockstep(bench, start, end):
    """The pair ran clean in [start, end): soc_out is main_out and no fault_event."""
    isolated = bench.cycles(lambda s: s["soc_out"] != s["main_out"] or s["main_out"] is None, start, end)
    assert not isolated, f"soc_out is not main_out in cycles {isolated[:8]}"
    faults = bench.cycles(lambda s: s["fault_event"], start, end)
    assert not faults, f"fault_event in cycles {faults}"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_reset_from_x(dut):
    """Every flop starts at X and the data inputs stay X until shortly before R."""
    bench = Bench(dut)
    release = bench.reset(RESET_CYCLES, 0)
    await bench.start(known_from=release - DELAY - 1)

    # A read set up in reset waits for pready and completes in cycle R.
    await bench.until_cycle(4)
    transfer = await bench.transfer(False, "ID")
    assert transfer["cycle"] == release, f"read waiting in reset completed in cycle {transfer['cycle']}, R = {release}"
    assert transfer["rdata"] == RESET_VALUES["ID"] and transfer["error"] == 0, transfer

    # in reset from cycle 2, reset values shown from cycle 3
    first = 3
    await bench.until_cycle(release + 2 * DELAY + 8)
    unknown = known_outputs(bench, first)
    assert not unknown, f"control outputs unknown (first cycle): {unknown}"
    for entry in bench.samples[first:release]:
        cycle = entry["cycle"]
        assert entry["pready"] == 0 and entry["irq"] == 0, f"pready or irq high in reset, cycle {cycle}"
        assert entry["main_rst_n"] == 0, f"main_rst_n high in reset, cycle {cycle}"
        assert entry["main_edge"], f"main core clock stopped in reset, cycle {cycle}"
        assert not (entry["recovery_req"] or entry["main_scan_en"] or entry["main_quiesce_req"]), \
            f"recovery_req, main_scan_en or main_quiesce_req high in reset, cycle {cycle}"
        assert not (entry["fault_event"] or entry["pslverr"]), f"fault_event or pslverr in reset, cycle {cycle}"
        assert (entry["alarm_p"], entry["alarm_n"]) == (0, 1), f"alarm pair in reset, cycle {cycle}"
        assert entry["soc_out"] == SAFE_OUT, f"soc_out 0x{entry['soc_out']:x} in reset, cycle {cycle}"
    for entry in bench.samples[first + DELAY:release + DELAY]:
        cycle = entry["cycle"]
        assert entry["checker_rst_n"] == 0, f"checker_rst_n high in cycle {cycle}"
        assert entry["checker_edge"], f"checker core clock stopped in cycle {cycle}"
        assert not (entry["checker_scan_en"] or entry["checker_quiesce_req"]), f"checker line in cycle {cycle}"

    # release
    main_high = bench.cycles(lambda s: s["main_rst_n"], first)
    checker_high = bench.cycles(lambda s: s["checker_rst_n"], first)
    assert main_high[0] == release + 1, f"main_rst_n high from cycle {main_high[0]}, R = {release}"
    assert checker_high[0] == release + 1 + DELAY, f"checker_rst_n high from cycle {checker_high[0]}"

    # registers after reset, with the compare live
    await check_registers(bench, RESET_VALUES)
    status = await bench.reg("STATUS")
    assert status == STATUS_COMPARE_ON, f"STATUS reads 0x{status:08x} after reset"

    # the pair runs clean
    end = bench.now + 100
    await bench.until_cycle(end)
    unknown = known_outputs(bench, first)
    assert not unknown, f"control outputs unknown (first cycle): {unknown}"
    check_lockstep(bench, release + 1, end)
    assert bench.main.functional_edges > 100 and bench.checker.functional_edges > 100, "the cores did not run"


@cocotb.test()
async def test_rollback_and_fatal(dut):
    """A checkpoint, a mismatch rolled back to it, and a second mismatch that is fatal."""
    bench = Bench(dut)
    release = bench.reset(RESET_CYCLES, 0)
    await bench.start()
    await bench.until_cycle(release + DELAY + 4)

    # -------------------------------------------------------------------------
    # Checkpoint
    # -------------------------------------------------------------------------
    access = await bench.write("COMMAND", CMD_CKPT)
    snapshot = {}

    def commit(entry):
        if entry["cycle"] > access + 2 and entry["main_quiesce_req"] == 0:
            snapshot["state"] = bench.main.state
            snapshot["cycle"] = entry["cycle"]
            return False
        return True

    bench.on_sample.append(commit)
    quiesce = await bench.until(lambda s: s["main_quiesce_req"], 10, "main_quiesce_req after CKPT")
    assert quiesce["cycle"] == access + 2, f"quiesce request in cycle {quiesce['cycle']}, access {access}"
    acknowledge = await bench.until(lambda s: s["main_quiesce_ack"], 10, "main_quiesce_ack")
    quiesced = bench.main.state
    main_shifts, checker_shifts = bench.main.shift_edges, bench.checker.shift_edges
    await bench.until(lambda s: not s["main_quiesce_req"], 4 * LENGTH + 100, "end of the checkpoint")
    resume = snapshot["cycle"]
    assert resume - acknowledge["cycle"] == 4 * LENGTH + SETTLE + POST + DELAY + 4, \
        f"checkpoint from acknowledge {acknowledge['cycle']} to resume {resume}"
    assert bench.main.shift_edges - main_shifts == LENGTH, "main core shift pulses"
    assert bench.checker.shift_edges - checker_shifts == LENGTH, "checker core shift pulses"
    assert snapshot["state"] == quiesced, "the checkpoint changed the main core's state"
    assert not bench.cycles(lambda s: s["fault_event"], release), "fault_event in the checkpoint"
    await bench.until_cycle(resume + DELAY + 4)
    status = await bench.reg("STATUS")
    assert status == STATUS_COMPARE_ON | STATUS_BANK_VALID | STATUS_BANK_CURRENT, \
        f"STATUS reads 0x{status:08x} after the checkpoint"
    assert await bench.reg("CKPT_COUNT") == 1
    assert await bench.reg("EVENTS") == EV_CKPT_DONE
    run_start = bench.now
    await bench.until_cycle(run_start + 40)
    check_lockstep(bench, resume, bench.now)

    # -------------------------------------------------------------------------
    # First mismatch, rolled back by a restore
    # -------------------------------------------------------------------------
    bit = 21
    flip_cycle = bench.now + 2
    bench.flips[flip_cycle] = bit
    first_difference = flip_cycle + 1
    event = await bench.until(lambda s: s["fault_event"], 20, "fault_event of the first mismatch")
    assert event["cycle"] == first_difference + DELAY + 2, \
        f"fault_event in cycle {event['cycle']}, first difference in {first_difference}"
    entry = event["cycle"] - 1
    assert event["soc_out"] == SAFE_OUT and event["main_out"] != SAFE_OUT, "soc_out not isolated"

    restored = {}

    def release_check(entry):
        if entry["cycle"] > event["cycle"] and entry["recovery_req"] == 0 and entry["main_scan_en"] == 0 \
                and bench.samples[entry["cycle"] - 1]["recovery_req"] == 1:
            restored["main"] = bench.main.state
            restored["checker"] = bench.checker.state
            restored["cycle"] = entry["cycle"]
            return False
        return True

    bench.on_sample.append(release_check)
    main_shifts, checker_shifts = bench.main.shift_edges, bench.checker.shift_edges
    await bench.until(lambda s: s["recovery_req"], 20, "recovery_req")
    last_main_edge = bench.cycles(lambda s: s.get("main_edge"), flip_cycle, bench.now - 2)[-1]
    assert last_main_edge == entry, f"main core's last edge ends cycle {last_main_edge}, entry {entry}"
    await bench.until(lambda s: not s["recovery_req"], 4 * LENGTH + 100, "end of the restore")
    assert bench.main.shift_edges - main_shifts == LENGTH, "main core restore pulses"
    assert bench.checker.shift_edges - checker_shifts == LENGTH, "checker core restore pulses"
    assert restored["main"] == snapshot["state"], "the main core does not hold the checkpoint after the restore"
    assert restored["checker"] == snapshot["state"], "the checker does not hold the checkpoint after the restore"
    isolated = bench.cycles(lambda s: s["soc_out"] != SAFE_OUT, event["cycle"], restored["cycle"])
    assert not isolated, f"soc_out not SAFE_OUT during the rollback, cycles {isolated[:8]}"
    resumed = await bench.until(lambda s: s["soc_out"] == s["main_out"], 40, "soc_out back on main_out")
    await bench.until_cycle(resumed["cycle"] + DELAY + 4)
    status = await bench.reg("STATUS")
    assert status & 0xF == ST_RUN and status & STATUS_COMPARE_ON, f"STATUS 0x{status:08x} after the rollback"
    assert status >> 16 & 0xF == 1, f"STATUS.ROLLBACKS in 0x{status:08x}"
    assert await bench.reg("ROLLBACK_COUNT") == 1
    assert await bench.reg("MISMATCH_COUNT") == 1
    assert await bench.reg("FIRST_MISMATCH") == 1 << group_of(bit)
    assert await bench.reg("EVENTS") == EV_CKPT_DONE | EV_ROLLBACK_DONE
    run_start = bench.now
    await bench.until_cycle(run_start + 60)
    check_lockstep(bench, run_start, bench.now)

    # -------------------------------------------------------------------------
    # Second mismatch, fatal at ROLLBACK_LIMIT 1
    # -------------------------------------------------------------------------
    bit = 50
    flip_cycle = bench.now + 2
    bench.flips[flip_cycle] = bit
    first_difference = flip_cycle + 1
    event = await bench.until(lambda s: s["fault_event"], 20, "fault_event of the second mismatch")
    fatal = event["cycle"]
    assert fatal == first_difference + DELAY + 2, \
        f"fault_event in cycle {fatal}, first difference in {first_difference}"
    end = fatal + 60
    await bench.until_cycle(end)
    for entry in bench.samples[fatal:end]:
        cycle = entry["cycle"]
        assert (entry["alarm_p"], entry["alarm_n"]) == (1, 0), f"alarm pair in FATAL, cycle {cycle}"
        assert entry["soc_out"] == SAFE_OUT, f"soc_out 0x{entry['soc_out']:x} in FATAL, cycle {cycle}"
        assert entry["main_rst_n"] == 0, f"main_rst_n high in FATAL, cycle {cycle}"
        assert not (entry["recovery_req"] or entry["main_scan_en"] or entry["main_quiesce_req"]), \
            f"recovery_req, scan enable or quiesce request in FATAL, cycle {cycle}"
    faults = bench.cycles(lambda s: s["fault_event"], fatal, end)
    assert faults == [fatal], f"fault_event in cycles {faults}"
    status = await bench.reg("STATUS")
    assert status & 0xF == ST_FATAL and status >> 8 & 3 == CAUSE_LIMIT, f"STATUS 0x{status:08x} in FATAL"
    assert await bench.reg("MISMATCH_COUNT") == 2
    assert await bench.reg("EVENTS") == EV_CKPT_DONE | EV_ROLLBACK_DONE | EV_FATAL
    unknown = known_outputs(bench, release)
    assert not unknown, f"control outputs unknown (first cycle): {unknown}"
