# =============================================================================
# sn_env.py : drivers, responders and scoreboard of the node network
# =============================================================================

import json
import os
import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "sn" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import sn_mbist_model as mb  # noqa: E402
import sn_model as sm  # noqa: E402
from mlb_core_model import CoreConfig  # noqa: E402
from sn_model import (  # noqa: E402
    BROADCAST, REG_STATUS, STATUS_BUSY, STATUS_REFUSED, STATUS_TAKEN, TYPE_SCAN,
    ChainCore, MacCore, SnParams, encode_header, header_words, payload_words,
    read_packet, write_packet,
)


# =============================================================================
# Build parameters
# =============================================================================

DEFAULT_PARAMS = {
    "BUS_WIDTH":        16,
    "NUM_CHANNELS":     8,
    "NUM_MEMS":         2,
    "MEM_ADDR_WIDTH":   5,
    "MEM_DATA_WIDTH":   32,
    "MEM_READ_LATENCY": 1,
    "SPARE_ROWS":       2,
    "SPARE_COLS":       2,
    "ASYNC_NODE":       0,
    "CHAIN_LENGTH":     4,
    "CORE_WIDTH":       4,
}

# Same straps as the harness.
NODE_IDS = (5, 17, 42)
NODES = len(NODE_IDS)

CLK_PERIOD_PS = 3125
IN_CLK_PERIOD_PS = 4375
SETTLE_CYCLES = 4


def build_params():
    params = dict(DEFAULT_PARAMS)
    params.update(json.loads(os.environ.get("SN_PARAMS", "{}")))
    return params


def node_params(params, index):
    return SnParams(
        bus_width=params["BUS_WIDTH"],
        num_channels=params["NUM_CHANNELS"],
        num_mems=params["NUM_MEMS"],
        mem_addr_width=params["MEM_ADDR_WIDTH"],
        mem_data_width=params["MEM_DATA_WIDTH"],
        mem_read_latency=params["MEM_READ_LATENCY"],
        spare_rows=params["SPARE_ROWS"],
        spare_cols=params["SPARE_COLS"],
        in_async=int(index == 1 and bool(params["ASYNC_NODE"])),
    )


class WatchdogExpired(Exception):
    pass


class ScoreboardError(AssertionError):
    pass


# =============================================================================
# Packed harness vectors
# =============================================================================

def field_of(signal, index, width):
    return (int(signal.value) >> (index * width)) & ((1 << width) - 1)


class PackedDriver:
    """Drives one packed harness input from a shadow value.

    Several coroutines write fields of the same vector in one time step, and
    a write is applied only later in that step, so each write carries the
    whole shadow to avoid losing another field's update.
    """

    def __init__(self, signal, value=0):
        self.signal = signal
        self.value = value
        signal.value = value

    def set(self, index, width, value):
        mask = ((1 << width) - 1) << (index * width)
        self.value = (self.value & ~mask) | ((value << (index * width)) & mask)
        self.signal.value = self.value

    def get(self, index, width):
        return (self.value >> (index * width)) & ((1 << width) - 1)


# =============================================================================
# Handshake responders
# =============================================================================

class Responder:
    """Answers a four-phase request after a delay in cycles of its clock.

    The harness also holds the core in reset with core_reset_ack, so one
    responder serves both. With a lag, each change of the acknowledge
    reaches the port that many cycles after the responder makes it, as from
    a core that raised it just before it saw the request fall.
    """

    def __init__(self, clock, req, ack, index, rise_delay=3, fall_delay=3):
        self.clock = clock
        self.req = req
        self.ack = ack  # a PackedDriver
        self.index = index
        self.rise_delay = rise_delay
        self.fall_delay = fall_delay
        self.lag = 0
        self.line = deque()
        self.auto = True
        self.value = 0
        self.count = 0
        self.set_ack(0)
        self._task = cocotb.start_soon(self._run())

    def set_ack(self, value):
        """Sets the acknowledge at the port at once, past any lag."""
        self.value = value
        self.line = deque([value] * (self.lag + 1))
        self.ack.set(self.index, 1, value)

    def _decide(self):
        if not self.auto:
            self.count = 0
            return
        target = field_of(self.req, self.index, 1)
        if target == self.value:
            self.count = 0
            return
        self.count += 1
        if self.count > (self.rise_delay if target else self.fall_delay):
            self.value = target
            self.count = 0

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            self._decide()
            self.line.append(self.value)
            while len(self.line) > self.lag + 1:
                self.line.popleft()
            if self.line[0] != self.ack.get(self.index, 1):
                self.ack.set(self.index, 1, self.line[0])


