# =============================================================================
# mlb_env.py : drivers, responders and monitors for the top level
# =============================================================================

import json
import logging
import os
import random
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbHost

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))


# =============================================================================
# Build parameters
# =============================================================================

DEFAULT_PARAMS = {
    "NUM_CHAINS":       32,
    "MAX_CHAIN_LENGTH": 1024,
    "CHAIN_LENGTH":     4,
    "WIDTH":            16,
    "NUM_FUNC_IN":      32,
    "NUM_FUNC_OUT":     32,
    "PAR_PORT_EN":      1,
    "WINDOW_SIG_EN":    1,
    "EDT_EN":           1,
}


def build_params():
    params = dict(DEFAULT_PARAMS)
    params.update(json.loads(os.environ.get("MLB_PARAMS", "{}")))
    return params


# Same constant as the harness.
SAFE_PATTERN = int("C3A50F96" * 8, 16)


def safe_out(num_func_out):
    return SAFE_PATTERN & ((1 << num_func_out) - 1)


def safe_in(num_func_in):
    return ~SAFE_PATTERN & ((1 << num_func_in) - 1)


# =============================================================================
# Register map
# =============================================================================

REGISTER_NAMES = (
    "ID", "CONFIG", "CTRL", "CMD", "STATUS", "IRQ_EN", "SEED",
    "CHAIN_LENGTH", "WINDOW_COUNT", "WINDOW_PATTERNS", "SE_SETTLE", "WEIGHT",
    "MASK_NEXT0", "MASK_NEXT1", "SIG_DATA", "EXPECTED", "FAIL_INFO", "MISR",
)


