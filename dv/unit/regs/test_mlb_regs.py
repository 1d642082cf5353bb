# ============================================================================
# test_mlb_regs.py : unit tests of the register file
# ============================================================================

import logging
import os
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer, with_timeout
from cocotbext.apb import ApbBus, ApbMaster

REPO = Path(__file__).resolve().parents[3]

NUM_CHAINS = int(os.environ.get("MLB_NUM_CHAINS", "32"))
MAX_CHAIN_LENGTH = int(os.environ.get("MLB_MAX_CHAIN_LENGTH", "1024"))
PAR_PORT_EN = int(os.environ.get("MLB_PAR_PORT_EN", "1"))
WINDOW_SIG_EN = int(os.environ.get("MLB_WINDOW_SIG_EN", "1"))
EDT_EN = int(os.environ.get("MLB_EDT_EN", "1"))

CLK_PERIOD_PS = 3124
WRCK_PERIOD_PS = 20000
RING_DEPTH = 16


def read_header(path):
    defines = {}
    pattern = re.compile(r"^#define\s+MLB_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)\s*$")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


H = read_header(REPO / "sw" / "mlb_regs.h")

# ----------------------------------------------------------------------------
# Build-dependent map
# ----------------------------------------------------------------------------
MASK_LOW_BITS = min(NUM_CHAINS, 32)
MASK_HIGH_BITS = max(NUM_CHAINS - 32, 0)

RESET_VALUES = {
    H["REG_ID"]: H["ID_VALUE"],
    H["REG_CONFIG"]: NUM_CHAINS
    | (MAX_CHAIN_LENGTH << H["CONFIG_MAX_CHAIN_LENGTH_SHIFT"])
    | (PAR_PORT_EN << H["CONFIG_PAR_PORT_EN_SHIFT"])
    | (WINDOW_SIG_EN << H["CONFIG_WINDOW_SIG_EN_SHIFT"])
    | (EDT_EN << H["CONFIG_EDT_EN_SHIFT"]),
    H["REG_CTRL"]: 0,
    H["REG_CMD"]: 0,
    H["REG_STATUS"]: 0,
    H["REG_IRQ_EN"]: 0,
    H["REG_SEED"]: 0,
    H["REG_CHAIN_LENGTH"]: MAX_CHAIN_LENGTH,
    H["REG_WINDOW_COUNT"]: H["WINDOW_COUNT_RESET"],
    H["REG_WINDOW_PATTERNS"]: H["WINDOW_PATTERNS_RESET"],
    H["REG_SE_SETTLE"]: H["SE_SETTLE_RESET"],
    H["REG_WEIGHT"]: 0,
    H["REG_MASK_NEXT0"]: 0,
    H["REG_FAIL_INFO"]: 0,
    H["REG_MISR"]: 0,
}
if MASK_HIGH_BITS:
    RESET_VALUES[H["REG_MASK_NEXT1"]] = 0
if not WINDOW_SIG_EN:
    RESET_VALUES[H["REG_EXPECTED"]] = 0

# writable bits of every RW register
RW_MASKS = {
    H["REG_CTRL"]: H["CTRL_RELOAD_MASK"] | H["CTRL_MODE_MASK"],
    H["REG_IRQ_EN"]: H["IRQ_EN_DONE"] | H["IRQ_EN_RELOADED"],
    H["REG_SEED"]: 0xFFFFFFFF,
    H["REG_CHAIN_LENGTH"]: H["CHAIN_LENGTH_MASK"],
    H["REG_WINDOW_COUNT"]: H["WINDOW_COUNT_MASK"],
    H["REG_WINDOW_PATTERNS"]: H["WINDOW_PATTERNS_MASK"],
    H["REG_SE_SETTLE"]: H["SE_SETTLE_MASK"],
    H["REG_WEIGHT"]: 0xFFFF,
    H["REG_MASK_NEXT0"]: (1 << MASK_LOW_BITS) - 1,
}
if MASK_HIGH_BITS:
    RW_MASKS[H["REG_MASK_NEXT1"]] = (1 << MASK_HIGH_BITS) - 1