@dataclass
class NodePorts:
    """Per-edge samples of one node's core-side ports."""
    edges: list = field(default_factory=list)
    core_clk: list = field(default_factory=list)
    scan_en: list = field(default_factory=list)
    scan_mode: list = field(default_factory=list)
    scan_in: list = field(default_factory=list)
    quiesce_req: list = field(default_factory=list)
    quiesce_ack: list = field(default_factory=list)
    reset_req: list = field(default_factory=list)
    reset_ack: list = field(default_factory=list)
    mem_en: list = field(default_factory=list)
    mem_we: list = field(default_factory=list)
    func_mem_en: list = field(default_factory=list)
    rst_n: list = field(default_factory=list)

    def clear(self):
        for values in self.__dict__.values():
            values.clear()

    def at(self, edge):
        """Index of an edge in the samples."""
        return edge - self.edges[0]


# =============================================================================
# Bridge model, sequence level
# =============================================================================

class BridgeQueue:
    """Words between node 0 and the asynchronous node 1, in order.

    The crossing time is not modelled, so node 1 takes a word from here when
    the harness shows it leaving node 1. Node 1 changes data and status
    words on their way, so only headers, which pass unchanged, are matched.
    A reset of either side, or an overflow where the test allows one, can
    drop words: the queue then skips to the start of packet that node 1
    shows. Words queued before a reset may still leave while the reset
    crosses to the read side. A word that leaves twice, or out of order,
    finds no match.
    """

    def __init__(self):
        self.words = deque()
        self.pushed = 0
        self.reset_at = None
        self.allow_overflow = False
        self.overflows = 0
        self.dropped = []
        self.trace = deque(maxlen=60)

    @property
    def resync(self):
        return self.reset_at is not None

    def push(self, edge, sop, data):
        self.words.append((self.pushed, sop, data))
        self.pushed += 1
        self.trace.append(("push", edge, sop, hex(data)))

    def reset(self, edge=None):
        if self.reset_at != self.pushed:
            self.trace.append(("reset", edge, len(self.words)))
        self.reset_at = self.pushed

    def take(self, sop, data):
        """The queued (sop, data) for a word leaving node 1, and whether an overflow skipped words."""
        self.trace.append(("take", sop, hex(data)))
        if not self.words:
            return None
        if not sop:
            if self.words[0][1]:
                return None
            _, head_sop, head_data = self.words.popleft()
            return (head_sop, head_data), False
        skipped = []
        while self.words and not (self.words[0][1] and self.words[0][2] == data):
            skipped.append(self.words.popleft())
        if not self.words:
            self.words.extend(skipped)
            return None
        overflow = False
        if skipped:
            if not self.resync and not self.allow_overflow:
                self.words.extendleft(reversed(skipped))
                return None
            overflow = not self.resync
            self.dropped.extend(skipped)
            self.trace.append(("skip", len(skipped)))
        sequence, head_sop, head_data = self.words.popleft()
        if self.resync and sequence >= self.reset_at:
            self.reset_at = None
        if overflow:
            self.overflows += 1
        return (head_sop, head_data), overflow


# =============================================================================
# Network
# =============================================================================

