# =============================================================================
# test_sn_netlist.py : gate-level node runs from unknown state
# =============================================================================

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.types import Logic, LogicArray

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "sn" / "model"))

import sn_mbist_model as mb  # noqa: E402
import sn_model as sm  # noqa: E402

# The netlist is the default build.
PARAMS = sm.SnParams()
NODE_ID = 9
OTHER_ID = 33

CLK_PERIOD_PS = 3125
RESET_CYCLES = 8
CHECK_CYCLES = 200
ACK_DELAY = 3
RELEASE_CYCLES = 100
IDLE_MARGIN = 8

# Outputs whose value matters whatever the other outputs show. The others
# (sn_out_sop, sn_out_data, core_scan_in, mem_addr, mem_wdata,
# func_mem_rdata) are qualified by sn_out_valid, core_clk, mem_en or the
# functional read, and sn_out_sop follows sn_in_sop while valid is low.
CONTROL_OUTPUTS = (
    "sn_out_valid", "quiesce_req", "core_reset_req", "core_clk", "core_scan_en", "scan_mode",
    "mem_en", "mem_we", "mem_row_en", "mem_row_addr", "mem_col_en", "mem_col_idx", "repair_so",
    "mbist_active", "mbist_pass", "mbist_fail",
)
DATA_OUTPUTS = ("sn_out_sop", "sn_out_data", "core_scan_in", "mem_addr", "mem_wdata", "func_mem_rdata")

# Inputs left unknown through the reset test, all of them data
UNKNOWN_INPUTS = ("sn_in_sop", "sn_in_data", "core_scan_out", "func_mem_addr", "func_mem_wdata", "mem_rdata",
                  "repair_si")

# Memory 0 gets two fails in bit 5 and one at a third address, so its
# repair needs a spare row and a spare column. Memory 1 is good.
FAULTS = (
    [mb.stuck_at(0x155, 13, 1), mb.stuck_at(0x2A0, 5, 0), mb.stuck_at(0x031, 5, 1)],
    [],
)


# =============================================================================
# Helpers
# =============================================================================

def unknown(dut, names):
    return [name for name in names if not getattr(dut, name).value.is_resolvable]


def unknown_value(width):
    return Logic("X") if width == 1 else LogicArray("X" * width)


def check_widths(dut):
    """The netlist must be the build that PARAMS describes."""
    mems = PARAMS.num_mems
    widths = {
        "sn_in_data": PARAMS.bus_width,
        "core_scan_in": PARAMS.num_channels,
        "mem_addr": mems * PARAMS.mem_addr_width,
        "mem_wdata": mems * PARAMS.mem_data_width,
        "mem_row_addr": mems * PARAMS.spare_rows * PARAMS.mem_addr_width,
        "mem_col_idx": mems * PARAMS.spare_cols * 6,
    }
    for name, width in widths.items():
        seen = len(getattr(dut, name))
        assert seen == width, f"{name} is {seen} bits wide, the default build has {width}"


def start_clock(dut):
    dut.sn_in_clk.value = 0
    dut.sn_in_rst_n.value = 1
    Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2).start(start_high=False)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


# =============================================================================
# Bench: bus, memories and handshakes, all driven at the falling edge
# =============================================================================

class RunAgent:
    """Hook of the node model at the commit of BIST_START."""

    def __init__(self, bench):
        self.bench = bench

    def start(self, node):
        node.phase = sm.BIST
        node.bist_active = True
        node.mbist_result = 0
        node.mbist_first = 0
        node.mbist_first_bits = [0, 0]
        node.mbist_fails = [0, 0]
        node.sticky &= ~sm.STATUS_BIST_DONE
        node.bist_pass = False
        node.bist_fail = False
        self.bench.run_start = node.now
        self.bench.snapshots = [memory.copy() for memory in self.bench.memories]

        # reset cleared both repair stages and no packet has written them
        self.bench.staging = [mb.RepairStage.empty(PARAMS.spare_rows, PARAMS.spare_cols)] * PARAMS.num_mems
        self.bench.requests = [[] for _ in range(PARAMS.num_mems)]

    def abort(self, node):
        raise AssertionError("the bench sends no ABORT")


