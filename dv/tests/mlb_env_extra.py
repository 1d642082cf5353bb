# =============================================================================
# mlb_env_extra.py : extra drivers for window, wrapper and four-state tests
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mlb_env import (
    CMD_ARM, REG, ST_RELOADED, Clocks, Watchdog, safe_in,
    safe_out,
)


# =============================================================================
# Signal helpers
# =============================================================================

def known(signal):
    """Integer value of a signal, or None while any bit is X or Z."""
    value = signal.value
    if not value.is_resolvable:
        return None
    return int(value)


def reverse_bits(value, width):
    result = 0
    for bit in range(width):
        result |= ((value >> bit) & 1) << (width - 1 - bit)
    return result


# =============================================================================
# Zero-wait APB with completion edges
# =============================================================================

class EdgeApb:
    """APB transfers driven by hand, so a test knows the completion edge.

    The edge is the number of clk edges that the scan monitor has recorded
    when the transfer completes, so the state in the cycle before it is
    monitor.samples[edge - 1]. Values that are not resolvable come back as
    None. The cocotbext host must be idle while this driver is used.
    """

    def __init__(self, dut, monitor=None):
        self.dut = dut
        self.monitor = monitor
        self.edges = 0
        self.raw = ""
        cocotb.start_soon(self._count())

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edges += 1

    def edge(self):
        if self.monitor is not None and self.monitor.enabled:
            return len(self.monitor.samples)
        return self.edges

    async def transfer(self, write, addr, data=0, strb=0xF, max_cycles=5000, at_edge=False):
        """at_edge starts the setup phase now, for a caller already at a rising edge."""
        dut = self.dut
        if not at_edge:
            await RisingEdge(dut.clk)
        dut.PSEL.value = 1
        dut.PENABLE.value = 0
        dut.PWRITE.value = int(bool(write))
        dut.PADDR.value = addr
        dut.PWDATA.value = data & 0xFFFFFFFF
        dut.PSTRB.value = strb
        dut.PPROT.value = 0
        await RisingEdge(dut.clk)
        dut.PENABLE.value = 1
        for _ in range(max_cycles):
            await FallingEdge(dut.clk)
            ready = known(dut.PREADY)
            if ready:
                error = known(dut.PSLVERR)
                rdata = known(dut.PRDATA)
                self.raw = str(dut.PRDATA.value)
                await RisingEdge(dut.clk)
                edge = self.edge()
                dut.PSEL.value = 0
                dut.PENABLE.value = 0
                dut.PWRITE.value = 0
                return error, rdata, edge
            await RisingEdge(dut.clk)
        raise AssertionError(f"APB transfer to 0x{addr:02x} never completed")

    async def write(self, addr, data, strb=0xF):
        error, _, edge = await self.transfer(1, addr, data, strb)
        return error, edge

    async def read(self, addr):
        error, data, edge = await self.transfer(0, addr)
        return data, error, edge

    async def read_ok(self, name):
        data, error, _ = await self.read(REG[name])
        assert error == 0, f"read of {name} refused or unknown (PSLVERR {error})"
        assert data is not None, f"read of {name} returned unknown bits {self.raw}"
        return data

    async def write_ok(self, name, value):
        error, edge = await self.write(REG[name], value)
        assert error == 0, f"write of {name} = 0x{value:x} refused or unknown (PSLVERR {error})"
        return edge


# =============================================================================
# Wrapper chain access
# =============================================================================