if not WINDOW_SIG_EN:
    RW_MASKS[H["REG_EXPECTED"]] = 0xFFFFFFFF

CONFIG_REGS = [
    H["REG_CTRL"],
    H["REG_CHAIN_LENGTH"],
    H["REG_WINDOW_COUNT"],
    H["REG_WINDOW_PATTERNS"],
    H["REG_SE_SETTLE"],
    H["REG_WEIGHT"],
] + ([] if WINDOW_SIG_EN else [H["REG_EXPECTED"]])

SET_REGS = [H["REG_SEED"], H["REG_MASK_NEXT0"]] + (
    [H["REG_MASK_NEXT1"]] if MASK_HIGH_BITS else []
)

MAPPED = set(RESET_VALUES) | ({H["REG_SIG_DATA"]} if WINDOW_SIG_EN else set())


# ============================================================================
# Sequencer side of mlb_reg_if
# ============================================================================
class SeqModel:
    def __init__(self, dut):
        self.dut = dut
        self.ring = [0x51600000 + i for i in range(RING_DEPTH)]
        self.starts = 0
        self.aborts = 0
        self.arms = 0
        self.ring_log = []
        self.cycle = 0
        for name in (
            "extest_in",
            "armed",
            "set_held",
            "done_event",
            "reload_event",
            "code",
            "pass",
            "fail",
            "fail_map",
            "first_fail",
            "misr",
        ):
            getattr(dut, name).value = 0
        dut.idle.value = 1
        dut.ring_head.value = self.ring[0]

    def set_state(self, **fields):
        for name, value in fields.items():
            getattr(self.dut, name).value = value

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            start = int(dut.cmd_start.value)
            abort = int(dut.cmd_abort.value)
            arm = int(dut.cmd_arm.value)
            push = int(dut.ring_push.value)
            pop = int(dut.ring_pop.value)
            wdata = int(dut.ring_wdata.value)
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.starts += start
            self.aborts += abort
            self.arms += arm
            assert not (push and pop), "push and pop in one cycle"
            if push:
                self.ring.pop(0)
                self.ring.append(wdata)
                self.ring_log.append(("push", wdata, self.cycle))
            if pop:
                head = self.ring.pop(0)
                self.ring.append(head)
                self.ring_log.append(("pop", head, self.cycle))
            dut.ring_head.value = self.ring[0]


# ============================================================================
# 1500 register-access requester on WRCK
# ============================================================================
class Requester:
    def __init__(self, dut):
        self.dut = dut
        dut.req.value = 0
        dut.req_write.value = 0
        dut.req_addr.value = 0
        dut.req_wdata.value = 0
        self.ack_meta = 0
        self.ack_sync = 0

    async def wait_ack(self, level):
        while True:
            await RisingEdge(self.dut.wrck)
            self.ack_sync, self.ack_meta = self.ack_meta, int(self.dut.ack.value)
            if self.ack_sync == level:
                return

    async def raise_request(self, offset, write, data):
        await RisingEdge(self.dut.wrck)
        self.dut.req_write.value = int(write)
        self.dut.req_addr.value = offset >> 2
        self.dut.req_wdata.value = data
        self.dut.req.value = 1

    async def complete(self):
        await self.wait_ack(1)
        rdata = int(self.dut.ack_rdata.value)
        error = int(self.dut.ack_error.value)
        self.dut.req.value = 0
        await self.wait_ack(0)
        return rdata, error

    async def access(self, offset, write=False, data=0):
        await self.raise_request(offset, write, data)
        return await with_timeout(self.complete(), 5, "us")

    async def read(self, offset):
        return await self.access(offset, False, 0)

    async def write(self, offset, data):
        return await self.access(offset, True, data)


