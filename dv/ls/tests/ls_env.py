# =============================================================================
# ls_env.py : SoC-side driver, monitor and helpers of the lockstep pair
# =============================================================================

import json
import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))

CLK_PERIOD_PS = 3200
MASK64 = (1 << 64) - 1


# =============================================================================
# Registers and codes
# =============================================================================

REG = {
    "ID":               0x00,
    "CONFIG":           0x04,
    "CTRL":             0x08,
    "CKPT_INTERVAL":    0x0C,
    "QUIESCE_TIMEOUT":  0x10,
    "RECOVERY_TIMEOUT": 0x14,
    "COMMAND":          0x18,
    "STATUS":           0x1C,
    "EVENTS":           0x20,
    "FIRST_MISMATCH":   0x24,
    "SELFTEST_RESULT":  0x28,
    "CKPT_COUNT":       0x2C,
    "ROLLBACK_COUNT":   0x30,
    "MISMATCH_COUNT":   0x34,
}

ID_VALUE = 0x4D4C5301

CMD = {"CKPT": 0, "SELFTEST": 1, "INJECT": 2, "CLEAR_ROLLBACKS": 3}

EV_CKPT_DONE     = 0
EV_CKPT_DIFF     = 1
EV_CKPT_LATE     = 2
EV_ROLLBACK_DONE = 3
EV_SELFTEST_FAIL = 4
EV_FATAL         = 5

ST_RUN           = 0
ST_CKPT_QUIESCE  = 1
ST_CKPT_STOP     = 2
ST_CKPT_SHIFT    = 3
ST_RB_WAIT_LOW   = 4
ST_RB_WAIT_HIGH  = 5
ST_RB_RESTORE    = 6
ST_RB_CORE_RESET = 7
ST_RB_RELEASE    = 8
ST_FATAL         = 15

CAUSE_NONE    = 0
CAUSE_LIMIT   = 1
CAUSE_TIMEOUT = 2
CAUSE_CRC     = 3


def status_fields(word):
    """STATUS as a dictionary of its fields."""
    return {
        "state":         word & 0xF,
        "bank_valid":    (word >> 4) & 1,
        "bank_current":  (word >> 5) & 1,
        "fatal_cause":   (word >> 8) & 3,
        "selftest_busy": (word >> 12) & 1,
        "ckpt_pending":  (word >> 13) & 1,
        "compare_on":    (word >> 14) & 1,
        "rollbacks":     (word >> 16) & 0xF,
    }


# =============================================================================
# Build parameters
# =============================================================================

DEFAULT_PARAMS = {
    "NUM_INPUTS":     64,
    "NUM_OUTPUTS":    64,
    "SAFE_OUT":       0,
    "DELAY":          2,
    "COMPARE_GROUPS": 8,
    "NUM_CHAINS":     8,
    "CHAIN_LENGTH":   512,
    "SE_SETTLE":      4,
}

# Core size of the harness when the subsystem has no chains.
CORE_CHAINS = 8
CORE_LENGTH = 64


def verilog_number(value):
    """Integer of a parameter written as a Verilog literal (64'h0F_F0) or a plain number."""
    if isinstance(value, int):
        return value
    text = str(value).replace("_", "")
    if "'" in text:
        base, digits = text.split("'", 1)[1][0].lower(), text.split("'", 1)[1][1:]
        return int(digits, {"h": 16, "d": 10, "b": 2, "o": 8}[base])
    return int(text, 0)


def build_params():
    params = dict(DEFAULT_PARAMS)
    params.update(json.loads(os.environ.get("LS_PARAMS", "{}")))
    return {name: verilog_number(value) for name, value in params.items()}