class WrapperChain:
    """Serial and parallel WBR scans by chain position.

    Position 0 is input cell 0 next to WSI, and the last position is the
    last output cell next to WSO.
    """

    def __init__(self, dut, serial, num_func_in, num_func_out):
        self.dut = dut
        self.serial = serial
        self.num_func_in = num_func_in
        self.num_func_out = num_func_out
        self.length = num_func_in + num_func_out
        self.segment = self.length // 8

    def split(self, vector):
        inputs = vector & ((1 << self.num_func_in) - 1)
        outputs = vector >> self.num_func_in
        return inputs, outputs

    def join(self, inputs, outputs):
        return inputs | (outputs << self.num_func_in)

    async def scan(self, vector, capture=True, update=True, watch=None):
        """Loads vector, returns the captured (or previous) chain contents.

        watch is called once per WRCK cycle during the shift.
        """
        serial = self.serial
        data_in = reverse_bits(vector, self.length)
        out = 0
        if capture:
            await serial.cycle(0, capture=1)
        for k in range(self.length):
            out |= await serial.cycle(0, shift=1, wsi=(data_in >> k) & 1) << k
            if watch is not None:
                watch(k)
        if update:
            await serial.cycle(0, update=1)
        await serial.cycle(0)
        return reverse_bits(out, self.length)

    async def parallel_scan(self, vector, capture=True, update=True, watch=None):
        """Parallel load over WPI, returns the chain contents seen on WPO."""
        dut = self.dut
        segment = self.segment
        seen = 0
        if capture:
            await self.serial.cycle(0, capture=1)
        for cycle in range(segment):
            word = 0
            for k in range(8):
                word |= ((vector >> (k * segment + segment - 1 - cycle)) & 1) << k
            await FallingEdge(dut.WRCK)
            wpo = int(dut.WPO.value)
            for k in range(8):
                seen |= ((wpo >> k) & 1) << (k * segment + segment - 1 - cycle)
            dut.SelectWIR.value = 0
            dut.CaptureWR.value = 0
            dut.ShiftWR.value = 1
            dut.UpdateWR.value = 0
            dut.WPI.value = word
            await RisingEdge(dut.WRCK)
            if watch is not None:
                watch(cycle)
        await FallingEdge(dut.WRCK)
        dut.ShiftWR.value = 0
        dut.WPI.value = 0
        if update:
            await self.serial.cycle(0, update=1)
        await self.serial.cycle(0)
        return seen


# =============================================================================
# Functional path checker
# =============================================================================

class FunctionalPath:
    """Checks core_func_in and soc_func_out after every clk edge.

    mode selects the rule: "transparent", "isolate_bypass", "extest_in",
    "extest_out" or None (not checked). update holds the update-stage
    inputs and outputs that the EXTEST rows use.
    """

    def __init__(self, dut, num_func_in, num_func_out):
        self.dut = dut
        self.num_func_in = num_func_in
        self.num_func_out = num_func_out
        self.safe_in = safe_in(num_func_in)
        self.safe_out = safe_out(num_func_out)
        self.mode = None
        self.update = (0, 0)
        self.errors = []
        self.checks = 0
        self.out_changes = 0
        self.in_changes = 0
        self._last = None
        cocotb.start_soon(self._run())

    def expected(self, soc_in, core_out):
        update_in, update_out = self.update
        if self.mode == "transparent":
            return soc_in, core_out
        if self.mode == "isolate_bypass":
            return self.safe_in, self.safe_out
        if self.mode == "extest_in":
            return update_in, core_out
        if self.mode == "extest_out":
            return soc_in, update_out
        return None

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.mode is None:
                self._last = None
                continue
            soc_in = int(dut.soc_func_in.value)
            core_out = int(dut.core_func_out.value)
            core_in = int(dut.core_func_in.value)
            soc_out = int(dut.soc_func_out.value)
            if self._last is not None:
                self.in_changes += soc_in != self._last[0]
                self.out_changes += core_out != self._last[1]
            self._last = (soc_in, core_out)
            want_in, want_out = self.expected(soc_in, core_out)
            self.checks += 1
            if (core_in, soc_out) != (want_in, want_out) and len(self.errors) < 10:
                self.errors.append(
                    f"{self.mode}: core_func_in 0x{core_in:x} (want 0x{want_in:x}), "
                    f"soc_func_out 0x{soc_out:x} (want 0x{want_out:x})"
                )

    def assert_clean(self, label):
        assert not self.errors, f"{label}: functional path wrong\n  " + "\n  ".join(self.errors)


class InputStirrer:
    """Changes soc_func_in at random falling clk edges while enabled."""

    def __init__(self, dut, num_func_in, seed):
        self.dut = dut
        self.width = num_func_in
        self.rng = random.Random(seed)
        self.enabled = True
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            if self.enabled and self.rng.random() < 0.3:
                self.dut.soc_func_in.value = self.rng.getrandbits(self.width)


# =============================================================================
# Handshake traces
# =============================================================================

class EdgeRecorder:
    """Samples the named signals after every clk edge while enabled."""

    def __init__(self, dut, names, safe_out_value=None):
        self.dut = dut
        self.names = names
        self.safe_out = safe_out_value
        self.rows = []
        self.enabled = False
        cocotb.start_soon(self._run())

    def start(self):
        self.rows = []
        self.enabled = True

    def stop(self):
        self.enabled = False
        return self.rows

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.enabled:
                continue
            await ReadOnly()
            row = {name: int(getattr(dut, name).value) for name in self.names}
            if self.safe_out is not None:
                soc_out = int(dut.soc_func_out.value)
                row["isolated"] = int(soc_out == self.safe_out and int(dut.core_func_out.value) != soc_out)
            self.rows.append(row)