# ============================================================================
# Environment
# ============================================================================
class Env:
    def __init__(self, dut):
        self.dut = dut
        dut.rst_n.value = 0
        dut.quiesce_ack.value = 0
        dut.core_reset_ack.value = 0
        dut.safe.value = 0
        self.seq = SeqModel(dut)
        self.requester = Requester(dut)
        Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start()
        cocotb.start_soon(self._start_wrck())
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        cocotb.start_soon(self.seq.run())

    async def _start_wrck(self):
        # asynchronous phase against clk
        await Timer(1300, "ps")
        Clock(self.dut.wrck, WRCK_PERIOD_PS, unit="ps").start()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, length=5):
        self.dut.rst_n.value = 0
        await self.cycles(length)
        self.dut.rst_n.value = 1
        await self.cycles(2)

    # The host returns during the access phase. Both helpers return at the
    # falling edge after it completes, where flop outputs are settled.
    async def write(self, offset, value, error=False, strb=-1):
        await self.apb.write(offset, value, strb=strb, error_expected=error)
        await FallingEdge(self.dut.clk)

    async def read(self, offset, error=False):
        value = await self.apb.read(offset, error_expected=error)
        await FallingEdge(self.dut.clk)
        return value

    async def snapshot(self):
        return {offset: await self.read(offset) for offset in sorted(RESET_VALUES)}


async def setup(dut):
    env = Env(dut)
    await env.reset()
    return env


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def reset_values(dut):
    env = await setup(dut)

    for offset, value in sorted(RESET_VALUES.items()):
        assert await env.read(offset) == value, f"offset {offset:#04x}"

    assert int(dut.chain_length.value) == MAX_CHAIN_LENGTH
    assert int(dut.window_count.value) == 1
    assert int(dut.window_patterns.value) == 1
    assert int(dut.settle.value) == 2
    assert int(dut.reload.value) == 0
    assert int(dut.mode.value) == 0
    assert int(dut.expected.value) == 0
    assert int(dut.seed.value) == 0
    assert int(dut.weight.value) == 0
    assert int(dut.mask_next.value) == 0
    assert int(dut.irq.value) == 0
    assert int(dut.ack.value) == 0


@cocotb.test()
async def read_write_fields(dut):
    env = await setup(dut)

    for offset, mask in RW_MASKS.items():
        await env.write(offset, 0xFFFFFFFF)
        assert await env.read(offset) == mask, f"offset {offset:#04x}"
        await env.write(offset, 0xA5A5A5A5)
        assert await env.read(offset) == 0xA5A5A5A5 & mask, f"offset {offset:#04x}"

    # the values reach the sequencer and datapath
    assert int(dut.chain_length.value) == 0xA5A5A5A5 & H["CHAIN_LENGTH_MASK"]
    assert int(dut.window_count.value) == 0xA5A5A5A5 & H["WINDOW_COUNT_MASK"]
    assert int(dut.window_patterns.value) == 0xA5A5A5A5 & H["WINDOW_PATTERNS_MASK"]
    assert int(dut.settle.value) == 0xA5A5A5A5 & H["SE_SETTLE_MASK"]
    assert int(dut.reload.value) == 1
    assert int(dut.mode.value) == 0
    assert int(dut.seed.value) == 0xA5A5A5A5
    assert int(dut.weight.value) == 0xA5A5
    expected_mask = 0xA5A5A5A5 & ((1 << MASK_LOW_BITS) - 1)
    if MASK_HIGH_BITS:
        expected_mask |= (0xA5A5A5A5 & ((1 << MASK_HIGH_BITS) - 1)) << 32
    assert int(dut.mask_next.value) == expected_mask
    assert int(dut.expected.value) == (0 if WINDOW_SIG_EN else 0xA5A5A5A5)

    # read-only registers ignore writes without error
    for offset in (H["REG_ID"], H["REG_CONFIG"], H["REG_FAIL_INFO"], H["REG_MISR"]):
        await env.write(offset, 0x12345678)
        assert await env.read(offset) == RESET_VALUES[offset]

    # CMD reads zero
    assert await env.read(H["REG_CMD"]) == 0