class Derived:
    """Constants of the datasheet that follow from the parameters."""

    def __init__(self, params):
        self.inputs = params["NUM_INPUTS"]
        self.outputs = params["NUM_OUTPUTS"]
        self.safe_out = params["SAFE_OUT"]
        self.delay = params["DELAY"]
        self.groups = params["COMPARE_GROUPS"]
        self.chains = params["NUM_CHAINS"]
        self.length = params["CHAIN_LENGTH"]
        self.settle = params["SE_SETTLE"]
        bits = self.chains * self.length
        self.words = -(-bits // 32) if bits else 0
        self.pad = self.words * 32 - bits

    def group_bits(self, group):
        """Output bits of one compare group."""
        low = group * self.outputs // self.groups
        high = (group + 1) * self.outputs // self.groups
        return range(low, high)

    def group_of(self, bit):
        return next(g for g in range(self.groups) if bit in self.group_bits(g))

    def config_word(self):
        return (self.delay | (self.groups - 1) << 4 | self.chains << 8 | self.length << 16
                | self.settle << 28)


class CoreLayout:
    """Flop numbering of the testbench core, as in its source."""

    LAG_WIDTH = 3

    def __init__(self, chains, length, outputs):
        self.flops = chains * length
        quarter = (self.flops - 1 - self.LAG_WIDTH) // 4
        self.count_width = min(quarter, 16)
        self.mix_width = min(quarter, 48)
        self.ack = 0
        self.count_lsb = 1 + self.LAG_WIDTH
        self.mix_lsb = self.count_lsb + self.count_width
        self.slow_lsb = self.mix_lsb + self.mix_width
        self.slow_width = self.flops - self.slow_lsb
        self.outputs = outputs
        self.reset_state = sum(1 << i for i in range(self.count_lsb, self.flops) if i % 3 == 2)

    def mix(self, bit):
        return self.mix_lsb + bit % self.mix_width

    def slow(self, bit):
        return self.slow_lsb + bit % self.slow_width

    def outputs_of_mix(self, bit):
        """Output bits that a flipped mixing flop changes in the next cycle."""
        return [j for j in range(self.outputs) if j % self.mix_width == bit % self.mix_width]


# =============================================================================
# Per-cycle samples
# =============================================================================

SAMPLED = ("rst_n", "soc_in", "soc_out", "main_in", "main_out", "checker_in", "checker_out", "main_rst_n",
           "checker_rst_n", "main_quiesce_req", "main_quiesce_ack", "checker_quiesce_req",
           "checker_quiesce_ack", "main_scan_en", "checker_scan_en", "recovery_req", "recovery_ack",
           "fault_event", "alarm_p", "alarm_n", "irq", "psel", "penable", "pwrite", "paddr", "pready",
           "pslverr", "prdata")


class Sample:
    """Port values of one clk cycle, taken just before the edge that ends it."""

    __slots__ = SAMPLED + ("cycle", "main_edge", "checker_edge")

    def __init__(self, cycle):
        self.cycle = cycle
        self.main_edge = None
        self.checker_edge = None


# =============================================================================
# APB transfers
# =============================================================================

class Transfer:
    def __init__(self, write, addr, data, strb, at):
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.at = at
        self.error = None
        self.rdata = None
        self.cycle = None
        self.done = False


# =============================================================================
# Environment
# =============================================================================

class LsEnv:
    """SoC side of the lockstep pair, driven and sampled once per clk cycle.

    Inputs change at the falling edge of clk and every port is sampled just
    before the rising edge, so samples[t] holds the values of cycle t. The
    cycle number of the current cycle is env.now. Each entry of env.hooks is
    called as hook(env, cycle) at the falling edge before the inputs are
    driven, and is dropped once it returns False.

    soc_in is a function of the last committed checkpoint and of the main
    core's functional edges since it, so a restored pair sees its inputs
    again. After every restore both cores are compared with the state that
    the main core held at that commit (check_restores turns this off).
    """

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.params = build_params()
        self.p = Derived(self.params)
        chains = self.p.chains or CORE_CHAINS
        length = self.p.length if self.p.chains else CORE_LENGTH
        self.layout = CoreLayout(chains, length, self.p.outputs)
        self.random = random.Random(cocotb.RANDOM_SEED if seed is None else seed)
        self.stream_seed = self.random.getrandbits(64)
        self.samples = []
        self.errors = []
        self.hooks = []
        self.checker = None
        self.first_release = 0

        # stream position
        self.epoch = 0
        self.position = 0
        self.committed_epoch = 0
        self.epoch_serial = 0
        self.ckpt_shift_seen = False
        self.restore_shift_seen = False
        self.checkpoint_state = None
        self.restores = 0
        self.check_restores = True
        self.core_resets = 0

        # core clock edges
        self.main_edges = 0
        self.checker_edges = 0
        self.main_seen = 0
        self.checker_seen = 0

        # driven inputs
        self.rst_schedule = {}
        self.rst_value = 0
        self.flips = {}
        self.output_flips = {}
        self.glitches = {}
        self.stream_hold = None
        self.recovery_mode = "auto"
        self.recovery_rise = (1, 6)
        self.recovery_fall = (1, 6)
        self.recovery_value = 0
        self.recovery_countdown = None
        self.apb_queue = deque()
        self.apb_phase = "idle"
        self.apb_current = None

        self.handles = {name: getattr(dut, name) for name in SAMPLED}

    # -------------------------------------------------------------------------
    # Start-up
    # -------------------------------------------------------------------------
    @property
    def now(self):
        """Number of the current clk cycle."""
        return len(self.samples)

    async def start(self, reset_cycles=10, checker=True, ack_lag=0):
        """Starts the clock, the driver and the cycle checker, and ends the first reset.

        Returns the first cycle after the reset (R of the datasheet).
        """
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "recovery_ack",
                     "flip_main", "flip_checker", "glitch_main", "flip_index", "flip_checker_out"):
            getattr(dut, name).value = 0
        dut.soc_in.value = 0
        self.set_ack_lag(ack_lag)
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._count_main())
        cocotb.start_soon(self._count_checker())
        cocotb.start_soon(self._run())
        if checker:
            self.start_checker()
        release = self.reset(cycles=reset_cycles, at=0)
        self.first_release = release
        await self.until_cycle(release)
        return release

    def start_checker(self):
        """Starts the cycle checker; a checker that cannot be loaded fails the test at the end."""
        try:
            from ls_checker import LsChecker
        except ImportError as error:
            self.errors.append(f"cycle checker not available: {error}")
            return
        params = {name.lower(): value for name, value in self.params.items()}
        self.checker = LsChecker(self.dut, params, log=cocotb.log)
        self.checker.start()

    def set_ack_lag(self, lag):
        """Quiesce acknowledge lag of both cores, in core cycles (0 to 7)."""
        self.dut.main_ack_lag.value = lag
        self.dut.checker_ack_lag.value = lag

    # -------------------------------------------------------------------------
    # Per-cycle loop
    # -------------------------------------------------------------------------
    async def _count_main(self):
        while True:
            await RisingEdge(self.dut.main_clk)
            self.main_edges += 1

    async def _count_checker(self):
        while True:
            await RisingEdge(self.dut.checker_clk)
            self.checker_edges += 1

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self._drive(self.now)
            await ReadOnly()
            self._sample()
            await RisingEdge(self.dut.clk)

    def _sample(self):
        sample = Sample(self.now)
        for name, handle in self.handles.items():
            setattr(sample, name, int(handle.value))
        self._complete_apb(sample)
        self.samples.append(sample)

    def _drive(self, cycle):
        dut = self.dut
        if self.samples:
            last = self.samples[-1]
            last.main_edge = self.main_edges != self.main_seen
            last.checker_edge = self.checker_edges != self.checker_seen
            self.main_seen = self.main_edges
            self.checker_seen = self.checker_edges
            self._follow_stream(last)

        for hook in list(self.hooks):
            if hook(self, cycle) is False:
                self.hooks.remove(hook)

        # core upsets and output glitches
        flip = self.flips.pop(cycle, None)
        glitch = self.glitches.pop(cycle, None)
        dut.flip_main.value = int(flip is not None and flip[0] == "main")
        dut.flip_checker.value = int(flip is not None and flip[0] == "checker")
        dut.glitch_main.value = int(glitch is not None)
        if flip is not None:
            dut.flip_index.value = flip[1]
        elif glitch is not None:
            dut.flip_index.value = glitch
        dut.flip_checker_out.value = self.output_flips.pop(cycle, 0)

        # reset
        if cycle in self.rst_schedule:
            self.rst_value = self.rst_schedule.pop(cycle)
        dut.rst_n.value = self.rst_value

        self._drive_recovery()
        self._drive_apb()

        value = self.stream_hold if self.stream_hold is not None else self.stream(self.epoch, self.position)
        dut.soc_in.value = value

    # -------------------------------------------------------------------------
    # Input stream
    # -------------------------------------------------------------------------
    def stream(self, epoch, position):
        """SoC inputs for a main-core cycle, a function of the checkpoint and the cycles since it."""
        value = 0
        for word in range(-(-self.p.inputs // 64)):
            x = (self.stream_seed ^ (epoch * 0x9E3779B97F4A7C15) ^ (position << 20) ^ word) & MASK64
            x = ((x ^ (x >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
            x = ((x ^ (x >> 27)) * 0x94D049BB133111EB) & MASK64
            value |= (x ^ (x >> 31)) << (64 * word)
        return value & ((1 << self.p.inputs) - 1)

    def _follow_stream(self, last):
        """Moves the stream to the main core's position after the edge that ended the last cycle."""
        dut = self.dut
        if last.main_edge:
            if not last.main_rst_n:
                self.epoch = 0
                self.position = 0
                self.ckpt_shift_seen = False
            elif last.main_scan_en:
                self.position = 0
                if last.main_quiesce_req:
                    self.ckpt_shift_seen = True
                else:
                    self.restore_shift_seen = True
            else:
                self.position += 1
        if not last.rst_n:
            self.committed_epoch = 0
            self.checkpoint_state = None
            self.ckpt_shift_seen = False
            self.restore_shift_seen = False

        # A checkpoint commits when its quiesce request falls without a fault
        # pulse, and the resumed core reads the new stream in that same cycle.
        if self.ckpt_shift_seen and not int(dut.main_quiesce_req.value) and not int(dut.main_scan_en.value):
            self.ckpt_shift_seen = False
            if int(dut.main_rst_n.value) and not int(dut.fault_event.value):
                self.epoch_serial += 1
                self.committed_epoch = self.epoch_serial
                self.epoch = self.committed_epoch
                self.position = 0
                self.checkpoint_state = int(dut.u_main.state_q.value)

        # A restore ends with scan enable low and both cores holding the checkpoint.
        if self.restore_shift_seen and not int(dut.main_scan_en.value):
            self.restore_shift_seen = False
            self.epoch = self.committed_epoch
            self.position = 0
            self.restores += 1
            if self.check_restores:
                self.check_cores(self.checkpoint_state, "after a restore")

    def check_cores(self, expected, when):
        """Records an error unless both cores hold the expected state."""
        if expected is None:
            self.errors.append(f"cycle {self.now}: a restore ran without a committed checkpoint")
            return
        for name in ("u_main", "u_checker"):
            seen = int(getattr(self.dut, name).state_q.value)
            if seen != expected:
                diff = seen ^ expected
                flops = [i for i in range(self.layout.flops) if diff >> i & 1][:8]
                self.errors.append(f"cycle {self.now}: {name} state differs from the checkpoint {when}, "
                                   f"flops {flops}")

    def core_state(self, core):
        return int(getattr(self.dut, "u_main" if core == "main" else "u_checker").state_q.value)

    # -------------------------------------------------------------------------
    # Upsets and reset
    # -------------------------------------------------------------------------
    def flip(self, core, index, cycle):
        """Inverts flop index of one core ("main" or "checker") at the edge that ends the cycle."""
        assert cycle >= self.now, f"flip for cycle {cycle} asked in cycle {self.now}"
        assert cycle not in self.glitches, f"flip and glitch share flip_index in cycle {cycle}"
        self.flips[cycle] = (core, index)

    def flip_checker_out(self, mask, cycle):
        """Inverts the checker's outputs in mask at the subsystem's port for one cycle."""
        assert cycle >= self.now, f"output flip for cycle {cycle} asked in cycle {self.now}"
        self.output_flips[cycle] = self.output_flips.get(cycle, 0) ^ mask

    def glitch(self, bit, cycle):
        """Inverts main_out[bit] in one cycle, leaving the main core's state as it is."""
        assert cycle >= self.now, f"glitch for cycle {cycle} asked in cycle {self.now}"
        assert cycle not in self.flips, f"flip and glitch share flip_index in cycle {cycle}"
        self.glitches[cycle] = bit

    def reset(self, cycles=10, at=None):
        """Drives rst_n low for a number of cycles from cycle at; returns the first cycle after the reset."""
        start = self.now if at is None else at
        self.rst_schedule[start] = 0
        self.rst_schedule[start + cycles] = 1
        return start + cycles + 2

    def reset_cycle(self, cycle):
        """True when the subsystem is in reset in a cycle, from rst_n as sampled by its two flops."""
        return not (self.samples[cycle - 2].rst_n and self.samples[cycle - 1].rst_n) if cycle >= 2 else True

    # -------------------------------------------------------------------------
    # SoC recovery handshake
    # -------------------------------------------------------------------------
    def recovery(self, mode, rise=None, fall=None):
        """Sets the responder: "auto" (random delays), "high", "low" or "hold" (keeps its value)."""
        self.recovery_mode = mode
        if rise is not None:
            self.recovery_rise = rise
        if fall is not None:
            self.recovery_fall = fall
        self.recovery_countdown = None

    def _drive_recovery(self):
        mode = self.recovery_mode
        if mode == "high":
            self.recovery_value = 1
        elif mode == "low":
            self.recovery_value = 0
        elif mode == "auto" and self.samples:
            request = self.samples[-1].recovery_req
            if request != self.recovery_value:
                if self.recovery_countdown is None:
                    span = self.recovery_rise if request else self.recovery_fall
                    self.recovery_countdown = self.random.randint(*span) - 1
                if self.recovery_countdown <= 0:
                    self.recovery_value = request
                    self.recovery_countdown = None
                else:
                    self.recovery_countdown -= 1
            else:
                self.recovery_countdown = None
        self.dut.recovery_ack.value = self.recovery_value

    # -------------------------------------------------------------------------
    # APB master
    # -------------------------------------------------------------------------
    def _complete_apb(self, sample):
        current = self.apb_current
        if self.apb_phase == "access" and sample.psel and sample.penable and sample.pready:
            current.error = sample.pslverr
            current.rdata = sample.prdata
            current.cycle = sample.cycle
            current.done = True
            self.apb_phase = "idle"
            self.apb_current = None

    def _drive_apb(self):
        dut = self.dut
        if self.apb_phase == "setup":
            dut.penable.value = 1
            self.apb_phase = "access"
            return
        if self.apb_phase == "idle" and self.apb_queue:
            transfer = self.apb_queue[0]
            if transfer.at is None or transfer.at - 1 <= self.now:
                if transfer.at is not None and transfer.at - 1 < self.now:
                    self.errors.append(f"APB access asked for cycle {transfer.at} could start only "
                                       f"in cycle {self.now + 1}")
                self.apb_queue.popleft()
                self.apb_current = transfer
                self.apb_phase = "setup"
                dut.psel.value = 1
                dut.penable.value = 0
                dut.pwrite.value = int(transfer.write)
                dut.paddr.value = transfer.addr
                dut.pwdata.value = transfer.data & 0xFFFFFFFF
                dut.pstrb.value = transfer.strb
                dut.pprot.value = 0
                return
        if self.apb_phase == "idle":
            dut.psel.value = 0
            dut.penable.value = 0
            dut.pwrite.value = 0

    async def transfer(self, write, addr, data=0, strb=0xF, at=None, limit=100000):
        """One APB transfer; returns it with error, rdata and cycle (its access cycle).

        With at, the setup phase is driven in cycle at - 1, so that the access
        phase is cycle at when pready is high.
        """
        addr = REG.get(addr, addr)
        transfer = Transfer(write, addr, data, strb if write else 0, at)
        self.apb_queue.append(transfer)
        started = self.now
        while not transfer.done:
            await RisingEdge(self.dut.clk)
            if self.now - started > limit:
                raise AssertionError(f"APB transfer to 0x{addr:02x} not complete after {limit} cycles")
        return transfer

    async def read(self, addr, at=None):
        """(data, pslverr, access cycle) of a read."""
        transfer = await self.transfer(False, addr, at=at)
        return transfer.rdata, transfer.error, transfer.cycle

    async def write(self, addr, data, strb=0xF, at=None):
        """(pslverr, access cycle) of a write."""
        transfer = await self.transfer(True, addr, data, strb, at=at)
        return transfer.error, transfer.cycle

    async def reg(self, name):
        """Value of a register; a refused read fails the test."""
        data, error, cycle = await self.read(name)
        assert not error, f"read of {name} refused in cycle {cycle}"
        return data

    async def set_reg(self, name, value):
        """Writes a register; a refused write fails the test. Returns the access cycle."""
        error, cycle = await self.write(name, value)
        assert not error, f"write of {name} = 0x{value:x} refused in cycle {cycle}"
        return cycle

    async def in_reset(self, operation, *args, **kwargs):
        """Runs a register operation whose transfer starts in the first reset, from cycle 3.

        The first two cycles are left alone because the reset has not yet
        passed the subsystem's two reset flops.
        """
        await self.until_cycle(3)
        return await operation(*args, **kwargs)

    async def status(self):
        return status_fields(await self.reg("STATUS"))

    async def command(self, name, group=0, at=None):
        """(pslverr, access cycle) of a COMMAND write."""
        return await self.write("COMMAND", 1 << CMD[name] | group << 8, at=at)

    # -------------------------------------------------------------------------
    # Waiting
    # -------------------------------------------------------------------------
    async def tick(self, cycles=1):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def until_cycle(self, cycle):
        """Returns in cycle 'cycle', after its rising edge."""
        while self.now < cycle:
            await RisingEdge(self.dut.clk)

    async def until(self, predicate, limit, what):
        """Waits for the first new sample that meets predicate(sample); returns that sample."""
        first = self.now
        while True:
            await RisingEdge(self.dut.clk)
            sample = self.samples[-1]
            if sample.cycle >= first and predicate(sample):
                return sample
            if self.now - first > limit:
                raise AssertionError(f"{what}: not seen within {limit} cycles of cycle {first}")

    async def until_state(self, state, limit=100000, compare_on=None):
        """Polls STATUS until STATE reads state (and COMPARE_ON, when given); returns the read's cycle."""
        first = self.now
        while True:
            data, error, cycle = await self.read("STATUS")
            if not error and data & 0xF == state and compare_on in (None, data >> 14 & 1):
                return cycle
            if self.now - first > limit:
                raise AssertionError(f"STATUS.STATE never read {state} within {limit} cycles "
                                     f"(last 0x{data:x})")

    async def until_running(self, limit=200000):
        """Waits until the pair runs again with the compare live; returns the cycle of that STATUS read."""
        return await self.until_state(ST_RUN, limit, compare_on=1)

    def resume_cycle(self, after):
        """First cycle after 'after' that ends with a functional edge of the main core."""
        sample = self.first(lambda s: s.main_edge and s.main_rst_n and not s.main_scan_en, after + 1)
        return sample.cycle if sample else None

    # -------------------------------------------------------------------------
    # Sample queries
    # -------------------------------------------------------------------------
    def first(self, predicate, start=0, end=None):
        """First sample from cycle start that meets the predicate, or None."""
        for sample in self.samples[start:end]:
            if predicate(sample):
                return sample
        return None

    def count(self, predicate, start=0, end=None):
        return sum(1 for sample in self.samples[start:end] if predicate(sample))

    def fault_pulses(self, start=None, end=None):
        """fault_event cycles, by default from the first cycle after the first reset."""
        start = self.first_release if start is None else start
        return [s.cycle for s in self.samples[start:end] if s.fault_event]

    # -------------------------------------------------------------------------
    # Sequences
    # -------------------------------------------------------------------------
    def group_mask(self, outputs):
        """Group register bits of a set of differing output bits."""
        return sum(1 << g for g in {self.p.group_of(bit) for bit in outputs})

    def visible_bit(self):
        """A random mixing flop that drives at least one output directly."""
        return self.random.randrange(min(self.layout.mix_width, self.p.outputs))

    def mix_mask(self, bit):
        """Groups that a flipped mixing flop reaches in its first differing cycle."""
        return self.group_mask(self.layout.outputs_of_mix(bit))

    async def checkpoint(self, limit=100000):
        """CKPT command and the whole checkpoint, until the compare is live again; returns its cycles.

        The dictionary holds access (command), q (quiesce request), a
        (acknowledge), shift (first scan enable cycle), pulses (main core
        shift edges), resume (first cycle with the request low) and fault
        (the fault_event cycle of a state difference, else None).
        """
        error, access = await self.command("CKPT")
        assert not error, f"CKPT refused in cycle {access}"
        await self.until(lambda s: s.main_quiesce_req, 20, "main_quiesce_req after CKPT")
        sample = await self.until(lambda s: not s.main_quiesce_req, limit, "end of the checkpoint")
        await self.tick(self.p.delay + 2)
        return self.checkpoint_cycles(access, sample.cycle)

    def checkpoint_cycles(self, access, resume):
        q = self.first(lambda s: s.main_quiesce_req, access, resume).cycle
        a = self.first(lambda s: s.main_quiesce_ack, q, resume).cycle
        shift = self.first(lambda s: s.main_scan_en, a, resume)
        pulses = [s.cycle for s in self.samples[a + 1:resume] if s.main_edge]
        fault = self.first(lambda s: s.fault_event, q, resume + 1)
        return {"access": access, "q": q, "a": a, "shift": shift.cycle if shift else None, "pulses": pulses,
                "resume": resume, "fault": fault.cycle if fault else None}

    async def recovered(self, limit=200000):
        """Waits for the end of a rollback (recovery_req low, then ROLLBACK_DONE); returns the RUN cycle."""
        return await self.until_running(limit)

    def running_window_ok(self, start, end):
        """Cycles in [start, end) in which soc_out is not main_out."""
        return [s.cycle for s in self.samples[start:end] if s.soc_out != s.main_out]

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------
    def figure(self, name, value, bound):
        """Prints a measured figure and fails when it passes its bound."""
        print(f"FIGURE {name} {value} {bound}", flush=True)
        if value > bound:
            self.errors.append(f"figure {name} is {value}, above its bound {bound}")

    def finish(self):
        """Stops the cycle checker and fails the test on any recorded error."""
        errors = list(self.errors)
        if self.checker is not None:
            self.checker.stop()
            errors += [f"checker: {error}" for error in self.checker.errors]
        if errors:
            shown = "\n  ".join(errors[:20])
            raise AssertionError(f"{len(errors)} errors:\n  {shown}")
