# =============================================================================
# test_sn_reset.py : resets of one node and of one bridge side under traffic
# =============================================================================

import random

import cocotb
from cocotb.utils import get_sim_time

import sn_model as sm
from sn_env import CLK_PERIOD_PS, NODE_IDS, SnNetwork
from sn_model import (
    MODE_UNLOAD, REG_MARCH0, REG_SCAN_CTRL, REG_SCAN_PACKETS, REG_STATUS, STATUS_OVERFLOW, STATUS_SCAN_READY,
    BridgeModel, read_packet, scan_ctrl_word, write_packet,
)
from test_sn_bridge import (
    FAST_IN, SLOW_IN, BridgeProbe, Packets, Plan, check_inputs, check_outputs, quiet_before, quiet_point, run_plan,
    schedule_level, set_in_clock,
)

SN_CONFIGS = {
    "*": ["default", "w8", "w32"],
    "test_bridge_reset_alone": ["async"],
    "test_node_reset_with_bridge": ["async"],
    "test_overlapping_resets": ["async"],
    "test_short_reset_pulses": ["async"],
}

MIDDLE, TAIL = NODE_IDS[1:]


# =============================================================================
# Helpers
# =============================================================================

async def setup(dut, seed, **kwargs):
    net = SnNetwork(dut, seed=seed)
    await net.start(**kwargs)
    return net


def marker_register(net):
    """A register that any node takes while idle, to tag writes."""
    return REG_MARCH0 + 3 if net.num_mems else REG_SCAN_CTRL


def marker_value(net, rng):
    if net.num_mems:
        value = rng.getrandbits(32)
        return value & ~(1 << 14) & ~(1 << 30)
    return scan_ctrl_word(0, MODE_UNLOAD, rng.randint(1, 6), rng.randint(4, 60), rng.randrange(32))


async def pulse_reset(net, node_id, low_cycles):
    # start on a clk edge, so that a pulse never shrinks to nothing against another clock's edge
    await net.cycles(1)
    net.drive_rst_n(node_id, 0)
    await net.cycles(low_cycles)
    net.drive_rst_n(node_id, 1)


def packets_left(net, index, since_edge):
    """Packets that left node index after an edge, as word lists."""
    packets = []
    for edge, sop, data in net.words_out[index]:
        if edge <= since_edge:
            continue
        if sop or not packets:
            packets.append([])
        packets[-1].append(data)
    return packets


# =============================================================================
# One node reset in mid-packet
# =============================================================================

@cocotb.test()
async def test_reset_mid_packet(dut):
    """rst_n of the middle node while a WRITE to the tail node passes it."""
    net = await setup(dut, 71)
    rng = random.Random(71)
    params = net.node_params[0]
    reg = marker_register(net)
    head, middle, tail = NODE_IDS
    length = len(write_packet(params, tail, reg, 0))
    outcomes = set()
    for delay in range(0, length + 6):
        await net.write_ok(head, reg, marker_value(net, rng))
        head_before = await net.read_ok(head, reg)
        tail_before = await net.read_ok(tail, reg)
        value = marker_value(net, rng)
        start = net.ports[net.index(middle)].edges[-1]
        words = write_packet(params, tail, reg, value)
        stream = cocotb.start_soon(net.send_stream(net.items(words, [0] + [rng.randint(0, 1) for _ in words[1:]])
                                                   + [(0, 0, 0)] * 6))
        await net.cycles(delay)
        low = rng.randint(1, 4)
        await pulse_reset(net, middle, low)
        dut._log.info("delay %d: rst_n of node %d low for %d cycles, reset at edge %d", delay, middle, low,
                      net.reset_edges(middle)[-1] if net.reset_edges(middle) else -1)
        await stream
        await net.settle_all()
        net.check()

        # the tail commits only what passed the middle node complete
        passed = packets_left(net, net.index(middle), start)
        complete = bool(passed) and len(passed[0]) == length
        tail_after = await net.read_ok(tail, reg)
        if complete:
            assert tail_after == value & 0xFFFFFFFF or reg == REG_SCAN_CTRL, \
                f"delay {delay}: the complete WRITE was lost at the tail"
        else:
            assert tail_after == tail_before, f"delay {delay}: the tail committed a WRITE cut by the reset"
        outcomes.add(("complete" if complete else "cut", len(passed[0]) if passed else 0))
        assert await net.read_ok(head, reg) == head_before, "the head node lost its state"
        middle_value = await net.read_ok(middle, REG_SCAN_CTRL)
        assert middle_value == sm.SCAN_CTRL_RESET, f"middle node SCAN_CTRL 0x{middle_value:x} after rst_n"
    cuts = {count for kind, count in outcomes if kind == "cut"}
    assert set(range(1, length)) <= cuts and any(kind == "complete" for kind, _ in outcomes), (
        f"the sweep missed a cut position: {sorted(outcomes)}")