@cocotb.test()
async def status_inputs(dut):
    env = await setup(dut)

    env.seq.set_state(
        idle=0,
        armed=1,
        **{"pass": 1},
        fail=1,
        code=0x9,
        extest_in=1,
        fail_map=0xBEEF,
        first_fail=0x7,
        misr=0x600DF00D,
    )
    dut.safe.value = 1
    await env.cycles(3)
    status = await env.read(H["REG_STATUS"])
    expected = (
        H["STATUS_BUSY"]
        | H["STATUS_ARMED"]
        | H["STATUS_PASS"]
        | H["STATUS_FAIL"]
        | H["STATUS_EXTEST_IN"]
        | H["STATUS_ISOLATE"]
        | (0x9 << H["STATUS_CODE_SHIFT"])
    )
    assert status == expected, f"STATUS {status:#x}"
    assert await env.read(H["REG_FAIL_INFO"]) == 0xBEEF | (0x7 << H["FAIL_INFO_FIRST_FAIL_SHIFT"])
    assert await env.read(H["REG_MISR"]) == 0x600DF00D

    # STATUS.ISOLATE passes through a two-flop synchronizer
    dut.safe.value = 0
    await env.cycles(3)
    assert not await env.read(H["REG_STATUS"]) & H["STATUS_ISOLATE"]


@cocotb.test()
async def acknowledge_synchronizers(dut):
    env = await setup(dut)

    for name in ("quiesce_ack", "core_reset_ack"):
        source = getattr(dut, name)
        synced = getattr(dut, name + "_sync")
        for level in (1, 0):
            await FallingEdge(dut.clk)
            source.value = level
            await FallingEdge(dut.clk)
            assert int(synced.value) == 1 - level, f"{name} passed one flop"
            await FallingEdge(dut.clk)
            assert int(synced.value) == level, f"{name} not through two flops"
    await env.cycles(1)


@cocotb.test()
async def access_errors(dut):
    env = await setup(dut)
    await env.write(H["REG_CTRL"], H["CTRL_RELOAD_MASK"])
    await env.write(H["REG_IRQ_EN"], H["IRQ_EN_DONE"])
    await env.write(H["REG_SEED"], 0x1234)
    before = await env.snapshot()

    # unmapped offsets, read and write
    unmapped = [offset for offset in range(0, 0x100, 4) if offset not in MAPPED]
    unmapped += [0x01, 0x02, 0x03, 0x09, 0x3A]
    for offset in unmapped:
        assert await env.read(offset, error=True) == 0, f"offset {offset:#04x}"
        await env.write(offset, 0xFFFFFFFF, error=True)

    # partial strobes, on RW, RO, W1C and CMD
    for strb in (0x0, 0x1, 0x7, 0xE):
        for offset in (H["REG_CTRL"], H["REG_ID"], H["REG_STATUS"], H["REG_SEED"], H["REG_CMD"]):
            await env.write(offset, 0xFFFFFFFF, error=True, strb=strb)

    # reads ignore PSTRB and PPROT
    dut.pprot.value = 0x7
    assert await env.read(H["REG_SEED"]) == 0x1234
    dut.pprot.value = 0

    # configuration while not idle, reads stay allowed
    env.seq.set_state(idle=0)
    await env.cycles(1)
    for offset in CONFIG_REGS:
        await env.write(offset, 0xFFFFFFFF, error=True)
        assert await env.read(offset) == before[offset]
    await env.write(H["REG_IRQ_EN"], 0)
    await env.write(H["REG_IRQ_EN"], H["IRQ_EN_DONE"])

    # SEED and MASK_NEXT while the set is held
    env.seq.set_state(idle=1, set_held=1)
    await env.cycles(1)
    for offset in SET_REGS:
        await env.write(offset, 0xFFFFFFFF, error=True)
    env.seq.set_state(set_held=0)

    # SIG_DATA while not idle
    if WINDOW_SIG_EN:
        env.seq.set_state(idle=0)
        await env.cycles(1)
        log_length = len(env.seq.ring_log)
        assert await env.read(H["REG_SIG_DATA"], error=True) == 0
        await env.write(H["REG_SIG_DATA"], 0xDEAD, error=True)
        assert len(env.seq.ring_log) == log_length
        env.seq.set_state(idle=1)

    # refused commands
    for value in (0x3, 0x5, 0x6, 0x7, 0xF):
        await env.write(H["REG_CMD"], value, error=True)
    assert (env.seq.starts, env.seq.aborts, env.seq.arms) == (0, 0, 0)

    await env.cycles(1)
    assert await env.snapshot() == before