class SnNetwork:
    """Three nodes, their cores and memories, driven and checked as one."""

    def __init__(self, dut, watchdog_cycles=400000, seed=None):
        self.dut = dut
        self.params = build_params()
        self.width = self.params["BUS_WIDTH"]
        self.num_channels = self.params["NUM_CHANNELS"]
        self.num_mems = self.params["NUM_MEMS"]
        self.async_node = bool(self.params["ASYNC_NODE"])
        self.node_ids = NODE_IDS
        self.node_params = [node_params(self.params, k) for k in range(NODES)]
        self.rng = random.Random(seed if seed is not None else random.getrandbits(32))
        self.watchdog_cycles = watchdog_cycles
        self.core_config = CoreConfig(
            num_chains=max(self.num_channels, 1),
            chain_length=self.params["CHAIN_LENGTH"],
            width=self.params["CORE_WIDTH"],
            num_func_in=2 * self.params["CORE_WIDTH"],
            num_func_out=2 * self.params["CORE_WIDTH"],
            fault=None,
            x_values=(0, 0),
        )
        if self.num_channels:
            self.cores = [MacCore(self.core_config)] + [
                ChainCore(self.num_channels, self.params["CHAIN_LENGTH"]) for _ in range(NODES - 1)]
        else:
            self.cores = [None] * NODES
        self.model = sm.SnChain(self.node_params, self.node_ids, self.cores)
        self.nodes = self.model.nodes
        columns = mb.cols_mask(self.params["MEM_DATA_WIDTH"], self.params["SPARE_COLS"])
        for index, node in enumerate(self.nodes):
            node.repair_shift_at = self._repair_shift_probe(index)
            # the cores follow their own clock and reset pulses here
            node.reset_core_on_exit = False
            # REPAIR_COLS keeps CW = clog2(DW) index bits, where the register model keeps six
            node.cols_mask = lambda mask=columns: mask
        self.bridge = BridgeQueue()
        self.ports = [NodePorts() for _ in range(NODES)]
        self.tail = []
        self.sop_edges = []
        self.func_in_sampled = 0
        self.func_in_pending = None
        self.words_out = [[] for _ in range(NODES)]
        self.errors = []
        self.edge = [0] * NODES
        self.queue = deque()
        self.driven = 0
        self.compare_from = [4] * NODES
        self.idle_random = True
        self.rst_levels = [0] * NODES
        self.sn_in_rst_level = 0
        self.repair_shift_levels = [0] * NODES
        self.started = False
        self.quiesce = []
        self.core_reset = []
        self._last1 = (0, 0, 0, 0)

    # ------------------------------------------------------------------------
    # Clocks and handles
    # ------------------------------------------------------------------------
    @property
    def tx_clock(self):
        """Clock of node 0 and of the tester."""
        return self.dut.in_clk if self.async_node else self.dut.clk

    def node_clock(self, index):
        return self.dut.in_clk if (self.async_node and index == 0) else self.dut.clk

    def _repair_shift_probe(self, index):
        def probe(edge):
            return bool(self.repair_shift_levels[index])
        return probe

    def node(self, node_id):
        """Model of the node with this node_id."""
        return self.nodes[self.node_ids.index(node_id)]

    def index(self, node_id):
        return self.node_ids.index(node_id)

    # ------------------------------------------------------------------------
    # Bring-up
    # ------------------------------------------------------------------------
    async def start(self, quiesce_delay=(3, 3), reset_delay=(3, 3), repair_wait=0, in_clk_period_ps=None,
                    release=True):
        """Clocks, idle inputs, reset, and the release handshake of every node."""
        dut = self.dut
        mems = max(self.num_mems, 1)
        self.drive = {
            "rst_n": PackedDriver(dut.rst_n),
            "quiesce_ack": PackedDriver(dut.quiesce_ack),
            "core_reset_ack": PackedDriver(dut.core_reset_ack),
            "repair_shift": PackedDriver(dut.repair_shift),
            "repair_si": PackedDriver(dut.repair_si),
            "repair_update": PackedDriver(dut.repair_update),
            "repair_wait": PackedDriver(dut.repair_wait, repair_wait),
            "func_mem_en": PackedDriver(dut.func_mem_en),
            "func_mem_we": PackedDriver(dut.func_mem_we),
            "func_mem_addr": PackedDriver(
                dut.func_mem_addr, self.rng.getrandbits(NODES * mems * self.params["MEM_ADDR_WIDTH"])),
            "func_mem_wdata": PackedDriver(
                dut.func_mem_wdata, self.rng.getrandbits(NODES * mems * self.params["MEM_DATA_WIDTH"])),
        }
        dut.sn_in_rst_n.value = 0
        dut.sn_in_valid.value = 0
        dut.sn_in_sop.value = self.rng.getrandbits(1)
        dut.sn_in_data.value = self.rng.getrandbits(self.width)
        dut.core_func_in.value = 0
        dut.x_source.value = 0
        dut.fault_enable.value = 0
        dut.fault_chain.value = 0
        dut.fault_cell.value = 0
        dut.fault_value.value = 0
        dut.in_clk.value = 0

        Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2).start(start_high=False)
        if self.async_node:
            self.in_clk_period_ps = in_clk_period_ps or IN_CLK_PERIOD_PS
            self.in_clock = Clock(dut.in_clk, self.in_clk_period_ps, unit="ps",
                                  period_high=self.in_clk_period_ps // 2)
            self.in_clock.start(start_high=False)
        self.watchdog = Watchdog(self.watchdog_cycles)
        for index in range(NODES):
            clock = self.node_clock(index)
            self.quiesce.append(Responder(clock, dut.quiesce_req, self.drive["quiesce_ack"], index, *quiesce_delay))
            self.core_reset.append(
                Responder(clock, dut.core_reset_req, self.drive["core_reset_ack"], index, *reset_delay))
        if self.async_node:
            cocotb.start_soon(self._monitor_in_clk())
        cocotb.start_soon(self._monitor_clk())
        self.started = True

        await self.cycles(8)
        self.rst_levels = [1] * NODES
        for index in range(NODES):
            self.drive["rst_n"].set(index, 1, 1)
        self.sn_in_rst_level = 1
        dut.sn_in_rst_n.value = 1
        if release:
            await self.settle_all()
            for node_id in self.node_ids:
                value, taken, refused = await self.read(node_id, REG_STATUS)
                assert taken and not refused, f"node {node_id}: STATUS read not taken after release"
                assert not value & STATUS_BUSY, f"node {node_id}: BUSY after the release"

    def set_in_clk_period(self, period_ps):
        """Restarts in_clk, the clock of node 0 and of node 1's input, with a new period."""
        assert self.async_node, "in_clk drives nothing without the asynchronous node"
        self.in_clock.stop()
        self.in_clk_period_ps = period_ps
        self.in_clock = Clock(self.dut.in_clk, period_ps, unit="ps", period_high=period_ps // 2)
        self.in_clock.start(start_high=False)

    # ------------------------------------------------------------------------
    # Responder delays
    # ------------------------------------------------------------------------
    @property
    def quiesce_delay(self):
        return [(r.rise_delay, r.fall_delay) for r in self.quiesce]

    @quiesce_delay.setter
    def quiesce_delay(self, delays):
        for responder in self.quiesce:
            responder.rise_delay, responder.fall_delay = delays

    @property
    def reset_delay(self):
        return [(r.rise_delay, r.fall_delay) for r in self.core_reset]

    @reset_delay.setter
    def reset_delay(self, delays):
        for responder in self.core_reset:
            responder.rise_delay, responder.fall_delay = delays

    def set_delays(self, node_id, quiesce=None, reset=None):
        index = self.index(node_id)
        if quiesce is not None:
            self.quiesce[index].rise_delay, self.quiesce[index].fall_delay = quiesce
        if reset is not None:
            self.core_reset[index].rise_delay, self.core_reset[index].fall_delay = reset

    # ------------------------------------------------------------------------
    # Cycles
    # ------------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def tx_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.tx_clock)

    # ------------------------------------------------------------------------
    # Scoreboard
    # ------------------------------------------------------------------------
    def _fail(self, text, index=None):
        if index is not None:
            node = self.nodes[index]
            text += (f"; model phase {node.phase} since edge {node.phase_edge}, SCAN_READY from edge "
                     f"{node.ready_edge}, last events {node.events[-3:]}")
        self.errors.append(text)
        raise ScoreboardError(text)

    def _observed(self, index):
        dut = self.dut
        return (field_of(dut.bus_valid, index, 1), field_of(dut.bus_sop, index, 1),
                field_of(dut.bus_data, index, self.width))

    def _compare(self, index, edge, expected, observed):
        if observed[0]:
            self.words_out[index].append((edge, observed[1], observed[2]))
        if edge < self.compare_from[index]:
            return
        valid, sop, data, dont_care = expected
        seen_valid, seen_sop, seen_data = observed
        node_id = self.node_ids[index]
        if valid != seen_valid:
            self._fail(f"node {node_id} edge {edge}: sn_out_valid {seen_valid}, model {valid}"
                       f" (model word sop {sop} data 0x{data:x})", index)
        if valid and (sop != seen_sop or (data ^ seen_data) & ~dont_care):
            self._fail(f"node {node_id} edge {edge}: word sop {seen_sop} data 0x{seen_data:x},"
                       f" model sop {sop} data 0x{data:x} (don't care 0x{dont_care:x})", index)

    def _track_core(self, index):
        """Free-running and reset pulses of node 0's core, applied to the model's core.

        Scan pulses come from the node model itself, so only pulses with
        scan_mode low before the edge are taken here. The datasheet times
        SCAN_READY one edge after scan_mode rises, so the model learns the
        end of an entry here too.
        """
        ports = self.ports[index]
        node = self.nodes[index]
        if len(ports.edges) < 2:
            return
        if node.phase == sm.ENTRY and ports.scan_mode[-1] and not ports.scan_mode[-2]:
            node.entry_done(ports.edges[-1] + sm.READY_AFTER_SCAN_MODE)
        if node.phase == sm.LEAVE and ports.scan_mode[-1] and not ports.scan_mode[-2]:
            # a stop that commits at edge G comes after the acknowledge was seen
            if ports.edges[-1] != node.phase_edge:
                self._fail(f"node {self.node_ids[index]} edge {ports.edges[-1]}: scan_mode rose after a stop"
                           f" in the entry", index)
            node.phase = sm.EXIT
        if node.phase in sm.TRANSIENT and not node.busy_may_fall:
            # BUSY can fall only once both requests are down again
            begin = max(0, ports.at(node.phase_edge) - 1)
            raised = any(ports.reset_req[begin:]) or any(ports.quiesce_req[begin:])
            node.busy_may_fall = raised and not ports.reset_req[-1] and not ports.quiesce_req[-1]
        core = self.cores[index]
        if core is None or not ports.core_clk[-1] or ports.scan_mode[-2]:
            return
        if ports.reset_ack[-2]:
            core.reset()
        else:
            core.clock(self.func_in_sampled if index == 0 else 0)

    def _sample_ports(self, index, edge):
        dut = self.dut
        ports = self.ports[index]
        channels = max(self.num_channels, 1)
        mems = max(self.num_mems, 1)
        ports.edges.append(edge)
        ports.core_clk.append(field_of(dut.core_clk, index, 1))
        ports.scan_en.append(field_of(dut.core_scan_en, index, 1))
        ports.scan_mode.append(field_of(dut.scan_mode, index, 1))
        ports.scan_in.append(field_of(dut.core_scan_in, index, channels))
        ports.quiesce_req.append(field_of(dut.quiesce_req, index, 1))
        ports.quiesce_ack.append(field_of(dut.quiesce_ack, index, 1))
        ports.reset_req.append(field_of(dut.core_reset_req, index, 1))
        ports.reset_ack.append(field_of(dut.core_reset_ack, index, 1))
        ports.mem_en.append(field_of(dut.mem_en, index, mems))
        ports.mem_we.append(field_of(dut.mem_we, index, mems))
        ports.func_mem_en.append(field_of(dut.func_mem_en, index, mems))
        ports.rst_n.append(field_of(dut.rst_n, index, 1))
        self._track_core(index)
        if index == 0:
            self.func_in_sampled = int(dut.core_func_in.value)

    def _next_item(self):
        """The tester's word for the coming edge of the tester clock."""
        dut = self.dut
        if self.func_in_pending is not None:
            dut.core_func_in.value = self.func_in_pending
            self.func_in_pending = None
        if self.queue:
            valid, sop, data = self.queue.popleft()
            self.driven += 1
        else:
            valid, sop, data = 0, 0, 0
        if not valid and self.idle_random:
            sop = self.rng.getrandbits(1)
            data = self.rng.getrandbits(self.width)
        dut.sn_in_valid.value = valid
        dut.sn_in_sop.value = sop
        dut.sn_in_data.value = data
        return (valid, sop, data)

    async def _monitor_clk(self):
        """Steps the model of every clk-domain node and checks its output.

        Inputs that tests drive at any time (rst_n, repair_shift) are read
        right after the edge, before this step's writes apply, so the model
        sees what the flops sampled.
        """
        dut = self.dut
        pending = (0, 0, 0)
        first = 1 if self.async_node else 0
        while True:
            await RisingEdge(dut.clk)
            rst_levels = [field_of(dut.rst_n, k, 1) for k in range(NODES)]
            self.repair_shift_levels = [field_of(dut.repair_shift, k, 1) for k in range(NODES)]
            if not self.async_node:
                driven = self._next_item()
            await ReadOnly()
            for index in range(first, NODES):
                self.edge[index] += 1
            edge = self.edge[first]
            if self.async_node:
                self._step_async(edge, rst_levels)
            else:
                if pending[0] and pending[1]:
                    self.sop_edges.append(edge)
                outputs = self.model.step(edge, rst_levels, *pending)
                for index in range(NODES):
                    self._compare(index, edge, outputs[index], self._observed(index))
                pending = driven
            for index in range(first, NODES):
                self._sample_ports(index, edge)
            valid, sop, data = self._observed(NODES - 1)
            if valid:
                self.tail.append((edge, sop, data))

    async def _monitor_in_clk(self):
        """Node 0 and the write side of the bridge, on in_clk."""
        dut = self.dut
        pending = (0, 0, 0)
        node = self.nodes[0]
        in_rst_before = 1
        while True:
            await RisingEdge(dut.in_clk)
            rst_level = field_of(dut.rst_n, 0, 1)
            in_rst_level = int(dut.sn_in_rst_n.value)
            driven = self._next_item()
            await ReadOnly()
            self.edge[0] += 1
            edge = self.edge[0]
            if pending[0] and pending[1]:
                self.sop_edges.append(edge)
            output = node.step(edge, rst_level, *pending)
            self._compare(0, edge, output, self._observed(0))
            self._sample_ports(0, edge)
            if output[0]:
                self.bridge.push(edge, output[1], output[2])
            # sn_in_rst_n takes effect two edges after the first low sample, so
            # the word node 1 samples at the next edge is still written
            if in_rst_before and not in_rst_level:
                self.bridge.reset(edge)
            in_rst_before = in_rst_level
            pending = driven

    def _step_async(self, edge, rst_levels):
        """Nodes 1 and 2, with node 1 fed from the bridge queue."""
        node1, node2 = self.nodes[1], self.nodes[2]
        observed1 = self._observed(1)
        word = (0, 0, 0)
        if not (rst_levels[1] and node1.sync[0] and node1.sync[1]):
            # the read side may empty as soon as it samples rst_n low
            self.bridge.reset(("clk", edge))
        # the node passes words until its reset takes effect two edges later
        if observed1[0] and edge >= self.compare_from[1]:
            taken = self.bridge.take(observed1[1], observed1[2])
            if taken is None:
                dropped = [f"0x{d:x}" for _, _, d in self.bridge.dropped[-12:]]
                self._fail(f"node {self.node_ids[1]} edge {edge}: word 0x{observed1[2]:x} sop {observed1[1]} left"
                           f" the bridge with nothing to match in the model (words dropped by the last bridge"
                           f" reset: {dropped}; bridge trace {list(self.bridge.trace)}; words that left node"
                           f" {self.node_ids[0]}: {self.words_out[0][-6:]}, node {self.node_ids[1]}:"
                           f" {self.words_out[1][-6:]})", 1)
            (sop, data), overflow = taken
            if overflow:
                node1.sticky |= sm.STATUS_OVERFLOW
            word = (1, sop, data)
        previous1 = self._last1
        node1_output = node1.step(edge, rst_levels[1], *word)
        self._compare(1, edge, node1_output, observed1)
        output2 = node2.step(edge, rst_levels[2], *previous1[:3])
        self._compare(2, edge, output2, self._observed(2))
        self._last1 = node1_output

    def check(self):
        assert not self.errors, f"scoreboard: {self.errors[0]}"

    # ------------------------------------------------------------------------
    # Handshake phases
    # ------------------------------------------------------------------------
    def _quiet(self, index):
        """A request was raised after the phase began, and all four lines are low again."""
        ports = self.ports[index]
        node = self.nodes[index]
        window = SETTLE_CYCLES
        if not ports.edges or ports.edges[-1] - node.phase_edge < window:
            return False
        # a request that was up when the phase began counts
        start = max(0, ports.at(node.phase_edge) - 1)
        raised = any(ports.quiesce_req[start:]) or any(ports.reset_req[start:])
        if not raised:
            return False
        return not any(ports.quiesce_req[-window:] + ports.quiesce_ack[-window:]
                       + ports.reset_req[-window:] + ports.reset_ack[-window:])

    async def settle(self, node_id, max_cycles=5000):
        """Waits for the node's running handshake and tells the model."""
        index = self.index(node_id)
        node = self.nodes[index]
        clock = self.node_clock(index)
        for _ in range(max_cycles):
            if node.phase == sm.ENTRY:
                pass
            elif node.phase == sm.SCAN and node.ready_edge is not None and node.ready_edge >= node.now:
                # the model learnt the entry's end from scan_mode; let SCAN_READY rise
                pass
            elif node.phase in (sm.RELEASE, sm.LEAVE, sm.EXIT, sm.APPLY):
                if self._quiet(index):
                    node.settle()
                    return
            else:
                return
            await RisingEdge(clock)
        ports = self.ports[index]
        lines = {name: getattr(ports, name)[-1] for name in
                 ("quiesce_req", "quiesce_ack", "reset_req", "reset_ack", "scan_mode", "core_clk")}
        raise WatchdogExpired(f"node {node_id}: handshake in phase {node.phase} since edge {node.phase_edge}"
                              f" never ended, ports now {lines}")

    async def settle_all(self):
        for node_id in self.node_ids:
            await self.settle(node_id)

    # ------------------------------------------------------------------------
    # Packets
    # ------------------------------------------------------------------------
    def gaps(self, count, pace):
        """Idle cycles before each word: none, a random count up to pace, or a list."""
        if pace is None or pace == 0:
            return [0] * count
        if isinstance(pace, (list, tuple)):
            return list(pace) + [0] * (count - len(pace))
        return [self.rng.randint(0, pace) for _ in range(count)]

    def items(self, words, gaps=None, sops=None):
        items = []
        gaps = gaps or [0] * len(words)
        for index, word in enumerate(words):
            items += [(0, 0, 0)] * gaps[index]
            sop = sops[index] if sops is not None else int(index == 0)
            items.append((1, sop, word))
        return items

    def drain_cycles(self):
        return 60 if self.async_node else NODES + 2

    async def send_stream(self, items, drain=True):
        """Drives (valid, sop, data) items, one per tester cycle.

        Returns the tail's valid words as (edge, sop, data), from the first
        item's edge until the chain has drained.
        """
        start = len(self.tail)
        self.queue.extend(items)
        target = self.driven + len(self.queue)
        while self.driven < target:
            await RisingEdge(self.tx_clock)
        if drain:
            await self.cycles(self.drain_cycles())
        return self.tail[start:]

    async def send_packet(self, words, gaps=None):
        """One packet; returns the tail's output words as data values."""
        if isinstance(gaps, int) or gaps is None:
            gaps = self.gaps(len(words), gaps)
        output = await self.send_stream(self.items(words, gaps))
        self.last_output = output
        return [data for _, _, data in output]

    async def _control(self, words, pace, settle):
        output = await self.send_packet(words, self.gaps(len(words), pace))
        self.check()
        if len(output) != len(words):
            raise AssertionError(f"{len(output)} words left the tail for a {len(words)}-word packet")
        if settle:
            await self.settle_all()
        return output

    async def write(self, node_id, reg, value, pace=None, settle=True):
        """WRITE; returns (taken, refused) from the status word."""
        words = write_packet(self.node_params[0], node_id, reg, value)
        output = await self._control(words, pace, settle)
        status = output[-1]
        return bool(status & STATUS_TAKEN), bool(status & STATUS_REFUSED)

    async def broadcast_write(self, reg, value, pace=None, settle=True):
        return await self.write(BROADCAST, reg, value, pace, settle)

    async def read(self, node_id, reg, pace=None, settle=False):
        """READ; returns (value, taken, refused)."""
        params = self.node_params[0]
        words = read_packet(params, node_id, reg)
        output = await self._control(words, pace, settle)
        data = output[params.header_words:params.header_words + params.data_words]
        value = sm.join_words(data, self.width)
        status = output[-1]
        return value, bool(status & STATUS_TAKEN), bool(status & STATUS_REFUSED)

    async def write_ok(self, node_id, reg, value, **kwargs):
        taken, refused = await self.write(node_id, reg, value, **kwargs)
        assert taken and not refused, f"node {node_id}: write of 0x{value:x} to 0x{reg:02x} not taken cleanly"

    async def read_ok(self, node_id, reg, **kwargs):
        value, taken, refused = await self.read(node_id, reg, **kwargs)
        assert taken and not refused, f"node {node_id}: read of 0x{reg:02x} not taken cleanly"
        return value

    # ------------------------------------------------------------------------
    # Scan
    # ------------------------------------------------------------------------
    @property
    def packet_words(self):
        return self.nodes[0].packet_words

    def scan_words(self, payload, capture=False, node=0, packet_words=None, reserved=0):
        params = self.node_params[0]
        count = self.packet_words if packet_words is None else packet_words
        header = header_words(params, encode_header(TYPE_SCAN, node, 0, int(capture)), reserved)
        return header + payload_words(payload, self.width, count)

    async def scan(self, payload_bits, capture=False, idle_after=None, pace=None):
        """One SCAN packet; returns the payload bits that leave the tail."""
        words = self.scan_words(payload_bits, capture)
        if idle_after is None:
            idle_after = self.spacing_idle(capture)
        items = self.items(words, self.gaps(len(words), pace)) + [(0, 0, 0)] * idle_after
        output = await self.send_stream(items)
        self.check()
        data = [d for _, _, d in output]
        header = self.node_params[0].header_words
        if len(data) != len(words):
            raise AssertionError(f"{len(data)} words left the tail for a {len(words)}-word SCAN packet")
        return sm.payload_bits(data[header:], self.width)

    def spacing_idle(self, capture):
        """Idle cycles after a packet that keep the spacing rule in every node."""
        worst = 0
        for node in self.nodes:
            if not node.scan_enabled:
                continue
            first_word = node.slice_offset // self.width
            spacing = (sm.SPACING_CAPTURE + node.settle_cycles) if capture else sm.SPACING_SHIFT
            # next slice's first word arrives header + first_word + 1 cycles after L
            worst = max(worst, spacing - (self.node_params[0].header_words + first_word + 1))
        if self.async_node:
            # the crossing can move a word by a cycle or two against its neighbours
            worst += 4
        return max(worst, 0)

    async def scan_stream(self, payloads, captures=None, gaps=None, drain=True, nodes=None):
        """Back-to-back SCAN packets, gaps[i] idle cycles after packet i, NODE field nodes[i]."""
        captures = captures or [False] * len(payloads)
        items = []
        for index, payload in enumerate(payloads):
            node = nodes[index] if nodes is not None else 0
            items += self.items(self.scan_words(payload, captures[index], node))
            gap = gaps[index] if gaps is not None else self.spacing_idle(captures[index])
            items += [(0, 0, 0)] * gap
        output = await self.send_stream(items, drain)
        self.check()
        return output

    def split_packets(self, output):
        """Tail words grouped by start of packet."""
        packets = []
        for _, sop, data in output:
            if sop or not packets:
                packets.append([])
            packets[-1].append(data)
        return packets

    def set_func_in(self, value):
        """Node 0's core input, applied at the next edge of that core's clock."""
        self.func_in_pending = value
        for node in self.nodes:
            node.func_in = value

    def set_fault(self, fault):
        """Stuck-at on the functional input of one cell of node 0's core."""
        dut = self.dut
        if self.cores[0] is not None:
            self.cores[0].set_fault(fault)
        if fault is None:
            dut.fault_enable.value = 0
            return
        chain, cell, value = fault
        dut.fault_chain.value = chain
        dut.fault_cell.value = cell
        dut.fault_value.value = value
        dut.fault_enable.value = 1

    # ------------------------------------------------------------------------
    # Functional memory traffic and memories
    # ------------------------------------------------------------------------
    def functional_traffic(self, node_id, active=True):
        """Random functional requests on every memory of one node, each clk cycle."""
        index = self.index(node_id)
        if not hasattr(self, "_traffic"):
            self._traffic = {}
        if active and index not in self._traffic:
            self._traffic[index] = cocotb.start_soon(self._drive_traffic(index))
        elif not active and index in self._traffic:
            self._traffic.pop(index).cancel()
            mems = max(self.num_mems, 1)
            self.drive["func_mem_en"].set(index, mems, 0)
            self.drive["func_mem_we"].set(index, mems, 0)

    async def _drive_traffic(self, index):
        mems = max(self.num_mems, 1)
        addr_bits = mems * self.params["MEM_ADDR_WIDTH"]
        data_bits = mems * self.params["MEM_DATA_WIDTH"]
        while True:
            await RisingEdge(self.node_clock(index))
            drive = self.drive
            drive["func_mem_en"].set(index, mems, self.rng.getrandbits(mems) | 1)
            drive["func_mem_we"].set(index, mems, self.rng.getrandbits(mems))
            drive["func_mem_addr"].set(index, addr_bits, self.rng.getrandbits(addr_bits))
            drive["func_mem_wdata"].set(index, data_bits, self.rng.getrandbits(data_bits))

    def memory(self, node_id, mem):
        """Handle of one behavioural memory in the harness."""
        return self.dut.g_node[self.index(node_id)].g_mems.g_mem[mem].u_mem

    # ------------------------------------------------------------------------
    # Resets
    # ------------------------------------------------------------------------
    def drive_rst_n(self, node_id, level):
        index = self.index(node_id)
        self.rst_levels[index] = level
        self.drive["rst_n"].set(index, 1, level)

    def reset_edges(self, node_id, kind="reset"):
        """Edges at which the node's internal reset took effect, or ended with kind release."""
        return [event[1] for event in self.node(node_id).events if event[0] == kind]

    def drive_sn_in_rst_n(self, level):
        self.sn_in_rst_level = level
        self.dut.sn_in_rst_n.value = level


class Watchdog:
    """Fails the test when its clk cycle budget runs out."""

    def __init__(self, cycles):
        self.deadline = get_sim_time("ps") + cycles * CLK_PERIOD_PS
        self._task = cocotb.start_soon(self._run())

    def extend(self, cycles):
        self.deadline = get_sim_time("ps") + cycles * CLK_PERIOD_PS

    async def _run(self):
        while True:
            remaining = int(self.deadline - get_sim_time("ps"))
            if remaining <= 0:
                raise WatchdogExpired("clk cycle budget exhausted, the test hangs")
            await Timer(remaining, unit="ps")