def first_edge(rows, name, value, after=-1):
    """First row index above after at which name has value, or None."""
    return next((e for e in range(after + 1, len(rows)) if rows[e][name] == value), None)


# =============================================================================
# Reload run driver
# =============================================================================

ARM_PHASES = ("immediate", "first_load", "capture", "stall", "random")


def classify_edge(samples, edge, settle):
    """Run phase in the cycle before edge: entry, load, gap or stall."""
    if edge <= 0 or edge > len(samples):
        return "unknown"
    before = samples[edge - 1]
    if before[1]:
        return "load"
    if not any(sample[1] for sample in samples[:edge]):
        return "entry"
    last_pulse = next((e for e in range(edge - 1, -1, -1) if samples[e][0]), None)
    if last_pulse is None or edge - 1 - last_pulse > settle + 3:
        return "stall"
    return "gap"


def load_start(samples, edge):
    """Edge at which the load that holds edge - 1 began."""
    for e in range(min(edge - 1, len(samples) - 1), 0, -1):
        if not samples[e][1]:
            return None
        if not samples[e - 1][1]:
            return e
    return None


class ReloadDriver:
    """Feeds the armed sets of a reload run with chosen ARM timing.

    On each RELOADED interrupt the next SEED and MASK_NEXT are written
    (SEED is skipped when it repeats, so the boundary reuses the register),
    and ARM is written in the chosen phase. A write of SEED or MASK_NEXT0
    right after an ARM inside a load must be refused. When the boundary
    takes the set at once, a second ARM and a refused write of the set are
    placed inside the first load of the new window.
    """

    def __init__(self, env, apb, run, phases, rng, skip_seed=()):
        self.env = env
        self.apb = apb
        self.run = run
        self.phases = list(phases)
        self.rng = rng
        self.skip_seed = set(skip_seed)
        self.arm_edges = []
        self.reloaded = 0
        self.refusals = 0
        self.first_load_probes = 0

    async def _wait_irq(self, max_cycles=20000):
        dut = self.env.dut
        for _ in range(max_cycles):
            await FallingEdge(dut.clk)
            if known(dut.irq) == 1:
                return True
            if known(dut.core_reset_req) == 1:
                return False
        raise AssertionError("RELOADED interrupt never came")

    async def _wait_scan_en(self, level, max_cycles):
        dut = self.env.dut
        for _ in range(max_cycles):
            if int(dut.core_scan_en.value) == level:
                return True
            await FallingEdge(dut.clk)
        return False

    async def _cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.env.dut.clk)

    async def _wait_stall(self, max_cycles=5000):
        dut = self.env.dut
        quiet = 0
        for _ in range(max_cycles):
            await FallingEdge(dut.clk)
            if int(dut.core_clk.value) or int(dut.core_scan_en.value):
                quiet = 0
            else:
                quiet += 1
            if quiet > self.run.settle + 6:
                return
        raise AssertionError("boundary stall never began")

    async def _probe_first_load(self, window):
        run = self.run
        env = self.env
        if not await self._wait_scan_en(1, 4 * run.chain_length + run.settle + 16):
            raise AssertionError(f"window {window}: first load did not follow the boundary")
        await self._cycles(self.rng.randrange(0, max(1, 4 * run.chain_length - 20)))
        error, edge = await self.apb.write(REG["CMD"], CMD_ARM)
        assert error == 0, f"window {window}: ARM in the first load refused"
        self.arm_edges.append((window, "first_load", classify_edge(env.monitor.samples, edge, run.settle), edge))
        error, _ = await self.apb.write(REG["SEED"], run.seeds[window] ^ 0x00A5A500)
        assert error == 1, f"window {window}: SEED write in the first load of the window not refused"
        error, last = await self.apb.write(REG["MASK_NEXT0"], ~run.masks[window] & ((1 << env.num_chains) - 1))
        assert error == 1, f"window {window}: MASK_NEXT0 write in the first load of the window not refused"
        assert classify_edge(env.monitor.samples, last, run.settle) == "load", "probe left the first load"
        self.refusals += 2
        self.first_load_probes += 1

    async def drive(self):
        run = self.run
        env = self.env
        settle = run.settle
        chain_mask = (1 << env.num_chains) - 1
        for window in range(1, run.window_count):
            assert await self._wait_irq(), f"run ended before the set of window {window} was taken"
            self.reloaded += 1
            phase = self.phases[(window - 1) % len(self.phases)]
            if window not in self.skip_seed:
                error, _ = await self.apb.write(REG["SEED"], run.seeds[window])
                assert error == 0, f"window {window}: SEED write refused after RELOADED"
            error, _ = await self.apb.write(REG["MASK_NEXT0"], run.masks[window] & chain_mask)
            assert error == 0, f"window {window}: MASK_NEXT0 write refused after RELOADED"
            error, _ = await self.apb.write(REG["STATUS"], ST_RELOADED)
            assert error == 0

            if phase == "first_load":
                if await self._wait_scan_en(1, 4):
                    await self._cycles(self.rng.randrange(0, 3))
            elif phase == "capture":
                await self._wait_scan_en(0, 4 * run.chain_length)
            elif phase == "stall":
                await self._wait_stall()
                await self._cycles(self.rng.randrange(0, 40))
            elif phase == "random":
                await self._cycles(self.rng.randrange(0, 3 * (4 * run.chain_length + settle + 2)))
            error, edge = await self.apb.write(REG["CMD"], CMD_ARM)
            assert error == 0, f"window {window}: ARM refused in phase {phase}"
            where = classify_edge(env.monitor.samples, edge, settle)
            self.arm_edges.append((window, phase, where, edge))


            # a write right after ARM in the same load lands before the capture, so the set is still held
            start = load_start(env.monitor.samples, edge)
            if where == "load" and start is not None and edge - start <= 4 * run.chain_length - 2:
                if window % 2:
                    error, _ = await self.apb.write(REG["SEED"], run.seeds[window] ^ 0x5A5A0000)
                    name = "SEED"
                else:
                    error, _ = await self.apb.write(REG["MASK_NEXT0"], ~run.masks[window] & chain_mask)
                    name = "MASK_NEXT0"
                assert error == 1, f"window {window}: {name} write while ARMED not refused ({phase})"
                self.refusals += 1

            # the set stays held through the first load of the window it starts
            if where == "stall" or (run.window_patterns == 1 and where == "gap"):
                await self._probe_first_load(window)

        return self.arm_edges