@cocotb.test()
async def done_and_reloaded(dut):
    env = await setup(dut)

    async def pulse(name):
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    async def pulse_in_access_phase(name):
        # raise the event in the cycle of the W1C access phase
        while True:
            await FallingEdge(dut.clk)
            if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value):
                break
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    for name, bit, enable in (
        ("done_event", H["STATUS_DONE"], H["IRQ_EN_DONE"]),
        ("reload_event", H["STATUS_RELOADED"], H["IRQ_EN_RELOADED"]),
    ):
        await pulse(name)
        assert await env.read(H["REG_STATUS"]) == bit
        assert int(dut.irq.value) == 0

        await env.write(H["REG_IRQ_EN"], enable)
        assert int(dut.irq.value) == 1

        # clearing the other bit or writing zero leaves it set
        await env.write(H["REG_STATUS"], 0xFFFFFFFF & ~bit)
        assert await env.read(H["REG_STATUS"]) == bit

        await env.write(H["REG_STATUS"], bit)
        assert await env.read(H["REG_STATUS"]) == 0
        assert int(dut.irq.value) == 0

        # event and clear in one cycle, the event wins
        await pulse(name)
        assert int(dut.irq.value) == 1
        task = cocotb.start_soon(pulse_in_access_phase(name))
        await env.write(H["REG_STATUS"], bit)
        await task
        assert await env.read(H["REG_STATUS"]) == bit
        assert int(dut.irq.value) == 1

        # the enable alone masks the interrupt
        await env.write(H["REG_IRQ_EN"], 0)
        assert int(dut.irq.value) == 0
        await env.write(H["REG_STATUS"], bit)
        assert await env.read(H["REG_STATUS"]) == 0


@cocotb.test()
async def commands(dut):
    env = await setup(dut)
    seq = env.seq

    def counts():
        return (seq.starts, seq.aborts, seq.arms)

    # zero has no effect
    await env.write(H["REG_CMD"], 0)
    assert counts() == (0, 0, 0)

    # START only when idle, bits above 2 are ignored
    await env.write(H["REG_CMD"], H["CMD_START"] | 0xFFFFFFF8)
    assert counts() == (1, 0, 0)
    seq.set_state(idle=0, set_held=1)
    await env.write(H["REG_CMD"], H["CMD_START"], error=True)
    assert counts() == (1, 0, 0)

    # ABORT at any time
    await env.write(H["REG_CMD"], H["CMD_ABORT"])
    seq.set_state(idle=1, set_held=0)
    await env.write(H["REG_CMD"], H["CMD_ABORT"])
    assert counts() == (1, 2, 0)

    # ARM refused when idle, without RELOAD, or before entry took the set
    await env.write(H["REG_CTRL"], H["CTRL_RELOAD_MASK"])
    await env.write(H["REG_CMD"], H["CMD_ARM"], error=True)
    seq.set_state(idle=0, set_held=1)
    await env.write(H["REG_CMD"], H["CMD_ARM"], error=True)
    seq.set_state(idle=1)
    await env.write(H["REG_CTRL"], 0)
    seq.set_state(idle=0, set_held=0)
    await env.write(H["REG_CMD"], H["CMD_ARM"], error=True)
    assert counts() == (1, 2, 0)

    # ARM accepted during a run with RELOAD set
    seq.set_state(idle=1)
    await env.write(H["REG_CTRL"], H["CTRL_RELOAD_MASK"])
    seq.set_state(idle=0)
    await env.write(H["REG_CMD"], H["CMD_ARM"])
    assert counts() == (1, 2, 1)

    # ARM while armed is accepted and has no effect
    seq.set_state(armed=1, set_held=1)
    await env.write(H["REG_CMD"], H["CMD_ARM"])
    assert counts() == (1, 2, 1)

    # more than one command bit
    await env.write(H["REG_CMD"], H["CMD_START"] | H["CMD_ABORT"], error=True)
    assert counts() == (1, 2, 1)


