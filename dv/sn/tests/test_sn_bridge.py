# =============================================================================
# test_sn_bridge.py : input bridge latency, pacing, overflow and cut packets
# =============================================================================

import math
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import sn_model as sm
from sn_env import CLK_PERIOD_PS, NODE_IDS, SnNetwork, field_of
from sn_model import (
    BROADCAST, MODE_UNLOAD, REG_MARCH0, REG_SCAN_CTRL, REG_SCAN_PACKETS, REG_STATUS, STATUS_BUSY, STATUS_OVERFLOW,
    STATUS_OVERRUN, STATUS_SCAN_FAIL, STATUS_SCAN_READY, TYPE_RESERVED, BridgeModel, BridgePacket, EdgeTimes,
    encode_header, scan_ctrl_word, write_packet,
)

SN_CONFIGS = {"*": ["async"]}

HEAD, MIDDLE, TAIL = NODE_IDS

# Every input clock period is a multiple of 625 ps like clk, so the edges of
# the two clocks can be kept 312 ps apart.
SLOW_IN   = 4375
SAME_IN   = 3125
FAST_IN   = 1875
FASTER_IN = 1250
FASTEST   = 625

EDGE_MARGIN = 150
MARKER_REG  = REG_MARCH0 + 2


# =============================================================================
# Clocks and timing
# =============================================================================

def distance(time, edges):
    offset = (time - edges.phase) % edges.period
    return min(offset, edges.period - offset)


