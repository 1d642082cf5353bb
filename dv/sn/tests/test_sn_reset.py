# =============================================================================
# test_sn_reset.py : resets of one node and of one bridge side under traffic
# =============================================================================

import random

import cocotb

import sn_model as sm
from sn_env import NODE_IDS, SnNetwork
from sn_model import (
    MODE_UNLOAD, REG_MARCH0, REG_SCAN_CTRL, REG_SCAN_PACKETS, REG_STATUS, STATUS_OVERFLOW, STATUS_TAKEN,
    read_packet, scan_ctrl_word, write_packet,
)

SN_CONFIGS = {
    "*": ["default", "w8", "w32"],
    "test_bridge_reset_alone": ["async"],
    "test_node_reset_with_bridge": ["async"],
    "test_bridge_overflow": ["async"],
}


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


async def registers_of(net, node_id):
    return [await net.read_ok(node_id, reg) for reg in (marker_register(net), REG_SCAN_CTRL)]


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

def occurrences(net, words, since):
    """How often a packet's words left the tail as one packet after tail index since."""
    packets = net.split_packets(net.tail[since:])
    header = net.node_params[0].header_words
    data = net.node_params[0].data_words
    return sum(1 for p in packets if len(p) == len(words) and p[:header + data] == words[:header + data])


async def bridge_reset_trial(net, rng, trial, reset, in_packet):
    """One reset with a cut or no packet, a packet at once, and one well after it."""
    params = net.node_params[0]
    reg = marker_register(net)
    head, middle, tail = NODE_IDS
    head_state = await net.read_ok(head, reg)
    await net.write_ok(middle, reg, marker_value(net, rng))
    middle_state = await net.read_ok(middle, reg)
    # three different headers, so a word that leaves twice cannot pass for a later packet
    first = write_packet(params, tail, REG_MARCH0, marker_value(net, rng))
    since = len(net.tail)
    if in_packet:
        stream = cocotb.start_soon(net.send_stream(net.items(first) + [(0, 0, 0)] * 4, drain=False))
        await net.tx_cycles(rng.randint(1, len(first) - 1))
    await reset(net, rng)
    if in_packet:
        await stream

    # a packet in the first tester cycle after the reset, then one well after it
    second = write_packet(params, tail, REG_MARCH0 + 1, marker_value(net, rng))
    await net.send_stream(net.items(second), drain=False)
    await net.tx_cycles(40)
    third = write_packet(params, tail, REG_MARCH0 + 2, marker_value(net, rng))
    await net.send_stream(net.items(third))
    await net.settle_all()
    net.check()

    label = f"trial {trial} ({'in a packet' if in_packet else 'idle'})"
    assert occurrences(net, first, since) <= 1, f"{label}: the packet around the reset left the tail twice"
    assert occurrences(net, second, since) <= 1, f"{label}: the packet after the reset left the tail twice"
    assert occurrences(net, third, since) == 1, f"{label}: the later packet did not leave the tail once"
    value = sm.join_words(first[params.header_words:params.header_words + params.data_words], params.bus_width)
    commits = [c for c in net.node(tail).commits if c[1] == REG_MARCH0 and c[2] == value]
    assert len(commits) == occurrences(net, first, since), (
        f"{label}: the tail committed {len(commits)} times a packet that left it {occurrences(net, first, since)}"
        f" times: sent {[hex(w) for w in first]}")
    assert await net.read_ok(head, reg) == head_state, f"{label}: node {head} lost its state"
    net.dut._log.info("%s: packets carried out around the reset %d, %d, %d", label,
                      occurrences(net, first, since), occurrences(net, second, since), occurrences(net, third, since))
    return middle_state


async def bridge_reset(net, rng):
    await net.tx_cycles(1)
    net.drive_sn_in_rst_n(0)
    await net.tx_cycles(rng.randint(1, 4))
    net.drive_sn_in_rst_n(1)


async def node_reset(net, rng):
    await pulse_reset(net, NODE_IDS[1], rng.randint(1, 4))