@cocotb.test()
async def register_access(dut):
    env = await setup(dut)
    req = env.requester

    assert await req.read(H["REG_ID"]) == (H["ID_VALUE"], 0)
    _, error = await req.write(H["REG_SEED"], 0xC0FFEE01)
    assert error == 0
    assert await env.read(H["REG_SEED"]) == 0xC0FFEE01
    assert await req.read(H["REG_SEED"]) == (0xC0FFEE01, 0)

    # same refusal rules as APB, except strobes
    _, error = await req.write(0x48, 1)
    assert error == 1
    env.seq.set_state(idle=0)
    _, error = await req.write(H["REG_CHAIN_LENGTH"], 7)
    assert error == 1
    env.seq.set_state(idle=1)
    assert await env.read(H["REG_CHAIN_LENGTH"]) == MAX_CHAIN_LENGTH
    _, error = await req.write(H["REG_CMD"], H["CMD_START"])
    assert error == 0
    assert env.seq.starts == 1

    if WINDOW_SIG_EN:
        await req.write(H["REG_SIG_DATA"], 0xAB000001)
        head = env.seq.ring[0]
        assert await req.read(H["REG_SIG_DATA"]) == (head, 0)
        assert [entry[:2] for entry in env.seq.ring_log] == [
            ("push", 0xAB000001),
            ("pop", head),
        ]


@cocotb.test(skip=not WINDOW_SIG_EN)
async def signature_ring(dut):
    env = await setup(dut)

    words = [0x5A000000 + 17 * i for i in range(RING_DEPTH)]
    for word in words:
        await env.write(H["REG_SIG_DATA"], word)
    for word in words:
        assert await env.read(H["REG_SIG_DATA"]) == word
    assert env.seq.ring == words


async def meet(env, offset, racc_write, racc_data, apb_op):
    """Raise a request so that it is ready in an APB access phase."""
    dut = env.dut
    met = False

    async def watch():
        nonlocal met
        while True:
            await FallingEdge(dut.clk)
            # RACC_PENDING is state 4
            pending = int(dut.u_regs.u_racc.state.value) == 4
            if pending and int(dut.psel.value) and int(dut.penable.value):
                met = True

    watcher = cocotb.start_soon(watch())

    await FallingEdge(dut.clk)
    dut.req_write.value = int(racc_write)
    dut.req_addr.value = offset >> 2
    dut.req_wdata.value = racc_data
    dut.req.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    apb_task = cocotb.start_soon(apb_op())

    while not int(dut.ack.value):
        await FallingEdge(dut.clk)
    response = (int(dut.ack_rdata.value), int(dut.ack_error.value))
    dut.req.value = 0
    while int(dut.ack.value):
        await FallingEdge(dut.clk)
    apb_result = await apb_task
    watcher.cancel()
    assert met, "the two accesses did not meet"
    return apb_result, response