async def set_in_clock(net, period):
    """Restarts in_clk with its edges half the common step away from clk edges.

    No synchronizer then sees its input change at its own edge, so every
    latency and bound of the bridge holds to the cycle.
    """
    dut = net.dut
    await RisingEdge(dut.clk)
    clk_edge = int(get_sim_time("ps"))
    step = math.gcd(period, CLK_PERIOD_PS)
    assert step >= 4 * EDGE_MARGIN, f"in_clk period {period} ps shares too small a step with clk"
    net.in_clock.stop()
    now = int(get_sim_time("ps"))
    first_rise = now + 1 + (period - period // 2)
    shift = (clk_edge + step // 2 - first_rise) % step
    await Timer(1 + shift, unit="ps")
    net.in_clock = Clock(dut.in_clk, period, unit="ps", period_high=period // 2)
    net.in_clock.start(start_high=False)
    net.in_clk_period_ps = period
    await RisingEdge(dut.in_clk)
    in_edge = int(get_sim_time("ps"))
    clk_edges = EdgeTimes(CLK_PERIOD_PS, clk_edge)
    in_edges = EdgeTimes(period, in_edge)
    assert distance(in_edge, clk_edges) >= step // 2 - 1, f"in_clk edge at {in_edge} ps falls near a clk edge"
    await net.cycles(4)
    return clk_edges, in_edges


def quiet_before(edge, clock, other):
    """A time in the cycle of clock before edge, away from the edges of both clocks."""
    offsets = range(EDGE_MARGIN, clock.period - EDGE_MARGIN + 1, 25)
    for offset in sorted(offsets, key=lambda o: abs(o - clock.period // 2)):
        time = edge - offset
        if distance(time, clock) >= EDGE_MARGIN and distance(time, other) >= EDGE_MARGIN:
            return time
    raise AssertionError(f"no quiet time before the edge at {edge} ps")


async def drive_at(time, action):
    delay = time - int(get_sim_time("ps"))
    assert delay > 0, f"a drive at {time} ps was planned too late"
    await Timer(delay, unit="ps")
    action()


def schedule_level(edge, clock, other, action):
    """Starts a drive that the edge of clock samples first."""
    return cocotb.start_soon(drive_at(quiet_before(edge, clock, other), action))


# =============================================================================
# Probe of node 1
# =============================================================================

class BridgeProbe:
    """Words at the asynchronous node's input and output, stamped in picoseconds.

    An input word carries the time of the sn_in_clk edge that samples it,
    and an output word the clk edge just after which it is on sn_out. Core
    clock pulses of the nodes behind the bridge are kept too.
    """

    def __init__(self, net):
        self.net = net
        self.inputs = []
        self.outputs = []
        self.pulses = {1: [], 2: []}
        self._tasks = [cocotb.start_soon(self._watch_inputs()), cocotb.start_soon(self._watch_outputs())]

    async def _watch_inputs(self):
        dut = self.net.dut
        width = self.net.width
        pending = None
        while True:
            await RisingEdge(dut.in_clk)
            if pending is not None:
                self.inputs.append((int(get_sim_time("ps")),) + pending)
            await ReadOnly()
            pending = None
            if field_of(dut.bus_valid, 0, 1):
                pending = (field_of(dut.bus_sop, 0, 1), field_of(dut.bus_data, 0, width))

    async def _watch_outputs(self):
        dut = self.net.dut
        width = self.net.width
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = int(get_sim_time("ps"))
            if field_of(dut.bus_valid, 1, 1):
                self.outputs.append((now, field_of(dut.bus_sop, 1, 1), field_of(dut.bus_data, 1, width)))
            for index, pulses in self.pulses.items():
                if field_of(dut.core_clk, index, 1):
                    pulses.append(now)

    def groups(self, since):
        """Output words after a time, split at every start of packet."""
        groups = []
        for word in self.outputs:
            if word[0] <= since:
                continue
            if word[1] or not groups:
                groups.append([])
            groups[-1].append(word)
        return groups


# =============================================================================
# Tester plan
# =============================================================================

@dataclass
class PlannedPacket(BridgePacket):
    """A packet of a plan. status is the index of a status word that nodes
    may mark, and a loose packet has slice bits that the nodes change, so
    only its header and length are matched."""
    status: int | None = None
    loose: bool = False


class Plan:
    """Tester items laid out by the time node 1 samples each of them.

    A plan is made between two in_clk edges with the tester idle, so item 0
    leaves the tester at the next edge and reaches node 1 two edges later.
    """

    def __init__(self, net, in_edges):
        assert not net.queue, "the tester is still busy"
        self.net = net
        self.in_edges = in_edges
        self.first = in_edges.after(int(get_sim_time("ps")))
        self.items = []
        self.packets = []

    def sample(self, index):
        return self.first + (index + 2) * self.in_edges.period

    @property
    def next_sample(self):
        return self.sample(len(self.items))

    def idle_until(self, time):
        while self.next_sample < time:
            self.items.append((0, 0, 0))

    def idle(self, count):
        self.items += [(0, 0, 0)] * count

    def add(self, name, words, step=1, start=None, status=None, loose=False):
        """One packet with a valid word every step in_clk cycles, its start at or after start."""
        if start is not None:
            self.idle_until(start)
        samples = []
        for index, word in enumerate(words):
            if index:
                self.idle(step - 1)
            samples.append(self.next_sample)
            self.items.append((1, int(index == 0), word))
        packet = PlannedPacket(name, samples, list(words), status=status, loose=loose)
        self.packets.append(packet)
        return packet


def check_inputs(probe, plan, label):
    """Every planned word reached node 1 at its planned edge."""
    seen = {time: (sop, data) for time, sop, data in probe.inputs}
    for packet in plan.packets:
        for index, (time, word) in enumerate(zip(packet.samples, packet.words)):
            sop, data = seen.get(time, (None, -1))
            mask = ~(sm.STATUS_TAKEN | sm.STATUS_REFUSED) if index == packet.status else -1
            assert sop == int(index == 0) and ((data ^ word) & mask == 0 or (packet.loose and index)), (
                f"{label}: word {index} of {packet.name} was not at node {MIDDLE}'s input at {time} ps")


def check_outputs(model, probe, plan, since, label, cuts=0):
    """Matches what left node 1 with the plan and the model; returns the words passed per packet.

    Every packet leaves at most once, as its first words in order and with
    a count that the model allows, and every word leaves at the edge that
    the model gives. Nothing else leaves, so a replayed packet fails here.
    """
    counts = {}
    passed = []
    order = []
    for group in probe.groups(since):
        time, sop, header = group[0]
        assert sop, f"{label}: words without a start of packet left node {MIDDLE} at {time} ps"
        # packets with one header are told apart by their order
        matches = [p for p in plan.packets if p.words[0] == header and p.name not in counts]
        assert matches, (f"{label}: a packet with header 0x{header:x} left node {MIDDLE} at {time} ps, but no"
                         f" such packet was sent in this trial or it has already left")
        packet = matches[0]
        words = [data for _, _, data in group]
        assert len(words) <= len(packet.words), f"{label}: {packet.name} grew to {len(words)} words"
        for index, word in enumerate(words if not packet.loose else []):
            mask = ~(sm.STATUS_TAKEN | sm.STATUS_REFUSED) if index == packet.status else -1
            assert (word ^ packet.words[index]) & mask == 0, (
                f"{label}: word {index} of {packet.name} left as 0x{word:x}, sent 0x{packet.words[index]:x}")
        counts[packet.name] = len(words)
        order.append(packet.name)
        passed += [(packet.samples[k], group[k][0], packet.name, k) for k in range(len(words))]

    sent_order = [p.name for p in plan.packets if p.name in counts]
    assert order == sent_order, f"{label}: packets left node {MIDDLE} in the order {order}"

    # one word per clk cycle at most, each at its own latency or after the word before
    previous = None
    for sample, seen, name, index in passed:
        earliest, latest = model.latency(sample)
        if previous is not None:
            earliest = max(earliest, previous + model.clk.period)
            latest = max(latest, previous + model.clk.period)
        assert earliest <= seen <= latest, (
            f"{label}: word {index} of {name}, sampled at {sample} ps, left node {MIDDLE} after the clk edge at"
            f" {seen} ps, model {earliest} ps" + (f" to {latest} ps" if latest > earliest else ""))
        previous = seen

    for packet in plan.packets:
        count = counts.get(packet.name, 0)
        allowed = model.allowed(packet)
        assert count in allowed, (f"{label}: {count} of the {len(packet.words)} words of {packet.name} left"
                                  f" node {MIDDLE}, the model allows {sorted(allowed)} (words sampled at"
                                  f" {', '.join(str(t) for t in packet.samples)} ps)")
    short = [p.name for p in plan.packets if 0 < counts.get(p.name, 0) < len(p.words)]
    assert len(short) <= cuts, f"{label}: short packets {short} left node {MIDDLE}, at most {cuts} expected"
    return counts


def tail_packets(net, header):
    """Packets with this header that left the tail, as word lists."""
    return [p for p in net.split_packets(net.tail) if p and p[0] == header]


# =============================================================================
# Packets and setup
# =============================================================================

class Packets:
    """Packets whose headers are unique within a test, so every word can be traced."""

    def __init__(self, net, rng):
        self.net = net
        self.rng = rng
        self.params = net.node_params[0]
        self.serial = 0

    def filler(self, length):
        """A reserved packet, which every node passes unchanged."""
        self.serial += 1
        header = encode_header(TYPE_RESERVED, 0, 0) | (self.serial & 0x3FFF)
        return [header] + [self.rng.getrandbits(self.net.width) for _ in range(length - 1)]

    def value(self):
        """A MARCH value that every node takes while idle."""
        return self.rng.getrandbits(32) & ~(1 << 14) & ~(1 << 30)

    def write(self, node_id, reg, value):
        return write_packet(self.params, node_id, reg, value)


async def setup(dut, seed, period):
    net = SnNetwork(dut, seed=seed)
    await net.start()
    clk_edges, in_edges = await set_in_clock(net, period)
    probe = BridgeProbe(net)
    return net, probe, clk_edges, in_edges


async def quiet_point(net, in_edges):
    """Waits for a point between two in_clk edges."""
    await RisingEdge(net.dut.in_clk)
    await Timer(in_edges.period // 2, unit="ps")


async def run_plan(net, plan, drives=(), drain_cycles=40):
    await net.send_stream(plan.items, drain=False)
    await net.cycles(drain_cycles)
    for task in drives:
        await task
    net.check()


async def status_of(net, node_id):
    return await net.read_ok(node_id, REG_STATUS)


# =============================================================================
# Latency and rate
# =============================================================================

@cocotb.test()
async def test_bridge_latency(dut):
    """Lone words and bursts leave node 1 at the edges of the stated latency and rate."""
    rng = random.Random(201)
    net, probe, clk_edges, in_edges = await setup(dut, 201, SLOW_IN)
    packets = Packets(net, rng)
    for period in (SLOW_IN, SAME_IN, FAST_IN, FASTER_IN):
        if period != in_edges.period:
            clk_edges, in_edges = await set_in_clock(net, period)
        model = BridgeModel(clk_edges, in_edges)
        label = f"in_clk {period} ps"
        await quiet_point(net, in_edges)
        since = int(get_sim_time("ps"))
        plan = Plan(net, in_edges)

        # lone words, then bursts up to the FIFO depth, each into an empty FIFO
        for index in range(6):
            start = plan.next_sample + rng.randint(8, 14) * CLK_PERIOD_PS
            plan.add(f"single{index}", packets.filler(1), start=start)
        for index in range(4):
            length = rng.randint(2, sm.BRIDGE_DEPTH)
            plan.add(f"burst{index}", packets.filler(length), start=plan.next_sample + 12 * CLK_PERIOD_PS)
        plan.idle(4)
        await run_plan(net, plan)
        check_inputs(probe, plan, label)
        counts = check_outputs(model, probe, plan, since, label)
        lost = [p.name for p in plan.packets if counts.get(p.name) != len(p.words)]
        assert not lost, f"{label}: packets {lost} lost words below the FIFO depth"
    status = await status_of(net, MIDDLE)
    assert not status & STATUS_OVERFLOW, f"overflow flagged below the FIFO depth, STATUS 0x{status:x}"


# =============================================================================
# Pacing
# =============================================================================

@cocotb.test()
async def test_bridge_pacing(dut):
    """Streams with valid words one clk period apart or more never overflow."""
    rng = random.Random(202)
    net, probe, clk_edges, in_edges = await setup(dut, 202, SLOW_IN)
    packets = Packets(net, rng)
    values = {}
    for period in (SLOW_IN, SAME_IN, FAST_IN, FASTER_IN, FASTEST):
        if period != in_edges.period:
            clk_edges, in_edges = await set_in_clock(net, period)
        model = BridgeModel(clk_edges, in_edges)
        step = model.paced_step()
        label = f"in_clk {period} ps, a word every {step} cycles"
        await quiet_point(net, in_edges)
        since = int(get_sim_time("ps"))
        plan = Plan(net, in_edges)
        for index in range(14):
            if index % 3 == 2:
                reg = REG_MARCH0 + rng.randrange(3)
                values[reg] = packets.value()
                plan.add(f"write{index}", packets.write(TAIL, reg, values[reg]), step, status=3)
            else:
                plan.add(f"fill{index}", packets.filler(rng.randint(1, 24)), step)
            plan.idle(step - 1 + step * rng.choice([0, 0, 0, 1]))
        samples = [s for p in plan.packets for s in p.samples]
        assert model.keeps_pacing(samples), f"{label}: the stream breaks the pacing rule"
        assert len(samples) > 4 * sm.BRIDGE_DEPTH, f"{label}: too short a stream to fill the FIFO"
        await run_plan(net, plan)
        check_inputs(probe, plan, label)
        counts = check_outputs(model, probe, plan, since, label)
        lost = [p.name for p in plan.packets if counts.get(p.name) != len(p.words)]
        assert not lost, f"{label}: packets {lost} lost words at a legal pacing"
        status = await status_of(net, MIDDLE)
        assert not status & STATUS_OVERFLOW, f"{label}: STATUS 0x{status:x} flags an overflow"
    for reg, value in values.items():
        seen = await net.read_ok(TAIL, reg)
        assert seen == value, f"node {TAIL} register 0x{reg:02x} reads 0x{seen:x}, last write 0x{value:x}"


# =============================================================================
# Overflow
# =============================================================================

@cocotb.test()
async def test_bridge_overflow(dut):
    """A stream past the pacing rule cuts the packet that meets the full FIFO; the flag waits for a later packet."""
    rng = random.Random(203)
    net, probe, clk_edges, in_edges = await setup(dut, 203, FASTER_IN)
    net.bridge.allow_overflow = True
    packets = Packets(net, rng)
    model = BridgeModel(clk_edges, in_edges)
    for trial in range(6):
        label = f"trial {trial}"
        await quiet_point(net, in_edges)
        since = int(get_sim_time("ps"))
        plan = Plan(net, in_edges)
        length = rng.randint(18, 30)
        burst = plan.add("burst", packets.filler(length))
        certain = model.certain_overflow(burst.samples)
        assert certain is not None, f"{label}: the model lets a {length}-word burst through"
        # the words that filled the FIFO pass, the word that met it full does not
        burst.overflow = (sm.BRIDGE_DEPTH, certain)
        await run_plan(net, plan)
        check_inputs(probe, plan, label)
        counts = check_outputs(model, probe, plan, since, label, cuts=1)
        assert tail_packets(net, burst.words[0])[-1] == burst.words[:counts["burst"]], (
            f"{label}: the short packet did not leave the tail as it left node {MIDDLE}")

        # the flag waits for the next start of packet, and a reset in between loses it
        if trial % 3 == 2:
            await net.tx_cycles(2)
            net.drive_sn_in_rst_n(0)
            await net.tx_cycles(rng.randint(1, 3))
            net.drive_sn_in_rst_n(1)
            await net.cycles(40)
            status = await status_of(net, MIDDLE)
            assert not status & STATUS_OVERFLOW, f"{label}: the overflow marker outlived sn_in_rst_n"
            continue
        reg = REG_MARCH0 + trial % 3
        value = packets.value()
        later = await net.write(TAIL, reg, value)
        assert later == (True, False), f"{label}: the WRITE after the overflow was not taken"
        status = await status_of(net, MIDDLE)
        assert status & STATUS_OVERFLOW, f"{label}: no OVERFLOW after a later packet passed, STATUS 0x{status:x}"
        await net.write_ok(MIDDLE, REG_STATUS, STATUS_OVERFLOW)
        status = await status_of(net, MIDDLE)
        assert not status & STATUS_OVERFLOW, f"{label}: OVERFLOW not cleared by writing one"
        assert await net.read_ok(TAIL, reg) == value, f"{label}: the WRITE after the overflow did not commit"


@cocotb.test()
async def test_overflow_read_carries_marker(dut):
    """The READ of STATUS that carries the overflow marker already returns OVERFLOW set."""
    rng = random.Random(204)
    net, probe, clk_edges, in_edges = await setup(dut, 204, FASTER_IN)
    net.bridge.allow_overflow = True
    packets = Packets(net, rng)
    model = BridgeModel(clk_edges, in_edges)
    await quiet_point(net, in_edges)
    since = int(get_sim_time("ps"))
    plan = Plan(net, in_edges)
    burst = plan.add("burst", packets.filler(28))
    burst.overflow = (sm.BRIDGE_DEPTH, model.certain_overflow(burst.samples))
    await run_plan(net, plan)
    check_outputs(model, probe, plan, since, "burst", cuts=1)
    status = await status_of(net, MIDDLE)
    assert status & STATUS_OVERFLOW, f"the READ that carried the marker returned STATUS 0x{status:x}"


# =============================================================================
# Packets cut at the bridge
# =============================================================================

async def check_write_commits(net, label, target, value, before, count, length):
    """Node 0 took the WRITE whole; behind the bridge only a complete packet commits."""
    for node_id in NODE_IDS:
        seen = await net.read_ok(node_id, MARKER_REG)
        acts = target in (node_id, BROADCAST)
        complete = node_id == HEAD or count == length
        expected = value if acts and complete else before[node_id]
        assert seen == expected, (f"{label}: node {node_id} MARCH2 0x{seen:x}, expected 0x{expected:x}"
                                  f" with {count} of {length} words past node {MIDDLE}")


async def fresh_value(net, packets):
    before = {node_id: await net.read_ok(node_id, MARKER_REG) for node_id in NODE_IDS}
    value = packets.value()
    while value in before.values():
        value = packets.value()
    return before, value


@cocotb.test()
async def test_write_cut_by_overflow(dut):
    """A WRITE to node 0, or broadcast, whose tail meets a full FIFO: node 0 commits once, nodes 1 and 2 never."""
    rng = random.Random(205)
    net, probe, clk_edges, in_edges = await setup(dut, 205, FASTER_IN)
    net.bridge.allow_overflow = True
    packets = Packets(net, rng)
    model = BridgeModel(clk_edges, in_edges)
    outcomes = []
    for trial in range(24):
        target = (HEAD, BROADCAST)[trial % 2]
        label = f"trial {trial} (WRITE to {target})"
        before, value = await fresh_value(net, packets)
        await quiet_point(net, in_edges)
        since = int(get_sim_time("ps"))
        plan = Plan(net, in_edges)
        words = packets.write(target, MARKER_REG, value)
        filler = plan.add("filler", packets.filler(rng.randint(3, 14)))
        write = plan.add("write", words, status=len(words) - 1)
        plan.idle(4)

        # the first word dropped lies between the FIFO depth and the model's certain overflow
        burst = filler.samples + write.samples
        last = model.certain_overflow(burst)
        last = len(burst) if last is None else last
        first = min(sm.BRIDGE_DEPTH, last)
        offset = len(filler.samples)
        filler.overflow = (min(first, offset), min(last, offset))
        write.overflow = (0, len(words))
        await run_plan(net, plan)
        check_inputs(probe, plan, label)
        counts = check_outputs(model, probe, plan, since, label, cuts=2)
        count = counts.get("write", 0)
        if counts.get("filler", 0) == offset:
            assert max(0, first - offset) <= count <= min(len(words), last - offset), (
                f"{label}: {count} words of the WRITE passed after a whole {offset}-word filler, first drop"
                f" expected at burst word {first} to {last}")
        outcomes.append(count)

        await check_write_commits(net, label, target, value, before, count, len(words))
        if 0 < count < len(words):
            assert len(tail_packets(net, words[0])[-1]) == count, f"{label}: the short packet did not leave the tail"
        await net.write_ok(MIDDLE, REG_STATUS, STATUS_OVERFLOW)
    dut._log.info("words of the WRITE that passed node %d: %s", MIDDLE, outcomes)
    assert 3 in outcomes, f"no trial cut a WRITE at its status word: {outcomes}"


@cocotb.test()
async def test_write_cut_by_input_reset(dut):
    """A WRITE to node 0, or broadcast, cut behind node 0 by sn_in_rst_n at each word."""
    rng = random.Random(206)
    net, probe, clk_edges, in_edges = await setup(dut, 206, SLOW_IN)
    packets = Packets(net, rng)
    outcomes = []
    for trial in range(20):
        if trial == 10:
            clk_edges, in_edges = await set_in_clock(net, FAST_IN)
        model = BridgeModel(clk_edges, in_edges)
        target = (HEAD, BROADCAST)[trial % 2]
        label = f"trial {trial} (WRITE to {target}, in_clk {in_edges.period} ps)"
        before, value = await fresh_value(net, packets)
        await quiet_point(net, in_edges)
        since = int(get_sim_time("ps"))
        plan = Plan(net, in_edges)
        words = packets.write(target, MARKER_REG, value)
        step = model.paced_step()
        plan.idle(rng.randint(0, 3))
        write = plan.add("write", words, step, status=len(words) - 1)

        # the reset takes effect at one of the packet's words or a cycle before it
        position = rng.randint(1, len(words) - 1)
        effect = write.samples[position] - rng.choice([0, in_edges.period]) * (position > 1)
        first_low = effect - sm.IN_RESET_EDGES * in_edges.period
        first_high = first_low + rng.randint(2, 4) * in_edges.period
        model.in_reset(first_low, first_high)
        plan.idle_until(first_high + in_edges.period)
        drives = [schedule_level(first_low, in_edges, clk_edges, lambda: net.drive_sn_in_rst_n(0)),
                  schedule_level(first_high, in_edges, clk_edges, lambda: net.drive_sn_in_rst_n(1))]
        await run_plan(net, plan, drives, drain_cycles=60)
        check_inputs(probe, plan, label)
        count = check_outputs(model, probe, plan, since, label, cuts=1).get("write", 0)
        outcomes.append(count)

        await check_write_commits(net, label, target, value, before, count, len(words))
        if 0 < count < len(words):
            assert len(tail_packets(net, words[0])[-1]) == count, f"{label}: the short packet did not leave the tail"
        status = await status_of(net, MIDDLE)
        assert not status & (STATUS_BUSY | STATUS_OVERFLOW), f"{label}: node {MIDDLE} STATUS 0x{status:x}"
    dut._log.info("words of the WRITE that passed node %d: %s", MIDDLE, outcomes)
    assert 3 in outcomes, f"no trial cut a WRITE at its status word: {outcomes}"


@cocotb.test()
async def test_scan_cut_at_bridge(dut):
    """A SCAN packet cut behind node 0 shifts node 0 once and leaves nodes 1 and 2 untouched."""
    rng = random.Random(207)
    net, probe, clk_edges, in_edges = await setup(dut, 207, SLOW_IN)
    net.bridge.allow_overflow = True
    packet_words = 24
    channels = net.num_channels
    for node_id in NODE_IDS:
        offset = rng.randrange(packet_words * net.width - channels)
        await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, packet_words, offset))
    for node_id in NODE_IDS:
        status = await status_of(net, node_id)
        assert status & STATUS_SCAN_READY, f"node {node_id} not ready, STATUS 0x{status:x}"
    shifts = {node_id: 0 for node_id in NODE_IDS}
    outcomes = {"overflow": [], "reset": []}
    for trial in range(8):
        cut_by = ("overflow", "reset")[trial % 2]
        period = FASTER_IN if cut_by == "overflow" else (SLOW_IN, FAST_IN)[trial // 2 % 2]
        if period != in_edges.period:
            clk_edges, in_edges = await set_in_clock(net, period)
        model = BridgeModel(clk_edges, in_edges)
        label = f"trial {trial} (cut by {cut_by}, in_clk {period} ps)"
        await quiet_point(net, in_edges)
        since = int(get_sim_time("ps"))
        plan = Plan(net, in_edges)
        words = net.scan_words(rng.getrandbits(packet_words * net.width))
        drives = []
        if cut_by == "overflow":
            scan = plan.add("scan", words, loose=True)
            certain = model.certain_overflow(scan.samples)
            assert certain is not None, f"{label}: the model lets the SCAN packet through"
            scan.overflow = (sm.BRIDGE_DEPTH, certain)
        else:
            scan = plan.add("scan", words, model.paced_step(), loose=True)
            first_low = scan.samples[rng.randint(1, len(words) - 1)] - sm.IN_RESET_EDGES * in_edges.period
            first_high = first_low + rng.randint(2, 4) * in_edges.period
            model.in_reset(first_low, first_high)
            drives = [schedule_level(first_low, in_edges, clk_edges, lambda: net.drive_sn_in_rst_n(0)),
                      schedule_level(first_high, in_edges, clk_edges, lambda: net.drive_sn_in_rst_n(1))]
        plan.idle(8)
        await run_plan(net, plan, drives, drain_cycles=60)
        check_inputs(probe, plan, label)
        count = check_outputs(model, probe, plan, since, label, cuts=1).get("scan", 0)
        outcomes[cut_by].append(count)

        shifts[HEAD] += 1
        if count == len(words):
            shifts[MIDDLE] += 1
            shifts[TAIL] += 1
        else:
            pulses = [t for index in (1, 2) for t in probe.pulses[index] if t > since]
            assert not pulses, f"{label}: core_clk pulsed behind the cut at {pulses[:4]} ps"
            if count:
                assert len(tail_packets(net, words[0])[-1]) == count, f"{label}: no short packet at the tail"
        for node_id in NODE_IDS:
            seen = await net.read_ok(node_id, REG_SCAN_PACKETS)
            assert seen == shifts[node_id], (f"{label}: node {node_id} took {seen} slices, expected"
                                             f" {shifts[node_id]} with {count} of {len(words)} words past"
                                             f" node {MIDDLE}")
            status = await status_of(net, node_id)
            assert status & STATUS_SCAN_READY and not status & (STATUS_OVERRUN | STATUS_SCAN_FAIL), (
                f"{label}: node {node_id} STATUS 0x{status:x}")
        await net.write_ok(MIDDLE, REG_STATUS, STATUS_OVERFLOW)
    dut._log.info("words of the SCAN packet that passed node %d: %s", MIDDLE, outcomes)
    for cut_by, counts in outcomes.items():
        assert any(0 < c < packet_words + 1 for c in counts), f"no {cut_by} left a short SCAN packet: {counts}"


# =============================================================================
# Scan spacing behind the bridge
# =============================================================================

@cocotb.test()
async def test_spacing_behind_bridge(dut):
    """A scan stream that keeps the spacing rule with one more clk cycle overruns in neither node behind the bridge."""
    rng = random.Random(208)
    net, probe, clk_edges, in_edges = await setup(dut, 208, SLOW_IN)
    channels = net.num_channels
    packet_words = 3
    slice_word = 1 + 2
    count = 24
    behind = NODE_IDS[1:]
    for period in (SLOW_IN, FAST_IN):
        if period != in_edges.period:
            clk_edges, in_edges = await set_in_clock(net, period)
        model = BridgeModel(clk_edges, in_edges)
        step = model.paced_step()
        label = f"in_clk {period} ps"

        # every slice in the last payload word, the worst case for stale tails; node 0
        # stays disabled, so the rule of the nodes behind the bridge sets every gap
        settles = [rng.randint(1, 6) for _ in behind]
        for node_id in behind:
            if net.node(node_id).scan_enabled:
                await net.write_ok(node_id, REG_SCAN_CTRL, net.node(node_id).scan_ctrl & ~sm.SCAN_ENABLE)
        for node_id, settle in zip(behind, settles):
            offset = 2 * net.width + rng.randrange(net.width - channels + 1)
            await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, settle, packet_words, offset))
        for node_id in behind:
            assert await status_of(net, node_id) & STATUS_SCAN_READY, f"{label}: node {node_id} not ready"

        await quiet_point(net, in_edges)
        plan = Plan(net, in_edges)
        earliest = 0
        for index in range(count):
            capture = rng.random() < 0.4
            words = net.scan_words(rng.getrandbits(packet_words * net.width), capture)
            start = in_edges.at_or_after(max(plan.next_sample, earliest - slice_word * step * in_edges.period))
            packet = plan.add(f"scan{index}", words, step, start=start, loose=True)
            assert packet.samples[slice_word] >= earliest
            last = packet.samples[-1]
            spacing = max((sm.SPACING_CAPTURE + s) if capture else sm.SPACING_SHIFT for s in settles)
            earliest = last + (spacing + 1) * CLK_PERIOD_PS
        plan.idle(20)
        await run_plan(net, plan, drain_cycles=80)
        check_inputs(probe, plan, label)
        for node_id in behind:
            status = await status_of(net, node_id)
            assert not status & (STATUS_OVERRUN | STATUS_SCAN_FAIL), f"{label}: node {node_id} STATUS 0x{status:x}"
            seen = await net.read_ok(node_id, REG_SCAN_PACKETS)
            assert seen == count, f"{label}: node {node_id} took {seen} of {count} slices"