@cocotb.test()
async def test_reset_mid_scan_stream(dut):
    """rst_n of the middle node in a scan stream; the others keep scanning."""
    net = await setup(dut, 72)
    rng = random.Random(72)
    channels = net.num_channels
    width = net.width
    words = -(-3 * channels // width) + 1
    offsets = [0, channels, 2 * channels]
    head, middle, tail = NODE_IDS
    for round_index in range(3):
        for k, node_id in enumerate(NODE_IDS):
            await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, words, offsets[k]))
        counts = {n: await net.read_ok(n, REG_SCAN_PACKETS) for n in (head, tail)}
        start = net.ports[net.index(middle)].edges[-1]
        payloads = [rng.getrandbits(words * width) for _ in range(10)]
        captures = [rng.random() < 0.3 for _ in payloads]
        stream = cocotb.start_soon(net.scan_stream(payloads, captures))
        await net.cycles(rng.randint(8, 40))
        # held long enough to swallow at least one word of the stream
        await pulse_reset(net, middle, rng.randint(words + 4, 2 * words + 8))
        await stream
        await net.settle_all()
        net.check()
        passed = packets_left(net, net.index(middle), start)
        full = sum(1 for p in passed if len(p) == net.node_params[0].header_words + words)
        seen = await net.read_ok(tail, REG_SCAN_PACKETS)
        assert seen - counts[tail] == full, f"tail took {seen - counts[tail]} slices, {full} packets passed complete"
        assert full < len(payloads), "the reset cut nothing, so the round proves nothing"
        seen = await net.read_ok(head, REG_SCAN_PACKETS)
        assert seen - counts[head] == len(payloads), "the head node missed slices"
        status = await net.read_ok(middle, REG_STATUS)
        assert not status & sm.STATUS_SCAN_READY, "middle node still scanning after rst_n"
        for node_id in (head, tail):
            await net.write_ok(node_id, REG_SCAN_CTRL, 0)
        # the packet the reset cut is gone from every node
        assert not any(len(p) > net.node_params[0].header_words + words for p in passed), "a packet grew"


# =============================================================================
# First word after reset
# =============================================================================

@cocotb.test()
async def test_first_packet_after_reset(dut):
    """A packet whose start of packet is the first word taken after rst_n is carried out; one a cycle earlier is not."""
    net = await setup(dut, 73)
    rng = random.Random(73)
    params = net.node_params[0]
    reg = marker_register(net)
    hits = {"first": 0, "early": 0}
    for trial in range(24):
        node_id = NODE_IDS[trial % 3]
        index = net.index(node_id)
        value = marker_value(net, rng)
        before = sm.MARCH_C_MINUS[3] if reg != REG_SCAN_CTRL else sm.SCAN_CTRL_RESET
        net.drive_rst_n(node_id, 0)
        await net.cycles(rng.randint(3, 6))
        net.drive_rst_n(node_id, 1)
        # the sop reaches the node at a varied edge around its first taken edge
        await net.cycles(rng.randint(0, 3) - index if index <= 1 else 0)
        sop_count = len(net.sop_edges)
        words = write_packet(params, node_id, reg, value)
        await net.send_stream(net.items(words) + [(0, 0, 0)] * 4)
        await net.settle_all()
        net.check()
        first_taken = net.reset_edges(node_id, "release")[-1]
        arrival = net.sop_edges[sop_count] + index
        after = await net.read_ok(node_id, reg)
        if arrival == first_taken:
            hits["first"] += 1
            assert after != before or value == before, f"trial {trial}: first packet after reset not carried out"
        elif arrival == first_taken - 1:
            hits["early"] += 1
            assert after == before, f"trial {trial}: a packet whose sop came during reset was carried out"
        elif arrival > first_taken:
            assert after != before or value == before, f"trial {trial}: packet after reset not carried out"
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & sm.STATUS_BUSY, f"node {node_id} busy after the release"
    assert hits["first"] and hits["early"], f"sweep missed a case: {hits}"