@cocotb.test()
async def apb_and_register_access_meet(dut):
    env = await setup(dut)
    seed = H["REG_SEED"]

    # both write, the register access executes second and stays
    async def apb_write():
        await env.write(seed, 0x11111111)

    _, response = await meet(env, seed, True, 0x22222222, apb_write)
    assert response[1] == 0
    assert await env.read(seed) == 0x22222222

    # APB reads the value from before the register-access write
    async def apb_read():
        return await env.read(seed)

    value, response = await meet(env, seed, True, 0x33333333, apb_read)
    assert value == 0x22222222
    assert await env.read(seed) == 0x33333333

    # register access reads what APB has just written
    async def apb_write_again():
        await env.write(seed, 0x44444444)

    _, response = await meet(env, seed, False, 0, apb_write_again)
    assert response == (0x44444444, 0)

    # two ring pushes keep the execution order
    if WINDOW_SIG_EN:
        env.seq.ring_log.clear()

        async def apb_push():
            await env.write(H["REG_SIG_DATA"], 0xAAAA0001)

        await meet(env, H["REG_SIG_DATA"], True, 0xBBBB0002, apb_push)
        pushes = [entry for entry in env.seq.ring_log if entry[0] == "push"]
        assert [entry[1] for entry in pushes] == [0xAAAA0001, 0xBBBB0002]
        assert pushes[0][2] < pushes[1][2]


@cocotb.test()
async def request_high_at_reset_exit(dut):
    env = await setup(dut)
    req = env.requester
    target = H["REG_SIG_DATA"] if WINDOW_SIG_EN else H["REG_SEED"]

    # request raised during reset
    dut.rst_n.value = 0
    await env.cycles(3)
    await req.raise_request(target, True, 0xBAD0BAD0)
    await env.cycles(4)
    assert int(dut.ack.value) == 0
    dut.rst_n.value = 1

    _, error = await with_timeout(req.complete(), 5, "us")
    assert error == 1
    assert env.seq.ring_log == []
    assert await env.read(H["REG_SEED"]) == 0

    # the next request executes normally
    _, error = await req.write(target, 0x0000600D)
    assert error == 0
    if WINDOW_SIG_EN:
        assert [entry[:2] for entry in env.seq.ring_log] == [("push", 0x0000600D)]
    else:
        assert await env.read(H["REG_SEED"]) == 0x0000600D


@cocotb.test(skip=not WINDOW_SIG_EN)
async def reset_between_execution_and_acknowledge(dut):
    env = await setup(dut)
    req = env.requester

    task = cocotb.start_soon(req.access(H["REG_SIG_DATA"], True, 0x0CE0001))

    # reset in the cycle after the push, while the acknowledge is in flight
    while not int(dut.ring_push.value):
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.ack.value) == 1
    dut.rst_n.value = 0
    await env.cycles(20)
    dut.rst_n.value = 1

    await task
    assert [entry[:2] for entry in env.seq.ring_log] == [("push", 0x0CE0001)]

    # a second access after the first has fully completed
    _, error = await req.write(H["REG_SIG_DATA"], 0x0CE0002)
    assert error == 0
    assert [entry[1] for entry in env.seq.ring_log] == [0x0CE0001, 0x0CE0002]


@cocotb.test()
async def pready_and_reset(dut):
    env = await setup(dut)
    await env.write(H["REG_IRQ_EN"], 0x3)

    # PREADY falls in the first cycle of reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0
        assert int(dut.pslverr.value) == 0

    # a transfer started in reset waits and completes against reset values
    read_task = cocotb.start_soon(env.apb.read(H["REG_IRQ_EN"]))
    await env.cycles(3)
    dut.rst_n.value = 1
    value = await with_timeout(read_task, 1, "us")
    assert value == 0

    # setup phase in the last reset cycle, access phase right after reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.cycles(3)
    await FallingEdge(dut.clk)
    write_task = cocotb.start_soon(env.apb.write(H["REG_IRQ_EN"], 0x2))
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.psel.value) and int(dut.penable.value)
    assert int(dut.pready.value) == 0
    await FallingEdge(dut.clk)
    assert int(dut.pready.value) == 1
    await with_timeout(write_task, 1, "us")
    await RisingEdge(dut.clk)
    assert await env.read(H["REG_IRQ_EN"]) == 0x2
    assert await env.read(H["REG_CHAIN_LENGTH"]) == MAX_CHAIN_LENGTH