def _parse_defines(path):
    defines = {}
    pattern = re.compile(r"^\s*#\s*define\s+(\w+)\s+\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


def load_offsets():
    header = ROOT / "sw" / "mlb_regs.h"
    if not header.exists():
        raise FileNotFoundError(f"register header {header} is missing")
    defines = _parse_defines(header)
    offsets = {}
    for name in REGISTER_NAMES:
        macro = f"MLB_REG_{name}"
        if macro not in defines:
            raise KeyError(f"{macro} missing from {header}")
        offsets[name] = defines[macro]
    return offsets


REG = load_offsets()

# field positions
CTRL_RELOAD = 1 << 0
CTRL_MODE = 1 << 1
CMD_START = 1 << 0
CMD_ABORT = 1 << 1
CMD_ARM = 1 << 2
ST_BUSY = 1 << 0
ST_DONE = 1 << 1
ST_RELOADED = 1 << 2
ST_ARMED = 1 << 3
ST_PASS = 1 << 4
ST_FAIL = 1 << 5
ST_EXTEST_IN = 1 << 6
ST_ISOLATE = 1 << 7
IRQ_DONE = 1 << 0
IRQ_RELOADED = 1 << 1
ID_VALUE = 0x4D4C4210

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


def status_code(status):
    return (status >> 8) & 0xF


# WIR opcodes
WS_BYPASS = 0x0
WS_PRELOAD = 0x1
WS_EXTEST_IN = 0x2
WP_EXTEST_IN = 0x3
WS_EXTEST_OUT = 0x4
WP_EXTEST_OUT = 0x5
WS_REG_ACCESS = 0x8
WS_ISOLATE_BYPASS = 0x9

RACC_WIDTH = 39
RACC_BUSY = 1 << 32
RACC_DONE = 1 << 33
RACC_ERROR = 1 << 34
RACC_OVERRUN = 1 << 35

CLK_PERIOD_PS = 3125
WRCK_PERIOD_PS = 20000


class WatchdogExpired(Exception):
    pass


# =============================================================================
# Clocks
# =============================================================================

class Clocks:
    def __init__(self, dut):
        self.dut = dut
        self.clk = None
        self.wrck = None

    def start_clk(self, period_ps=CLK_PERIOD_PS):
        self.clk = Clock(self.dut.clk, period_ps, unit="ps", period_high=period_ps // 2)
        self.clk.start(start_high=False)

    async def start_wrck(self, phase_ps=0, period_ps=WRCK_PERIOD_PS):
        if self.wrck is not None:
            return
        self.dut.WRCK.value = 0
        if phase_ps:
            await Timer(phase_ps, unit="ps")
        self.wrck = Clock(self.dut.WRCK, period_ps, unit="ps")
        self.wrck.start(start_high=False)

    def stop_wrck(self):
        if self.wrck is not None:
            self.wrck.stop()
            self.wrck = None
        self.dut.WRCK.value = 0


class Watchdog:
    """Fails the test when its clk cycle budget runs out."""

    def __init__(self, dut, cycles, name="watchdog"):
        self.dut = dut
        self.name = name
        self.deadline = 0
        self._task = None
        self.arm(cycles)

    def arm(self, cycles):
        self.deadline = get_sim_time("ps") + cycles * CLK_PERIOD_PS
        if self._task is None:
            self._task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            remaining = int(self.deadline - get_sim_time("ps"))
            if remaining <= 0:
                raise WatchdogExpired(f"{self.name}: clk cycle budget exhausted, the test hangs")
            await Timer(remaining, unit="ps")


# =============================================================================
# Register ports
# =============================================================================

class ApbPort:
    name = "apb"

    def __init__(self, dut):
        self.dut = dut
        bus = ApbBus.from_entity(dut)
        self.host = ApbHost(bus, dut.clk, timeout_max=20000)
        # PSLVERR is captured by the completion monitor, so the host must not raise on it.
        self.host.pslverr_present = False
        self.host.return_int = True
        self.host.log.setLevel(logging.WARNING)
        self.completions = []
        self._completed = Event()
        self._monitor = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.PSEL.value) and int(dut.PENABLE.value) and int(dut.PREADY.value):
                self.completions.append(
                    (int(dut.PWRITE.value), int(dut.PADDR.value), int(dut.PSLVERR.value), int(dut.PRDATA.value))
                )
                self._completed.set()

    async def _completion(self, count):
        while len(self.completions) <= count:
            self._completed.clear()
            await self._completed.wait()
        return self.completions[count]

    async def write(self, addr, data, strb=0xF):
        count = len(self.completions)
        await self.host.write(addr, data & 0xFFFFFFFF, strb=strb)
        _, _, error, _ = await self._completion(count)
        return error

    async def read(self, addr):
        count = len(self.completions)
        data = await self.host.read(addr)
        _, _, error, _ = await self._completion(count)
        return int(data), error


class SerialPort:
    """IEEE 1500 serial driver: WIR loads, data-register scans, RACC frames."""

    name = "1500"

    def __init__(self, dut):
        self.dut = dut
        self.instruction = WS_BYPASS
        self.select = 0
        self.polls = []
        for signal in (dut.SelectWIR, dut.ShiftWR, dut.CaptureWR, dut.UpdateWR, dut.WSI):
            signal.value = 0

    async def cycle(self, select, capture=0, shift=0, update=0, wsi=0):
        """One WRCK cycle. Returns WSO as seen before the rising edge."""
        dut = self.dut
        await FallingEdge(dut.WRCK)
        wso = int(dut.WSO.value)
        dut.SelectWIR.value = select
        dut.CaptureWR.value = capture
        dut.ShiftWR.value = shift
        dut.UpdateWR.value = update
        dut.WSI.value = wsi
        await RisingEdge(dut.WRCK)
        return wso

    async def idle(self, cycles=1, select=0):
        for _ in range(cycles):
            await self.cycle(select)

    async def load_wir(self, opcode, capture=True):
        out = 0
        if capture:
            await self.cycle(1, capture=1)
        for k in range(4):
            out |= await self.cycle(1, shift=1, wsi=(opcode >> k) & 1) << k
        await self.cycle(1, update=1)
        await self.cycle(0)
        self.instruction = opcode if opcode in (0, 1, 2, 3, 4, 5, 8, 9) else WS_BYPASS
        return out

    async def scan_dr(self, data_in, length, capture=True, update=False):
        out = 0
        if capture:
            await self.cycle(0, capture=1)
        for k in range(length):
            out |= await self.cycle(0, shift=1, wsi=(data_in >> k) & 1) << k
        if update:
            await self.cycle(0, update=1)
        await self.cycle(0)
        return out

    @staticmethod
    def frame(write, addr, data):
        return (int(bool(write)) << 38) | (((addr >> 2) & 0x3F) << 32) | (data & 0xFFFFFFFF)

    async def select_racc(self):
        if self.instruction != WS_REG_ACCESS:
            await self.load_wir(WS_REG_ACCESS)

    async def issue(self, write, addr, data=0):
        await self.select_racc()
        return await self.scan_dr(self.frame(write, addr, data), RACC_WIDTH, capture=True, update=True)

    async def poll(self, shift_in=None):
        """CaptureWR and a full shift, without update."""
        if shift_in is None:
            shift_in = random.getrandbits(RACC_WIDTH)
        status = await self.scan_dr(shift_in, RACC_WIDTH, capture=True, update=False)
        self.polls.append(status)
        return status

    async def complete(self, max_polls=200):
        for _ in range(max_polls):
            status = await self.poll()
            if status & RACC_DONE:
                return status
            if not status & RACC_BUSY:
                raise AssertionError(f"1500 access neither busy nor done: status 0x{status:010x}")
        raise WatchdogExpired("1500 access never completed")

    async def write(self, addr, data, strb=0xF):
        assert strb == 0xF, "the 1500 frame has no strobes"
        await self.issue(1, addr, data)
        status = await self.complete()
        return int(bool(status & RACC_ERROR))

    async def read(self, addr):
        await self.issue(0, addr, 0)
        status = await self.complete()
        return status & 0xFFFFFFFF, int(bool(status & RACC_ERROR))

    async def reset(self, cycles=2):
        """WRSTN pulse; WRCK may be stopped."""
        self.dut.WRSTN.value = 0
        await Timer(cycles * WRCK_PERIOD_PS, unit="ps")
        self.dut.WRSTN.value = 1
        self.instruction = WS_BYPASS


# =============================================================================
# Core responders
# =============================================================================

class Responder:
    """Answers a four-phase request after a delay in clk cycles."""

    def __init__(self, dut, req, ack, rise_delay=3, fall_delay=3, core_rst=None):
        self.dut = dut
        self.req = req
        self.ack = ack
        self.rise_delay = rise_delay
        self.fall_delay = fall_delay
        self.core_rst = core_rst
        self.auto = True
        self.ack_value = 0
        self.count = 0
        self.rises = 0
        self.set_ack(0)
        self._task = cocotb.start_soon(self._run())

    def set_ack(self, value):
        self.ack_value = value
        if self.core_rst is not None:
            self.core_rst.value = value
        self.ack.value = value

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if not self.auto:
                self.count = 0
                continue
            target = int(self.req.value)
            if target == self.ack_value:
                self.count = 0
                continue
            self.count += 1
            if self.count > (self.rise_delay if target else self.fall_delay):
                self.set_ack(target)
                self.rises += target
                self.count = 0


# =============================================================================
# Scan-side monitor
# =============================================================================

@dataclass
class Load:
    begin: int
    end: int
    pulses: list
    words: list
    errors: list = field(default_factory=list)


@dataclass
class Capture:
    launch: int
    settle: int
    next_load: int | None
    func_in: int


@dataclass
class RunTrace:
    loads: list
    captures: list
    errors: list
    stop_edge: int | None
    exit_edge: int | None
    tail: list = field(default_factory=list)


class ScanMonitor:
    """Samples the core side after every clk edge while enabled."""

    def __init__(self, dut, num_func_out):
        self.dut = dut
        self.safe_out = safe_out(num_func_out)
        self.samples = []
        self.enabled = False
        self._task = cocotb.start_soon(self._run())

    def start(self):
        self.samples = []
        self.enabled = True

    def stop(self):
        self.enabled = False

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.enabled:
                continue
            await ReadOnly()
            self.samples.append((
                int(dut.core_clk.value),
                int(dut.core_scan_en.value),
                int(dut.core_scan_in.value),
                int(dut.core_func_in.value),
                int(dut.soc_func_out.value),
                int(dut.core_func_out.value),
            ))

    def analyze(self):
        """Splits the trace into loads and captures and checks their shape."""
        samples = self.samples
        count = len(samples)
        pulse = [s[0] for s in samples]
        enable = [s[1] for s in samples]
        errors = []
        loads = []
        captures = []

        first_load = next((e for e in range(1, count) if enable[e] and not enable[e - 1]), None)
        if first_load is None:
            return RunTrace([], [], ["no load seen"], None, None)

        # clock stop before the first load
        stop_edge = None
        for e in range(first_load, 0, -1):
            if pulse[e]:
                stop_edge = e + 1
                break
        if stop_edge is None:
            errors.append("core_clk never ran before the first load")
        for e in range(stop_edge or 0, first_load + 1):
            if samples[e][4] != self.safe_out:
                errors.append(f"edge {e}: soc_func_out not isolated after the clock stop")
                break

        edge = first_load
        exit_edge = None
        tail = []
        while edge < count:
            # load from edge R while scan enable is high
            begin = edge
            end = begin
            while end < count and enable[end]:
                end += 1
            if end >= count:
                errors.append(f"load at edge {begin} never ended")
                break
            load_pulses = [e for e in range(begin + 1, end + 1) if pulse[e]]
            load_errors = []
            if (end - begin) % 4:
                load_errors.append(f"scan enable high for {end - begin} cycles, not a multiple of 4")
            expected = [begin + 4 * i - 1 for i in range(1, (end - begin) // 4 + 1)]
            if load_pulses != expected:
                load_errors.append(f"shift pulses at {load_pulses[:6]}..., expected {expected[:6]}...")
            words = [samples[e - 1][2] for e in load_pulses]
            for e in range(begin, end + 1):
                if samples[e][4] != self.safe_out:
                    load_errors.append(f"edge {e}: soc_func_out not isolated in a load")
                    break
            loads.append(Load(begin, end, load_pulses, words, load_errors))
            errors.extend(f"load {len(loads) - 1}: {text}" for text in load_errors)

            # gap after the load: a capture pair, or the exit
            next_begin = next((e for e in range(end + 1, count) if enable[e] and not enable[e - 1]), None)
            limit = next_begin if next_begin is not None else count
            gap_pulses = [e for e in range(end + 1, limit + 1) if e < count and pulse[e]]
            runs = []
            for e in gap_pulses:
                if runs and runs[-1][-1] == e - 1:
                    runs[-1].append(e)
                else:
                    runs.append([e])
            if next_begin is None:
                free = [r for r in runs if len(r) >= 3]
                if not free:
                    errors.append(f"core_clk did not run free after the last load at edge {begin}")
                else:
                    exit_edge = free[0][0]
                    tail = runs[: runs.index(free[0])]
                    for r in tail:
                        if len(r) != 2:
                            errors.append(f"stray pulses {r} after the last load")
                break
            if len(runs) != 1 or len(runs[0]) != 2:
                errors.append(f"gap after load at edge {begin}: pulse runs {runs}, expected one pair")
            else:
                launch = runs[0][0]
                captures.append(Capture(launch, launch - end, next_begin, samples[launch - 1][3]))
                for e in range(end, next_begin + 1):
                    if enable[e] and e != next_begin:
                        errors.append(f"scan enable high at edge {e} inside a capture")
                        break
                if samples[launch - 1][4] != self.safe_out or samples[launch][4] != self.safe_out:
                    errors.append(f"capture at edge {launch}: soc_func_out not isolated")
                if samples[launch][3] != samples[launch - 1][3]:
                    errors.append(f"capture at edge {launch}: core_func_in changed at launch")
            edge = next_begin
        return RunTrace(loads, captures, errors, stop_edge, exit_edge, tail)


# =============================================================================
# Environment
# =============================================================================

class MlbEnv:
    def __init__(self, dut, watchdog_cycles=200000):
        self.dut = dut
        self.params = build_params()
        self.num_chains = self.params["NUM_CHAINS"]
        self.chain_length = self.params["CHAIN_LENGTH"]
        self.num_func_in = self.params["NUM_FUNC_IN"]
        self.num_func_out = self.params["NUM_FUNC_OUT"]
        self.window_sig_en = bool(self.params["WINDOW_SIG_EN"])
        self.max_chain_length = self.params["MAX_CHAIN_LENGTH"]
        self.safe_out = safe_out(self.num_func_out)
        self.safe_in = safe_in(self.num_func_in)
        self.clocks = Clocks(dut)
        self.watchdog_cycles = watchdog_cycles
        self.x_values = (1, 0)
        self.ring = None

    # ------------------------------------------------------------------------
    # Bring-up
    # ------------------------------------------------------------------------
    async def start(self, wrck=True, wrck_phase_ps=0, quiesce_delay=(3, 3), reset_delay=(3, 3),
                    clk_period_ps=CLK_PERIOD_PS, reset_ack=0):
        dut = self.dut
        # WRSTN rises and falls before the clocks start. Silicon clears the
        # WIR and mode flops by level at power-up, but a simulator clears them
        # only on an edge, and they start from random values.
        dut.rst_n.value = 0
        dut.WRSTN.value = 1
        await Timer(1, unit="ns")
        dut.WRSTN.value = 0
        dut.WPI.value = 0
        dut.soc_func_in.value = random.getrandbits(self.num_func_in)
        dut.x_source.value = self.x_values[0] | (self.x_values[1] << 1)
        dut.fault_enable.value = 0
        dut.fault_chain.value = 0
        dut.fault_cell.value = 0
        dut.fault_value.value = 0
        dut.rst.value = 1
        self.clocks.start_clk(clk_period_ps)
        self.watchdog = Watchdog(dut, self.watchdog_cycles)
        self.serial = SerialPort(dut)
        self.apb = ApbPort(dut)
        self.quiesce = Responder(dut, dut.quiesce_req, dut.quiesce_ack, *quiesce_delay)
        self.core_reset = Responder(dut, dut.core_reset_req, dut.core_reset_ack, *reset_delay, core_rst=dut.rst)
        self.core_reset.set_ack(reset_ack)
        self.monitor = ScanMonitor(dut, self.num_func_out)
        if wrck:
            await self.clocks.start_wrck(wrck_phase_ps)
        await self.clk_cycles(8)
        dut.WRSTN.value = 1
        dut.rst_n.value = 1
        await self.wait_idle()

    async def clk_cycles(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def wait_idle(self, max_cycles=5000):
        for _ in range(max_cycles):
            if (not int(self.dut.core_reset_req.value)) and not int(self.dut.core_reset_ack.value):
                status, error = await self.apb.read(REG["STATUS"])
                assert not error
                if not status & ST_BUSY:
                    return status
            await RisingEdge(self.dut.clk)
        raise WatchdogExpired("controller did not become idle")

    def set_fault(self, fault):
        dut = self.dut
        if fault is None:
            dut.fault_enable.value = 0
            return
        chain, cell, value = fault
        dut.fault_chain.value = chain
        dut.fault_cell.value = cell
        dut.fault_value.value = value
        dut.fault_enable.value = 1

    # ------------------------------------------------------------------------
    # Model
    # ------------------------------------------------------------------------
    def core_config(self, fault=None):
        import mlb_model
        return mlb_model.CoreConfig(
            num_chains=self.num_chains,
            chain_length=self.chain_length,
            width=self.params["WIDTH"],
            num_func_in=self.num_func_in,
            num_func_out=self.num_func_out,
            fault=fault,
            x_values=self.x_values,
        )

    def x_mask(self):
        import mlb_model
        mask = 0
        for chain in mlb_model.x_chains(self.core_config()):
            mask |= 1 << chain
        return mask

    def run_config(self, windows, patterns, settle=2, seed=0x1ACE5EED, weight=0, mask=None, chain_length=None,
                   reload=False, seeds=None, masks=None, expected=None):
        import mlb_model
        if mask is None:
            mask = self.x_mask()
        return mlb_model.RunConfig(
            chain_length=self.chain_length if chain_length is None else chain_length,
            window_count=windows,
            window_patterns=patterns,
            settle=settle,
            weight=weight,
            reload=reload,
            seeds=list(seeds) if seeds is not None else [seed],
            masks=list(masks) if masks is not None else [mask],
            window_sig_en=self.window_sig_en,
            expected=expected,
            num_chains=self.num_chains,
            num_func_in=self.num_func_in,
            max_chain_length=self.max_chain_length,
        )

    def expect(self, run, fault=None):
        """Model result for run; run.expected defaults to the good signatures."""
        import copy
        import mlb_model
        good = mlb_model.simulate_run(run, self.core_config())
        if run.expected is None:
            run = copy.copy(run)
            run.expected = list(good.signatures) if self.window_sig_en else good.misr_final
        result = mlb_model.simulate_run(run, self.core_config(fault))
        return run, result

    # ------------------------------------------------------------------------
    # Run programming
    # ------------------------------------------------------------------------
    async def write_ok(self, port, name, value):
        error = await port.write(REG[name], value)
        assert not error, f"{port.name} write of {name} = 0x{value:x} refused"

    async def read_ok(self, port, name):
        value, error = await port.read(REG[name])
        assert not error, f"{port.name} read of {name} refused"
        return value

    def ring_words(self, run, filler_seed=1):
        """16 words that fill the ring: filler first, then the expected words."""
        rng = random.Random(filler_seed)
        expected = list(run.expected)
        return [rng.getrandbits(32) for _ in range(16 - len(expected))] + expected

    async def push_ring(self, port, words):
        import mlb_model
        if self.ring is None:
            self.ring = mlb_model.SignatureRing()
        for word in words:
            await self.write_ok(port, "SIG_DATA", word)
            self.ring.push(word)

    async def program(self, port, run, ring_words=None, irq_enable=IRQ_DONE):
        await self.write_ok(port, "CTRL", CTRL_RELOAD if run.reload else 0)
        await self.write_ok(port, "SEED", run.seeds[0])
        await self.write_ok(port, "CHAIN_LENGTH", run.chain_length)
        await self.write_ok(port, "WINDOW_COUNT", run.window_count)
        await self.write_ok(port, "WINDOW_PATTERNS", run.window_patterns)
        await self.write_ok(port, "SE_SETTLE", run.settle)
        await self.write_ok(port, "WEIGHT", run.weight)
        await self.write_masks(port, run.masks[0])
        await self.write_ok(port, "IRQ_EN", irq_enable)
        if self.window_sig_en:
            if ring_words is None:
                ring_words = self.ring_words(run)
            await self.push_ring(port, ring_words)
        else:
            await self.write_ok(port, "EXPECTED", run.expected)
        return ring_words

    async def write_masks(self, port, mask):
        await self.write_ok(port, "MASK_NEXT0", mask & 0xFFFFFFFF)
        if self.num_chains > 32:
            await self.write_ok(port, "MASK_NEXT1", mask >> 32)

    async def start_run(self, port):
        status = await self.read_ok(port, "STATUS")
        if status & (ST_DONE | ST_RELOADED):
            await self.write_ok(port, "STATUS", ST_DONE | ST_RELOADED)
        self.monitor.start()
        await self.write_ok(port, "CMD", CMD_START)

    async def wait_done(self, port, max_polls=100000, arm_sets=None):
        """Polls STATUS until DONE; feeds the armed sets of a reload run."""
        pending = list(arm_sets or [])
        for _ in range(max_polls):
            status = await self.read_ok(port, "STATUS")
            if pending and status & ST_RELOADED:
                await self.write_ok(port, "STATUS", ST_RELOADED)
                seed, mask = pending.pop(0)
                await self.write_ok(port, "SEED", seed)
                await self.write_masks(port, mask)
                await self.write_ok(port, "CMD", CMD_ARM)
                continue
            if status & ST_DONE:
                self.monitor.stop()
                return status
            if port is self.apb:
                await self.clk_cycles(4)
        raise WatchdogExpired("run never reported DONE")

    async def read_ring(self, port):
        return [await self.read_ok(port, "SIG_DATA") for _ in range(16)]

    async def check_verdict(self, port, run, result, label="run"):
        """STATUS, pins, FAIL_INFO, MISR and ring readback against the model."""
        import mlb_model
        status = await self.read_ok(port, "STATUS")
        assert status & ST_DONE, f"{label}: DONE not set, STATUS 0x{status:x}"
        assert not status & ST_BUSY, f"{label}: BUSY after DONE"
        code = CODE_PASS if result.passed else CODE_FAIL
        assert status_code(status) == code, f"{label}: STATUS.CODE {status_code(status)}, model {code}"
        assert bool(status & ST_PASS) == result.passed, f"{label}: STATUS.PASS wrong"
        assert bool(status & ST_FAIL) == (not result.passed), f"{label}: STATUS.FAIL wrong"
        assert int(self.dut.lbist_pass.value) == int(result.passed), f"{label}: lbist_pass wrong"
        assert int(self.dut.lbist_fail.value) == int(not result.passed), f"{label}: lbist_fail wrong"
        fail_info = await self.read_ok(port, "FAIL_INFO")
        expected_info = result.fail_map | (result.first_fail << 16)
        assert fail_info == expected_info, f"{label}: FAIL_INFO 0x{fail_info:x}, model 0x{expected_info:x}"
        misr = await self.read_ok(port, "MISR")
        if self.window_sig_en:
            assert misr == 0, f"{label}: MISR 0x{misr:08x} after a ring run, expected zero"
            ring = mlb_model.ring_after_run(self.ring, run.window_count, result.signatures)
            expected_ring = list(ring.entries())
            actual_ring = await self.read_ring(port)
            matches = all(e is None or e == a for e, a in zip(expected_ring, actual_ring))
            self.ring = mlb_model.SignatureRing(actual_ring)
            assert matches, (
                f"{label}: ring readback\n  seen  {[hex(w) for w in actual_ring]}\n"
                f"  model {[hex(w) for w in expected_ring]}"
            )
        else:
            assert misr == result.misr_final, f"{label}: MISR 0x{misr:08x}, model 0x{result.misr_final:08x}"
        return status

    def check_trace(self, run, result, label="run", check_loads=True):
        """Shape of every load and capture, loads and core inputs against the model."""
        trace = self.monitor.analyze()
        assert not trace.errors, f"{label}: scan-side errors: {trace.errors[:5]}"
        assert not trace.tail, f"{label}: capture pulses {trace.tail} after the final unload"
        patterns = run.window_count * run.window_patterns
        assert len(trace.captures) == patterns, f"{label}: {len(trace.captures)} captures, expected {patterns}"
        assert len(trace.loads) == patterns + 1, f"{label}: {len(trace.loads)} loads, expected {patterns + 1}"
        for index, capture in enumerate(trace.captures):
            assert capture.settle == run.settle, (
                f"{label}: capture {index} after {capture.settle} low cycles, SE_SETTLE {run.settle}"
            )
        for index, load in enumerate(trace.loads):
            assert len(load.pulses) == run.chain_length, f"{label}: load {index} has {len(load.pulses)} shifts"
        if check_loads:
            for index, load in enumerate(trace.loads[: len(result.loads)]):
                assert load.words == list(result.loads[index]), (
                    f"{label}: load {index} scan-in words {[hex(w) for w in load.words]}, "
                    f"model {[hex(w) for w in result.loads[index]]}"
                )
            for index, capture in enumerate(trace.captures[: len(result.input_bits)]):
                assert capture.func_in == result.input_bits[index], (
                    f"{label}: core_func_in 0x{capture.func_in:x} at capture {index}, "
                    f"model 0x{result.input_bits[index]:x}"
                )
        return trace

    async def full_run(self, port, run, result, fault=None, label="run", ring_words=None):
        """Programs, runs and checks one run against the model."""
        self.set_fault(fault)
        ring_words = await self.program(port, run, ring_words)
        await self.start_run(port)
        arm_sets = list(zip(run.seeds[1:], run.masks[1:])) if run.reload else None
        await self.wait_done(port, arm_sets=arm_sets)
        await self.check_verdict(port, run, result, label)
        trace = self.check_trace(run, result, label)
        self.set_fault(None)
        return trace


async def apb_raw_write(env, addr, data):
    """Zero-wait APB write that completes at the second clk edge from now."""
    dut = env.dut
    dut.PSEL.value = 1
    dut.PENABLE.value = 0
    dut.PWRITE.value = 1
    dut.PADDR.value = addr
    dut.PWDATA.value = data
    dut.PSTRB.value = 0xF
    await RisingEdge(dut.clk)
    dut.PENABLE.value = 1
    await RisingEdge(dut.clk)
    error = int(dut.PSLVERR.value)
    dut.PSEL.value = 0
    dut.PENABLE.value = 0
    dut.PWRITE.value = 0
    return error