# =============================================================================
# Repeated resets
# =============================================================================

@cocotb.test()
async def test_repeated_resets(dut):
    net = await setup(dut, 74)
    rng = random.Random(74)
    params = net.node_params[0]
    reg = marker_register(net)
    for _ in range(30):
        items = []
        for _ in range(rng.randint(1, 4)):
            node_id = rng.choice(NODE_IDS + (sm.BROADCAST,))
            if rng.random() < 0.5:
                words = write_packet(params, node_id, reg, marker_value(net, rng))
            else:
                words = read_packet(params, node_id if node_id != sm.BROADCAST else NODE_IDS[0], reg)
            items += net.items(words, [rng.choice([0, 0, 2]) for _ in words])
        stream = cocotb.start_soon(net.send_stream(items))
        for _ in range(rng.randint(0, 2)):
            await net.cycles(rng.randint(0, 12))
            victim = rng.choice(NODE_IDS)
            net.drive_rst_n(victim, 0)
            await net.cycles(rng.randint(1, 5))
            net.drive_rst_n(victim, 1)
        await stream
        await net.settle_all()
        net.check()
    for node_id in NODE_IDS:
        expected, _, _ = net.node(node_id).read_reg(reg)
        seen = await net.read_ok(node_id, reg)
        assert seen == expected, f"node {node_id}: 0x{seen:x}, model 0x{expected:x} after repeated resets"
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & sm.STATUS_BUSY, f"node {node_id} busy after repeated resets"


@cocotb.test()
async def test_random_resets_under_scan(dut):
    """Scan and control traffic mixed, with resets of random nodes at random edges."""
    net = await setup(dut, 78)
    rng = random.Random(78)
    params = net.node_params[0]
    channels = net.num_channels
    words = -(-3 * channels // net.width) + 1
    reg = marker_register(net)
    for round_index in range(8):
        for k, node_id in enumerate(NODE_IDS):
            if not net.node(node_id).scan_enabled:
                mode = rng.choice([sm.MODE_UNLOAD, sm.MODE_COMPARE])
                offset = rng.randint(0, words * net.width - sm.slice_length(channels, mode))
                await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, mode, rng.randint(1, 6), words, offset))
        net.set_func_in(rng.getrandbits(2 * net.params["CORE_WIDTH"]))
        items = []
        for _ in range(rng.randint(6, 14)):
            if rng.random() < 0.7:
                capture = rng.random() < 0.3
                items += net.items(net.scan_words(rng.getrandbits(words * net.width), capture))
                items += [(0, 0, 0)] * (net.spacing_idle(capture) + rng.choice([0, 0, 1, 3]))
            else:
                node_id = rng.choice(NODE_IDS)
                target = rng.choice([reg, REG_STATUS, REG_SCAN_PACKETS, sm.REG_SCAN_FAILS])
                if rng.random() < 0.5 and target == reg:
                    words_out = write_packet(params, node_id, reg, marker_value(net, rng))
                else:
                    words_out = read_packet(params, node_id, target)
                items += net.items(words_out) + [(0, 0, 0)] * 6
        stream = cocotb.start_soon(net.send_stream(items))
        for _ in range(rng.randint(1, 2)):
            await net.cycles(rng.randint(2, 40))
            await pulse_reset(net, rng.choice(NODE_IDS), rng.randint(1, 8))
        await stream
        await net.settle_all()
        net.check()
    for node_id in NODE_IDS:
        node = net.node(node_id)
        for target in (REG_SCAN_PACKETS, sm.REG_SCAN_FAILS, REG_STATUS, reg):
            expected, _, dont_care = node.read_reg(target)
            seen = await net.read_ok(node_id, target)
            assert (seen ^ expected) & ~dont_care == 0, (
                f"node {node_id} 0x{target:02x}: 0x{seen:x}, model 0x{expected:x}")


# =============================================================================
# Asynchronous node
# =============================================================================

NODE_REG = REG_MARCH0 + 3