class Bench:
    """One netlist node between a packet driver and a word-by-word model check.

    Inputs change at the falling edge of clk, so the node samples them at the
    next rising edge, and outputs are sampled at the falling edge after the
    edge that set them.
    """

    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.rst_n = 0
        self.queue = []
        self.inputs = []
        self.outputs = []
        self.expected = None
        self.checking = False
        self.errors = []
        self.model = sm.SnNode(PARAMS, NODE_ID)
        self.model.mbist = RunAgent(self)
        self.rng = random.Random(1)
        self.memories = [mb.MemoryModel(PARAMS.mem_addr_width, PARAMS.mem_data_width, PARAMS.spare_rows,
                                        PARAMS.spare_cols, FAULTS[m], rng=random.Random(10 + m))
                         for m in range(PARAMS.num_mems)]
        self.read_data = [None] * PARAMS.num_mems
        self.requests = [[] for _ in range(PARAMS.num_mems)]
        self.snapshots = None
        self.staging = None
        self.run_start = None
        self.acks = {"quiesce": [0, 0], "core_reset": [0, 0]}
        self.stage_ports = None

        dut.rst_n.value = 0
        dut.node_id.value = NODE_ID
        dut.sn_in_valid.value = 0
        dut.sn_in_sop.value = 0
        dut.sn_in_data.value = 0
        dut.quiesce_ack.value = 0
        dut.core_reset_ack.value = 0
        dut.core_scan_out.value = 0
        dut.func_mem_en.value = 0
        dut.func_mem_we.value = 0
        dut.func_mem_addr.value = 0
        dut.func_mem_wdata.value = 0
        dut.mem_rdata.value = 0
        dut.repair_shift.value = 0
        dut.repair_si.value = 0
        dut.repair_update.value = 0
        dut.repair_wait.value = 0
        start_clock(dut)
        cocotb.start_soon(self._edges())
        cocotb.start_soon(self._falling())

    async def _edges(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edge += 1

    # ------------------------------------------------------------------------
    # One clk cycle
    # ------------------------------------------------------------------------
    async def _falling(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self._check_bus()
            self._memories()
            self._handshake("quiesce", dut.quiesce_req, dut.quiesce_ack)
            self._handshake("core_reset", dut.core_reset_req, dut.core_reset_ack)
            self._drive_bus()

    def _check_bus(self):
        dut = self.dut
        valid, sop, data = dut.sn_out_valid.value, dut.sn_out_sop.value, dut.sn_out_data.value
        if self.checking and self.expected is not None:
            want_valid, want_sop, want_data, dont_care = self.expected
            if not valid.is_resolvable or int(valid) != want_valid:
                self.errors.append(f"edge {self.edge}: sn_out_valid {valid}, model {want_valid}")
            elif want_valid:
                if not sop.is_resolvable or int(sop) != want_sop:
                    self.errors.append(f"edge {self.edge}: sn_out_sop {sop}, model {want_sop}")
                if not data.is_resolvable or (int(data) ^ want_data) & ~dont_care:
                    self.errors.append(f"edge {self.edge}: sn_out_data {data}, model 0x{want_data:04x}")
        if valid.is_resolvable and int(valid):
            self.outputs.append((int(sop), int(data) if data.is_resolvable else None))

    def _drive_bus(self):
        dut = self.dut
        if self.queue:
            valid, sop, data = self.queue.pop(0)
        else:
            valid, sop, data = 0, 0, 0
        dut.rst_n.value = self.rst_n
        dut.sn_in_valid.value = valid
        dut.sn_in_sop.value = sop
        dut.sn_in_data.value = data
        if valid:
            self.inputs.append((sop, data))
        self.expected = self.model.step(self.edge + 1, self.rst_n, valid, sop, data)

    def _handshake(self, name, req, ack):
        """Four-phase acknowledge ACK_DELAY cycles after the request changes."""
        state = self.acks[name]
        if not req.value.is_resolvable or int(req.value) == state[0]:
            state[1] = 0
            return
        state[1] += 1
        if state[1] > ACK_DELAY:
            state[0] = int(req.value)
            state[1] = 0
            ack.value = state[0]

    # ------------------------------------------------------------------------
    # Memories with spares, read latency one
    # ------------------------------------------------------------------------
    def update_stages(self):
        dut = self.dut
        ports = (dut.mem_row_en.value, dut.mem_row_addr.value, dut.mem_col_en.value, dut.mem_col_idx.value)
        if not all(p.is_resolvable for p in ports):
            return None
        ports = tuple(int(p) for p in ports)
        if ports != self.stage_ports:
            self.stage_ports = ports
            row_en, row_addr, col_en, col_idx = ports
            rows, cols = PARAMS.spare_rows, PARAMS.spare_cols
            for m, memory in enumerate(self.memories):
                memory.stage = mb.RepairStage(
                    tuple((field(row_en, m * rows + r, 1), field(row_addr, m * rows + r, PARAMS.mem_addr_width))
                          for r in range(rows)),
                    tuple((field(col_en, m * cols + c, 1), field(col_idx, m * cols + c, 6)) for c in range(cols)))
        return ports

    def _memories(self):
        dut = self.dut
        width = PARAMS.mem_data_width
        mask = (1 << width) - 1

        # Read data of the requests sampled at the last edge, noise otherwise
        rdata = 0
        for m in range(PARAMS.num_mems):
            word = self.read_data[m] if self.read_data[m] is not None else self.rng.getrandbits(width)
            rdata |= word << (m * width)
        dut.mem_rdata.value = rdata
        self.read_data = [None] * PARAMS.num_mems

        # Requests for the next edge
        if not self.checking:
            return
        en, we = dut.mem_en.value, dut.mem_we.value
        if not en.is_resolvable:
            self.errors.append(f"edge {self.edge}: mem_en {en}")
            return
        en = int(en)
        if not en:
            return
        if self.update_stages() is None:
            self.errors.append(f"edge {self.edge}: repair ports unknown during a request")
            return
        addr, wdata = dut.mem_addr.value, dut.mem_wdata.value
        for m, memory in enumerate(self.memories):
            if not en >> m & 1:
                continue
            if not we.is_resolvable or not addr.is_resolvable:
                self.errors.append(f"edge {self.edge}: memory {m} request with mem_we {we}, mem_addr {addr}")
                continue
            write = bool(int(we) >> m & 1)
            address = field(int(addr), m, PARAMS.mem_addr_width)
            if write:
                if not wdata.is_resolvable:
                    self.errors.append(f"edge {self.edge}: memory {m} write with unknown data")
                    continue
                data = field(int(wdata), m, width)
                memory.write(address, data)
            else:
                data = memory.read(address) & mask
                self.read_data[m] = data
            self.requests[m].append((write, address, data if write else None))

    # ------------------------------------------------------------------------
    # Test steps
    # ------------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, what, condition, limit):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if condition():
                return
        raise AssertionError(f"{what} not seen within {limit} cycles")

    def level(self, name):
        value = getattr(self.dut, name).value
        return int(value) if value.is_resolvable else None

    async def power_up(self):
        """Reset from unknown state, then the release handshake."""
        await self.cycles(RESET_CYCLES)
        self.checking = True
        await self.cycles(RESET_CYCLES)
        self.rst_n = 1
        await self.wait_for("core_reset_req low after the release", lambda: self.level("core_reset_req") == 0,
                            RELEASE_CYCLES)
        await self.wait_for("core_reset_ack low", lambda: self.level("core_reset_ack") == 0, RELEASE_CYCLES)
        await self.cycles(IDLE_MARGIN)
        self.model.settle()

    async def packet(self, words):
        """Sends one packet and returns the words that left the node for it."""
        first = len(self.inputs) + len(self.queue)
        self.queue += sm.packet_items(words)
        await self.wait_for("the packet at sn_out", lambda: len(self.outputs) >= first + len(words), 4 * len(words) + 8)
        await self.cycles(2)
        assert not self.errors, f"{len(self.errors)} bus mismatches, first: {self.errors[0]}"
        return self.outputs[first:first + len(words)]

    async def write(self, node, reg, value):
        out = await self.packet(sm.write_packet(PARAMS, node, reg, value))
        return sm.decode_status(out[-1][1])

    async def read(self, node, reg):
        out = await self.packet(sm.read_packet(PARAMS, node, reg))
        data = sm.join_words([word for _, word in out[PARAMS.header_words:-1]], PARAMS.bus_width)
        return (data, *sm.decode_status(out[-1][1]))


# =============================================================================
# Reset from unknown state
# =============================================================================

@cocotb.test()
async def test_reset_from_x(dut):
    check_widths(dut)

    # nothing driven yet
    await Timer(1, unit="ns")
    start = unknown(dut, CONTROL_OUTPUTS)
    assert start, "every control output is known before reset, so the netlist did not start from X"
    dut._log.info("unknown at time zero: %s", " ".join(start))

    # Idle levels on control inputs, data inputs unknown
    dut.rst_n.value = 0
    dut.node_id.value = NODE_ID
    dut.sn_in_valid.value = 0
    dut.quiesce_ack.value = 0
    dut.core_reset_ack.value = 0
    dut.func_mem_en.value = 0
    dut.func_mem_we.value = 0
    dut.repair_shift.value = 0
    dut.repair_update.value = 0
    dut.repair_wait.value = 0
    for name in UNKNOWN_INPUTS:
        handle = getattr(dut, name)
        handle.value = unknown_value(len(handle))
    start_clock(dut)
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)

    # Handshakes answered at the falling edge
    acks = {"quiesce_req": 0, "core_reset_req": 0}

    async def answer(req, ack):
        count = 0
        while True:
            await FallingEdge(dut.clk)
            value = getattr(dut, req).value
            if not value.is_resolvable or int(value) == acks[req]:
                count = 0
                continue
            count += 1
            if count > ACK_DELAY:
                acks[req] = int(value)
                getattr(dut, ack).value = acks[req]
                count = 0

    cocotb.start_soon(answer("quiesce_req", "quiesce_ack"))
    cocotb.start_soon(answer("core_reset_req", "core_reset_ack"))

    # Release, then both clk phases of every cycle
    dut.rst_n.value = 1
    failures = []
    history = {name: set() for name in ("core_reset_req", "core_clk", "sn_out_valid", "quiesce_req")}
    for cycle in range(CHECK_CYCLES):
        for edge in (RisingEdge(dut.clk), FallingEdge(dut.clk)):
            await edge
            await ReadOnly()
            missing = unknown(dut, CONTROL_OUTPUTS)
            valid = dut.sn_out_valid.value
            if valid.is_resolvable and int(valid):
                missing += unknown(dut, ("sn_out_sop",))
            if missing:
                failures.append((cycle, missing))
            for name, seen in history.items():
                value = getattr(dut, name).value
                if value.is_resolvable and cycle >= CHECK_CYCLES // 2:
                    seen.add(int(value))
    assert not failures, (
        f"{len(failures)} samples with unknown control outputs, first at cycle {failures[0][0]}: "
        f"{' '.join(failures[0][1])}"
    )

    # The release has ended: the core runs free and nothing is requested
    assert history["core_reset_req"] == {0}, "core_reset_req is still high after the release"
    assert history["quiesce_req"] == {0}, "quiesce_req rose without a request"
    assert history["sn_out_valid"] == {0}, "a word left the node with no input word"
    assert history["core_clk"] == {0, 1}, "core_clk does not run after the release"
    for name in ("mbist_active", "mbist_pass", "mbist_fail", "mem_en", "mem_row_en", "mem_col_en"):
        assert int(getattr(dut, name).value) == 0, f"{name} is not at its reset value"
    still_unknown = unknown(dut, DATA_OUTPUTS)
    dut._log.info("control outputs known for %d cycles after rst_n, data outputs still unknown: %s",
                  CHECK_CYCLES, " ".join(still_unknown) or "none")


# =============================================================================
# Control packets and a March run with repair
# =============================================================================

@cocotb.test()
async def test_packets_and_march(dut):
    check_widths(dut)
    bench = Bench(dut)
    await bench.power_up()

    # Reads of constants and reset values
    data, taken, refused = await bench.read(NODE_ID, sm.REG_ID)
    assert (data, taken, refused) == (sm.ID_VALUE, True, False), f"ID read 0x{data:08x} {taken} {refused}"
    data, taken, refused = await bench.read(NODE_ID, sm.REG_CONFIG)
    assert (data, taken, refused) == (PARAMS.config_value(), True, False), f"CONFIG read 0x{data:08x}"
    data, taken, refused = await bench.read(NODE_ID, sm.REG_SCAN_CTRL)
    assert (data, taken) == (sm.SCAN_CTRL_RESET, True), f"SCAN_CTRL reset value 0x{data:08x}"

    # A write and its read-back
    config = sm.scan_ctrl_word(mode=sm.MODE_COMPARE, settle=3, packet_words=5, offset=7)
    assert await bench.write(NODE_ID, sm.REG_SCAN_CTRL, config) == (True, False)
    data, taken, refused = await bench.read(NODE_ID, sm.REG_SCAN_CTRL)
    assert (data, taken, refused) == (config, True, False), f"SCAN_CTRL read back 0x{data:08x}"

    # Refusals and a packet for another node
    assert await bench.write(NODE_ID, sm.REG_ID, 0x12345678) == (True, True), "a write of ID is not refused"
    data, taken, refused = await bench.read(NODE_ID, 0x7F)
    assert (data, taken, refused) == (0, True, True), "an unmapped read is not refused with zero data"
    words = sm.read_packet(PARAMS, OTHER_ID, sm.REG_ID, filler=0xA5C3_0F96)
    out = await bench.packet(words)
    assert [word for _, word in out] == words, "a READ for another node did not pass unchanged"

    # March C- with repair on both memories, set up by broadcast
    ctrl = mb.mbist_ctrl_word(0x3, mb.CHECKERBOARD, repair_en=True)
    assert await bench.write(sm.BROADCAST, sm.REG_MBIST_CTRL, ctrl) == (True, False)
    data, _, _ = await bench.read(NODE_ID, sm.REG_MBIST_CTRL)
    assert data == ctrl, f"MBIST_CTRL read 0x{data:08x}"
    assert await bench.write(NODE_ID, sm.REG_COMMAND, sm.CMD_BIST_START) == (True, False)
    assert bench.run_start is not None, "the model did not take BIST_START"

    # The run ends when mbist_active falls after the exit
    elements = mb.decode_program(mb.MARCH_C_MINUS)
    budget = 3 * mb.pass_cycle_limit(elements, PARAMS.mem_addr_width) + 1000
    await bench.wait_for("mbist_active high", lambda: bench.level("mbist_active") == 1, 50)
    await bench.wait_for("the end of the run", lambda: bench.level("mbist_active") == 0, budget)
    await bench.cycles(IDLE_MARGIN)

    # Expected results from the model on the memories as they were at the start
    result = mb.simulate_run(bench.snapshots, 0x3, mb.CHECKERBOARD, True, elements, staging=bench.staging)
    dut._log.info("model: codes %s, fail counts %s, repairs %s", result.codes, result.fail_counts, result.repairs)
    assert result.codes == [mb.REPAIRED, mb.GOOD], f"the fault map gives codes {result.codes}"
    bench.update_stages()
    for m in range(PARAMS.num_mems):
        want = [(op.write, op.addr, op.data if op.write else None) for op in result.requests(m)]
        seen = bench.requests[m]
        assert len(seen) == len(want), f"memory {m}: {len(seen)} requests, model {len(want)}"
        mismatch = next((k for k, (a, b) in enumerate(zip(seen, want)) if a != b), None)
        assert mismatch is None, f"memory {m} request {mismatch}: {seen[mismatch]}, model {want[mismatch]}"
        assert bench.memories[m].stage == result.stages[m], (
            f"memory {m}: repair ports {bench.memories[m].stage}, model {result.stages[m]}")
    pins = (bench.level("mbist_active"), bench.level("mbist_pass"), bench.level("mbist_fail"))
    assert pins == (0, int(result.passed), int(result.failed)), f"mbist_active, pass, fail {pins}"

    # Result registers through the node model
    node = bench.model
    node.phase = sm.IDLE
    node.bist_active = False
    node.mbist_result = mb.mbist_result_word(result.codes)
    node.mbist_first, *bits = mb.first_fail_words(result.first)
    node.mbist_first_bits = list(bits)
    node.mbist_fails = list(mb.fails_words(result.fail_counts))
    node.bist_pass = result.passed
    node.bist_fail = result.failed
    node.sticky |= sm.STATUS_BIST_DONE
    for m in range(PARAMS.num_mems):
        node.active_rows[m] = mb.repair_rows_word(result.stages[m])
        node.active_cols[m] = mb.repair_cols_word(result.stages[m])
        node.repair_rows[m] = mb.repair_rows_word(result.staging[m])
        node.repair_cols[m] = mb.repair_cols_word(result.staging[m])
    registers = [sm.REG_STATUS, sm.REG_MBIST_RESULT, sm.REG_MBIST_FIRST, sm.REG_MBIST_FIRST_BITS0,
                 sm.REG_MBIST_FIRST_BITS1, sm.REG_MBIST_FAILS0, sm.REG_MBIST_FAILS1]
    registers += [sm.REG_REPAIR_ROWS0 + k for k in range(2 * PARAMS.num_mems)]
    for reg in registers:
        want, _, dont_care = node.read_reg(reg)
        data, taken, refused = await bench.read(NODE_ID, reg)
        assert taken and not refused, f"register 0x{reg:02x} read not taken"
        assert (data ^ want) & ~dont_care == 0, f"register 0x{reg:02x}: 0x{data:08x}, model 0x{want:08x}"
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    dut._log.info("%d words checked against the model, %d and %d memory requests", len(bench.outputs),
                  len(bench.requests[0]), len(bench.requests[1]))