# =============================================================================
# Four-state bench
# =============================================================================

class TolerantResponder:
    """Four-phase responder that ignores X on the request."""

    def __init__(self, dut, req, ack, delay=3, core_rst=None):
        self.dut = dut
        self.req = req
        self.ack = ack
        self.delay = delay
        self.core_rst = core_rst
        self.value = 0
        self.rises = 0
        self.count = 0
        self.set(0)
        cocotb.start_soon(self._run())

    def set(self, value):
        self.value = value
        self.ack.value = value
        if self.core_rst is not None:
            self.core_rst.value = value

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            target = known(self.req)
            if target is None or target == self.value:
                self.count = 0
                continue
            self.count += 1
            if self.count > self.delay:
                self.set(target)
                self.rises += target
                self.count = 0


class FourStateBench:
    """Bring-up for four-state runs: no cocotbext host, X-tolerant reads."""

    def __init__(self, dut, params, watchdog_cycles):
        self.dut = dut
        self.params = params
        self.num_func_in = params["NUM_FUNC_IN"]
        self.num_func_out = params["NUM_FUNC_OUT"]
        self.clocks = Clocks(dut)
        self.watchdog = Watchdog(dut, watchdog_cycles)

    def start_core_side(self, reset_delay=3, quiesce_delay=3):
        dut = self.dut
        self.quiesce = TolerantResponder(dut, dut.quiesce_req, dut.quiesce_ack, quiesce_delay)
        self.core_reset = TolerantResponder(dut, dut.core_reset_req, dut.core_reset_ack, reset_delay,
                                            core_rst=dut.rst)

    def idle_inputs(self):
        dut = self.dut
        dut.PSEL.value = 0
        dut.PENABLE.value = 0
        dut.PWRITE.value = 0
        dut.PADDR.value = 0
        dut.PWDATA.value = 0
        dut.PSTRB.value = 0
        dut.PPROT.value = 0
        dut.WPI.value = 0
        dut.fault_enable.value = 0
        dut.fault_chain.value = 0
        dut.fault_cell.value = 0
        dut.fault_value.value = 0