@cocotb.test()
async def test_bridge_reset_alone(dut):
    """sn_in_rst_n alone, in a packet and idle: nothing replayed, the clk side keeps its state."""
    net = await setup(dut, 75)
    rng = random.Random(75)
    reg = marker_register(net)
    middle = NODE_IDS[1]
    for trial in range(12):
        state = await bridge_reset_trial(net, rng, trial, bridge_reset, trial % 2 == 0)
        assert await net.read_ok(middle, reg) == state, f"trial {trial}: the clk side lost its state"
        status = await net.read_ok(middle, REG_STATUS)
        assert not status & (sm.STATUS_BUSY | STATUS_OVERFLOW), f"trial {trial}: STATUS 0x{status:x}"
        # no packet is replayed: nothing more leaves the tail
        count = len(net.tail)
        await net.cycles(60)
        assert len(net.tail) == count, f"trial {trial}: words left the tail with the tester idle"
    net.check()


@cocotb.test()
async def test_node_reset_with_bridge(dut):
    """rst_n of the asynchronous node alone, in a packet and idle: its registers reset, nothing replayed."""
    net = await setup(dut, 76)
    rng = random.Random(76)
    reg = marker_register(net)
    middle = NODE_IDS[1]
    for trial in range(12):
        await bridge_reset_trial(net, rng, trial, node_reset, trial % 2 == 0)
        reset_value = sm.MARCH_C_MINUS[3] if reg != REG_SCAN_CTRL else sm.SCAN_CTRL_RESET
        assert await net.read_ok(middle, reg) == reset_value, f"trial {trial}: node {middle} kept a register"
        count = len(net.tail)
        await net.cycles(60)
        assert len(net.tail) == count, f"trial {trial}: words left the tail with the tester idle"
    net.check()


@cocotb.test()
async def test_bridge_overflow(dut):
    """Words paced to the clk rate pass; back to back from a faster input clock they overflow."""
    net = SnNetwork(dut, seed=77)
    await net.start(in_clk_period_ps=1600)
    rng = random.Random(77)
    params = net.node_params[0]
    middle, tail = NODE_IDS[1], NODE_IDS[2]
    # every header differs, so the words after an overflow match one packet only
    targets = [(node_id, REG_MARCH0 + k) for node_id in (tail, 33, 60) for k in range(4)]

    # one word every two input cycles is slower than clk, so nothing may drop
    items = []
    for node_id, target in targets:
        items += net.items(write_packet(params, node_id, target, marker_value(net, rng)), [1] * 8)
    output = await net.send_stream(items)
    net.check()
    assert len(net.split_packets(output)) == len(targets), "a packet was lost at a legal pacing"
    status = await net.read_ok(middle, REG_STATUS)
    assert not status & STATUS_OVERFLOW, f"overflow at a legal pacing, STATUS 0x{status:x}"

    # back to back at twice the clk rate
    net.bridge.allow_overflow = True
    values = {}
    items = []
    for node_id, target in targets:
        values[(node_id, target)] = marker_value(net, rng)
        items += net.items(write_packet(params, node_id, target, values[(node_id, target)]))
    start = net.ports[1].edges[-1]
    await net.send_stream(items)
    net.check()
    assert net.bridge.overflows, "the model saw no words dropped at twice the clk rate"
    status = await net.read_ok(middle, REG_STATUS)
    assert status & STATUS_OVERFLOW, f"no overflow flagged at twice the clk rate, STATUS 0x{status:x}"

    # a packet cut by the overflow commits nowhere downstream, a complete one commits once
    passed = [p for p in packets_left(net, 1, start)]
    length = len(write_packet(params, tail, REG_MARCH0, 0))
    for k in range(4):
        words = write_packet(params, tail, REG_MARCH0 + k, values[(tail, REG_MARCH0 + k)])
        complete = any(p[:length - 1] == words[:length - 1] and len(p) == length for p in passed)
        seen = await net.read_ok(tail, REG_MARCH0 + k)
        if complete:
            assert seen == values[(tail, REG_MARCH0 + k)], f"MARCH{k}: a complete packet did not commit"
        else:
            assert seen != values[(tail, REG_MARCH0 + k)], f"MARCH{k}: a dropped packet committed"
    await net.write_ok(middle, REG_STATUS, STATUS_OVERFLOW)
    status = await net.read_ok(middle, REG_STATUS)
    assert not status & STATUS_OVERFLOW, "OVERFLOW not cleared by writing one"
    net.check()