class ResetTrials:
    """Resets around node 1's bridge, each with packets placed against its bounds.

    A trial sends a few fillers, optionally a WRITE that the reset cuts, a
    packet starting in the first cycle after the reset ends (or later, up
    to the bound), and a WRITE starting at the bound. Every WRITE carries a
    value never used before, so its commit can be traced to one packet.
    """

    def __init__(self, net, probe, rng, clk_edges, in_edges):
        self.net = net
        self.probe = probe
        self.rng = rng
        self.clk_edges = clk_edges
        self.in_edges = in_edges
        self.packets = Packets(net, rng)
        self.expected = {(TAIL, REG_MARCH0 + k): sm.MARCH_C_MINUS[k] for k in range(3)}
        self.expected[(MIDDLE, NODE_REG)] = sm.MARCH_C_MINUS[3]
        self.handshake_done = 0
        self.first_cycles = 0

    async def set_period(self, period):
        if period != self.in_edges.period:
            self.clk_edges, self.in_edges = await set_in_clock(self.net, period)

    def value(self):
        used = set(self.expected.values())
        value = self.packets.value()
        while value in used:
            value = self.packets.value()
        return value

    def clock(self, kind):
        return (self.in_edges, self.clk_edges) if kind == "in" else (self.clk_edges, self.in_edges)

    def drive(self, kind, level):
        if kind == "in":
            return lambda: self.net.drive_sn_in_rst_n(level)
        return lambda: self.net.drive_rst_n(MIDDLE, level)

    def release_cycle(self, kind, first_high):
        """The first sn_in_clk edge after the reset ends at the port."""
        clock, other = self.clock(kind)
        return self.in_edges.after(quiet_before(first_high, clock, other))

    async def run(self, label, kinds, in_packet, first_cycle, release_first=None, pulse=(2, 4)):
        """One trial; kinds lists the resets in the order they are asserted, pulse the cycles the first is held."""
        net, rng = self.net, self.rng
        in_edges, clk_edges = self.in_edges, self.clk_edges
        model = BridgeModel(clk_edges, in_edges)
        step = model.paced_step()
        await quiet_point(net, in_edges)
        since = int(get_sim_time("ps"))
        plan = Plan(net, in_edges)

        # earlier traffic leaves the FIFO pointers at a random place
        for index in range(rng.randint(1, 3)):
            plan.add(f"fill{index}", self.packets.filler(rng.randint(1, 6)), step)
            plan.idle(step - 1)
        plan.idle_until(plan.next_sample + 12 * CLK_PERIOD_PS)
        values = {}
        victim = None
        if in_packet:
            values["P0"] = (TAIL, REG_MARCH0, self.value())
            victim = plan.add("P0", write_packet(net.node_params[0], *values["P0"]), step, status=3)
            anchor = victim.samples[rng.randint(1, len(victim.samples) - 1)]
        else:
            anchor = plan.next_sample + rng.randint(2, 8) * in_edges.period

        # assertion edges, the first reset at the anchor and any second one while it is held
        edges = {}
        for order, kind in enumerate(kinds):
            clock, _ = self.clock(kind)
            if order == 0:
                if kind == "in":
                    effect = anchor - rng.choice([0, in_edges.period])
                    edges[kind] = [effect - sm.IN_RESET_EDGES * in_edges.period]
                else:
                    enter = model.out_edge(anchor) + rng.choice([-1, 0, 1]) * CLK_PERIOD_PS
                    edges[kind] = [enter - 2 * CLK_PERIOD_PS]
            else:
                edges[kind] = [clock.at_or_after(edges[kinds[0]][0] + rng.randint(0, 4) * CLK_PERIOD_PS)]
        lows = max(times[0] for times in edges.values())

        # release edges, the later one up to ten clk cycles after the other
        releasing = list(kinds) if release_first is None else sorted(kinds, key=lambda k: k != release_first)
        for order, kind in enumerate(releasing):
            clock, _ = self.clock(kind)
            if order == 0:
                high = clock.at_or_after(max(edges[kind][0], lows) + rng.randint(*pulse) * clock.period)
            else:
                high = clock.at_or_after(edges[releasing[0]][1] + rng.randint(0, 10) * CLK_PERIOD_PS)
            edges[kind].append(high)
        if victim is not None and first_cycle:
            # the packet in the first cycle after the reset must not cut the victim itself
            kind = releasing[-1]
            clock, _ = self.clock(kind)
            while self.release_cycle(kind, edges[kind][1]) < victim.samples[-1] + step * in_edges.period:
                edges[kind][1] += clock.period

        if "in" in edges:
            model.in_reset(*edges["in"])
        if "node" in edges:
            low, high = edges["node"]
            model.node_reset(low, high, rise=quiet_before(high, clk_edges, in_edges))
        drive_times = []
        drives = []
        for kind, (low, high) in edges.items():
            clock, other = self.clock(kind)
            drive_times.append(quiet_before(low, clock, other))
            drives.append(schedule_level(low, clock, other, self.drive(kind, 0)))
            drives.append(schedule_level(high, clock, other, self.drive(kind, 1)))
        assert min(drive_times) > self.handshake_done, f"{label}: a reset starts inside the previous handshake"

        # a packet in the first cycle after the later release, or later up to the bound
        release = max(self.release_cycle(kind, high) for kind, (_, high) in edges.items())
        resume = model.resume()
        start = release
        if not first_cycle:
            start = in_edges.at_or_after(release + rng.randint(1, max(1, (resume - release) // in_edges.period))
                                         * in_edges.period)
        if victim is not None:
            start = max(start, victim.samples[-1] + step * in_edges.period)
        target = rng.choice([(TAIL, REG_MARCH0 + 1), (MIDDLE, NODE_REG)])
        values["P1"] = target + (self.value(),)
        first = plan.add("P1", write_packet(net.node_params[0], *values["P1"]), step, start=start, status=3)
        if first_cycle:
            assert first.start == release, f"{label}: the first packet missed the first cycle after the reset"
            self.first_cycles += 1

        # a packet starting at the bound, which must be carried once
        values["P2"] = (TAIL, REG_MARCH0 + 2, self.value())
        bound = in_edges.at_or_after(max(resume, first.samples[-1] + step * in_edges.period))
        last = plan.add("P2", write_packet(net.node_params[0], *values["P2"]), step, start=bound, status=3)

        # once the handshake has ended the FIFO is empty and crosses at its own latency again
        after = in_edges.at_or_after(max(model.handshake_done(), last.samples[-1] + step * in_edges.period))
        plan.add("P3", self.packets.filler(rng.randint(1, 4)), step, start=after)
        plan.idle(8)
        await run_plan(net, plan, drives, drain_cycles=60)
        if "node" in edges:
            await net.settle_all()
        self.handshake_done = model.handshake_done()

        label += ", resets " + ", ".join(f"{kind} low {low} high {high} ps" for kind, (low, high) in edges.items())
        check_inputs(self.probe, plan, label)
        counts = check_outputs(model, self.probe, plan, since, label, cuts=len(kinds))
        assert counts.get("P3") == len(plan.packets[-1].words), f"{label}: the packet after the handshake was cut"
        assert counts.get("P2") == len(last.words), (
            f"{label}: the packet at the bound ({last.start} ps, resume {resume} ps) was not carried whole,"
            f" {counts.get('P2', 0)} words passed node {MIDDLE}")
        net.dut._log.info("%s: words past node %d %s, P1 at %+d ps from the release", label, MIDDLE,
                          {name: counts.get(name, 0) for name in ("P0", "P1", "P2")}, first.start - release)

        # registers: a reset of node 1 clears its own, and a packet commits only when it passed whole
        if "node" in edges:
            self.expected[(MIDDLE, NODE_REG)] = sm.MARCH_C_MINUS[3]
        sent = {"P0": victim, "P1": first, "P2": last}
        for name, (node_id, reg, value) in values.items():
            if counts.get(name, 0) == len(sent[name].words):
                self.expected[(node_id, reg)] = value
        for (node_id, reg), value in self.expected.items():
            seen = await net.read_ok(node_id, reg)
            assert seen == value, f"{label}: node {node_id} register 0x{reg:02x} reads 0x{seen:x}, expected 0x{value:x}"
        # node 1 holds its core only with its scan host enabled
        status = await net.read_ok(MIDDLE, REG_STATUS)
        busy = sm.STATUS_BUSY if net.node(MIDDLE).scan_enabled else 0
        assert status & (sm.STATUS_BUSY | STATUS_OVERFLOW) == busy, f"{label}: node {MIDDLE} STATUS 0x{status:x}"

        # nothing leaves once the tester is idle, so no packet is replayed
        quiet_from = int(get_sim_time("ps"))
        await net.cycles(60)
        late = [word for word in self.probe.outputs if word[0] > quiet_from]
        assert not late, f"{label}: node {MIDDLE} sent {len(late)} words with the tester idle, first {late[0]}"
        net.check()
        return counts


async def setup_async(dut, seed):
    net = SnNetwork(dut, seed=seed)
    await net.start()
    clk_edges, in_edges = await set_in_clock(net, SLOW_IN)
    probe = BridgeProbe(net)
    return net, ResetTrials(net, probe, random.Random(seed), clk_edges, in_edges)


@cocotb.test()
async def test_bridge_reset_alone(dut):
    """sn_in_rst_n alone, in a packet and idle: nothing replayed, the clk side keeps its state."""
    net, trials = await setup_async(dut, 75)
    offset = 8 + 2 * net.num_channels
    config = scan_ctrl_word(1, MODE_UNLOAD, 2, 4, offset)
    await net.write_ok(MIDDLE, REG_SCAN_CTRL, config)
    for index in range(16):
        period = (SLOW_IN, FAST_IN)[index // 8]
        await trials.set_period(period)
        in_packet = bool(index & 1)
        first_cycle = not index & 2
        label = (f"trial {index} (sn_in_rst_n {'in a packet' if in_packet else 'idle'}, in_clk {period} ps,"
                 f" {'first cycle' if first_cycle else 'later'})")
        await trials.run(label, ["in"], in_packet, first_cycle)
        assert await net.read_ok(MIDDLE, REG_SCAN_CTRL) == config, f"{label}: node {MIDDLE} lost SCAN_CTRL"
        status = await net.read_ok(MIDDLE, REG_STATUS)
        assert status & STATUS_SCAN_READY, f"{label}: node {MIDDLE} scan host stopped, STATUS 0x{status:x}"
    assert trials.first_cycles == 8


@cocotb.test()
async def test_node_reset_with_bridge(dut):
    """rst_n of the asynchronous node alone, in a packet and idle: its registers reset, nothing replayed."""
    net, trials = await setup_async(dut, 76)
    for index in range(16):
        period = (SLOW_IN, FAST_IN)[index // 8]
        await trials.set_period(period)
        in_packet = bool(index & 1)
        first_cycle = not index & 2
        label = (f"trial {index} (rst_n {'in a packet' if in_packet else 'idle'}, in_clk {period} ps,"
                 f" {'first cycle' if first_cycle else 'later'})")
        await trials.run(label, ["node"], in_packet, first_cycle)
        assert await net.read_ok(MIDDLE, REG_SCAN_CTRL) == sm.SCAN_CTRL_RESET, f"{label}: SCAN_CTRL kept"
    assert trials.first_cycles == 8


@cocotb.test()
async def test_overlapping_resets(dut):
    """Both resets of node 1 held together and released in either order, within the integration rule."""
    net, trials = await setup_async(dut, 79)
    orders = [(["in", "node"], "in"), (["in", "node"], "node"), (["node", "in"], "in"), (["node", "in"], "node")]
    index = 0
    for turn, period in enumerate((SLOW_IN, FAST_IN)):
        await trials.set_period(period)
        for number, (kinds, release_first) in enumerate(orders):
            for in_packet in (False, True):
                first_cycle = (turn + number + in_packet) % 2 == 0
                label = (f"trial {index} ({' then '.join(kinds)} asserted, {release_first} released first,"
                         f" {'in a packet' if in_packet else 'idle'}, in_clk {period} ps,"
                         f" {'first cycle' if first_cycle else 'later'})")
                await trials.run(label, kinds, in_packet, first_cycle, release_first=release_first)
                index += 1
    assert trials.first_cycles == 8


@cocotb.test()
async def test_short_reset_pulses(dut):
    """One-cycle pulses of sn_in_rst_n and of rst_n, which the handshake stretches."""
    net, trials = await setup_async(dut, 80)
    for index in range(16):
        period = (SLOW_IN, FAST_IN)[index // 8]
        await trials.set_period(period)
        kind = ("in", "node")[index & 1]
        in_packet = bool(index & 2)
        first_cycle = not index & 4
        label = (f"trial {index} (one-cycle {kind} reset {'in a packet' if in_packet else 'idle'},"
                 f" in_clk {period} ps, {'first cycle' if first_cycle else 'later'})")
        await trials.run(label, [kind], in_packet, first_cycle, pulse=(1, 1))
