# =============================================================================
# test_sn_scan.py : scan host slices, unload, compare, timing and spacing
# =============================================================================

import copy
import random

import cocotb

import sn_model as sm
from mlb_core_model import CoreModel
from sn_env import NODE_IDS, SnNetwork
from sn_model import (
    MODE_COMPARE, MODE_UNLOAD, REG_SCAN_CTRL, REG_SCAN_FAIL_CHANNELS, REG_SCAN_FAILS, REG_SCAN_FIRST_FAIL,
    REG_SCAN_PACKETS, REG_STATUS, STATUS_BUSY, STATUS_OVERRUN, STATUS_SCAN_FAIL, STATUS_SCAN_READY, ChainCore,
    scan_ctrl_word, slice_length,
)

SN_CONFIGS = {
    "*": ["default", "w8", "w32"],
    "test_spacing_review_case": ["default"],
    "test_unload_lbist_core": ["default", "w8", "w32", "async"],
    "test_random_scan_streams": ["default", "w8", "w32", "async"],
}


# =============================================================================
# Helpers
# =============================================================================

async def setup(dut, seed, **kwargs):
    net = SnNetwork(dut, seed=seed)
    await net.start(**kwargs)
    return net


async def configure(net, packet_words, slices):
    """slices: node_id -> (mode, settle, offset); other nodes stay disabled."""
    await disable_all(net)
    for node_id in NODE_IDS:
        if node_id in slices:
            mode, settle, offset = slices[node_id]
            await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, mode, settle, packet_words, offset))
        else:
            await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(0, MODE_UNLOAD, 2, packet_words, 0))
    for node_id in slices:
        status = await net.read_ok(node_id, REG_STATUS)
        assert status & STATUS_SCAN_READY and status & STATUS_BUSY, f"node {node_id} not ready, STATUS 0x{status:x}"


async def disable_all(net):
    for node_id in NODE_IDS:
        if net.node(node_id).scan_enabled:
            await net.write_ok(node_id, REG_SCAN_CTRL, net.node(node_id).scan_ctrl & ~sm.SCAN_ENABLE)


def bits_at(payload, offset, count):
    return (payload >> offset) & ((1 << count) - 1)


def place(payload, offset, count, value):
    mask = ((1 << count) - 1) << offset
    return (payload & ~mask) | ((value << offset) & mask)


def reference_cores(net):
    """Cores of the test's own, from the state in which the entry stopped them.

    Node 0's core ran free before the entry, so its state comes from the
    network's model, which followed every free-running pulse.
    """
    cores = [CoreModel(copy.copy(net.core_config), reset=True)]
    cores[0].set_cells(net.cores[0].model.value, net.cores[0].model.known)
    for node in net.nodes[1:]:
        core = ChainCore(net.num_channels, net.params["CHAIN_LENGTH"])
        core.rows = list(node.core.rows)
        cores.append(core)
    return cores


def core_tails(core):
    if isinstance(core, CoreModel):
        value, known = core.scan_out()
        assert known == core.row_mask, "reference core has unknown tails"
        return value
    return core.tails()


def core_step(core, scan_in, capture, func_in):
    core.shift(scan_in)
    if capture:
        if isinstance(core, CoreModel):
            core.clock(func_in)
            core.clock(func_in)
        else:
            core.capture_pair(func_in)


def min_gap(net, node_id, capture):
    """Idle cycles after a packet for the node's next slice to arrive exactly at its limit."""
    node = net.node(node_id)
    first_word = node.slice_offset // net.width
    spacing = (sm.SPACING_CAPTURE + node.settle_cycles) if capture else sm.SPACING_SHIFT
    return spacing - (net.node_params[0].header_words + first_word + 1)


# =============================================================================
# Entry and exit
# =============================================================================

@cocotb.test()
async def test_scan_entry_exit(dut):
    net = await setup(dut, 31)
    rng = random.Random(31)
    channels = net.num_channels
    words = -(-channels // net.width) + 1
    for round_index in range(3):
        node_id = NODE_IDS[round_index]
        config = scan_ctrl_word(1, MODE_UNLOAD, rng.randint(1, 6), words, rng.randrange(net.width))
        await net.write_ok(node_id, REG_SCAN_CTRL, config)
        index = net.index(node_id)
        assert net.ports[index].scan_mode[-1] and net.ports[index].scan_en[-1], "scan_mode or scan enable low"
        status = await net.read_ok(node_id, REG_STATUS)
        assert status & (STATUS_SCAN_READY | STATUS_BUSY) == STATUS_SCAN_READY | STATUS_BUSY, f"STATUS 0x{status:x}"
        for other in NODE_IDS:
            if other != node_id:
                status = await net.read_ok(other, REG_STATUS)
                assert not status & (STATUS_BUSY | STATUS_SCAN_READY), f"node {other} disturbed, 0x{status:x}"
        for _ in range(3):
            await net.scan(rng.getrandbits(words * net.width))
        expected = 3
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == expected, "SCAN_PACKETS after three packets"
        await net.write_ok(node_id, REG_SCAN_CTRL, config & ~sm.SCAN_ENABLE)
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & (STATUS_SCAN_READY | STATUS_BUSY), f"node {node_id} STATUS 0x{status:x} after exit"
        assert not net.ports[index].scan_mode[-1], "scan_mode high after exit"
        # counters hold after exit and clear on the next enable
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == expected, "SCAN_PACKETS lost at exit"
        await net.write_ok(node_id, REG_SCAN_CTRL, config)
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == 0, "SCAN_PACKETS not cleared by enable"
        await net.write_ok(node_id, REG_SCAN_CTRL, config & ~sm.SCAN_ENABLE)
    net.check()


async def slice_after_enable(net, rng, node_id, config, gap):
    """Enable, then one SCAN packet gap idle cycles later; returns (distance, outcome)."""
    params = net.node_params[0]
    node = net.node(node_id)
    words = (config >> sm.PACKET_WORDS_LSB) & sm.PACKET_WORDS_MASK
    events = len(node.events)
    items = net.items(sm.write_packet(params, node_id, REG_SCAN_CTRL, config)) + [(0, 0, 0)] * gap
    payload = rng.getrandbits(words * net.width)
    items += net.items(net.scan_words(payload)) + [(0, 0, 0)] * 8
    output = await net.send_stream(items)
    await net.settle_all()
    net.check()
    decisions = [e for e in node.events[events:] if e[0] == "slice"]
    assert len(decisions) == 1, f"slice decisions {decisions}"
    _, edge, state, ready_edge = decisions[0]
    distance = edge - ready_edge if ready_edge is not None else -99
    status = await net.read_ok(node_id, REG_STATUS)
    count = await net.read_ok(node_id, REG_SCAN_PACKETS)
    returned = sm.join_words([d for _, _, d in output][-words:], net.width)
    label = f"node {node_id}: slice {distance} edges after SCAN_READY rose"
    if distance <= 0:
        assert status & (STATUS_OVERRUN | STATUS_SCAN_FAIL) == STATUS_OVERRUN | STATUS_SCAN_FAIL, (
            f"{label}: no overrun, STATUS 0x{status:x}")
        assert not status & STATUS_SCAN_READY and count == 0, f"{label}: host still taking slices"
        assert returned == payload, f"{label}: an overrunning slice was changed"
    else:
        assert count == 1 and not status & STATUS_OVERRUN, f"{label}: slice not taken, STATUS 0x{status:x}"
    return distance, state


@cocotb.test()
async def test_stream_through_entry_and_exit(dut):
    """A slice that meets the entry overruns, and a slice after the disable passes unchanged."""
    net = await setup(dut, 41)
    rng = random.Random(41)
    params = net.node_params[0]
    channels = net.num_channels
    words = -(-channels // net.width) + 1
    header = params.header_words
    outcomes = {}
    for node_id in NODE_IDS:
        net.set_delays(node_id, quiesce=(rng.randint(0, 4), rng.randint(0, 4)))
        config = scan_ctrl_word(1, MODE_UNLOAD, 2, words, rng.randint(0, words * net.width - channels))
        # a first packet well after the entry gives the distance per idle cycle, then the boundary
        base = 24
        distance, _ = await slice_after_enable(net, rng, node_id, config, base)
        outcomes[(node_id, distance)] = "take"
        for target in (0, 1, -1, 2):
            gap = base - distance + target
            if gap < 0:
                continue
            await net.write_ok(node_id, REG_SCAN_CTRL, 0)
            seen, state = await slice_after_enable(net, rng, node_id, config, gap)
            assert seen == target, f"node {node_id}: slice at distance {seen}, aimed at {target}"
            outcomes[(node_id, seen)] = state

        # inline disable: the packets after it pass unchanged
        count = await net.read_ok(node_id, REG_SCAN_PACKETS)
        items = net.items(sm.write_packet(params, node_id, REG_SCAN_CTRL, 0))
        payloads = [rng.getrandbits(words * net.width) for _ in range(3)]
        for payload in payloads:
            items += net.items(net.scan_words(payload)) + [(0, 0, 0)] * 4
        output = await net.send_stream(items)
        await net.settle_all()
        net.check()
        packets = net.split_packets(output)
        for number, payload in enumerate(payloads):
            assert sm.join_words(packets[1 + number][header:], net.width) == payload, "slice taken after disable"
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == count, "SCAN_PACKETS moved after the disable"
    dut._log.info("slice outcomes by node and distance from SCAN_READY: %s", outcomes)
    boundary = {d for (_, d) in outcomes}
    assert {0, 1} <= boundary, f"the sweep missed the SCAN_READY boundary: {outcomes}"


@cocotb.test()
async def test_overrun_in_quiesce_wait(dut):
    """A packet sent with the enabling write completes before quiesce_ack and overruns."""
    net = await setup(dut, 43)
    rng = random.Random(43)
    params = net.node_params[0]
    words = 2
    config = scan_ctrl_word(1, MODE_UNLOAD, 2, words, 0)
    for node_id in NODE_IDS:
        node = net.node(node_id)
        ports = net.ports[net.index(node_id)]
        net.set_delays(node_id, quiesce=(20, 3))
        events = len(node.events)

        # enabling write and, at once, one SCAN packet
        payload = rng.getrandbits(words * net.width)
        items = net.items(sm.write_packet(params, node_id, REG_SCAN_CTRL, config))
        items += net.items(net.scan_words(payload, packet_words=words)) + [(0, 0, 0)] * 8
        output = await net.send_stream(items)
        await net.settle_all()
        net.check()
        overruns = [edge for kind, edge, *_ in node.events[events:] if kind == "overrun"]
        assert len(overruns) == 1, f"node {node_id}: overrun events {node.events[events:]}"
        assert not ports.quiesce_ack[ports.at(overruns[0])], f"node {node_id}: packet ended after quiesce_ack"
        returned = sm.join_words([d for _, _, d in output][-words:], net.width)
        assert returned == payload, f"node {node_id}: the overrunning slice was changed"

        # the entry ends, and the host takes no later slice
        status = await net.read_ok(node_id, REG_STATUS)
        assert status & (STATUS_OVERRUN | STATUS_SCAN_FAIL) == STATUS_OVERRUN | STATUS_SCAN_FAIL, (
            f"node {node_id}: no overrun, STATUS 0x{status:x}")
        assert not status & STATUS_SCAN_READY, f"node {node_id}: SCAN_READY after an overrun, STATUS 0x{status:x}"
        payloads = [rng.getrandbits(words * net.width) for _ in range(3)]
        items = []
        for later in payloads:
            items += net.items(net.scan_words(later, packet_words=words)) + [(0, 0, 0)] * 8
        packets = net.split_packets(await net.send_stream(items))
        await net.settle_all()
        net.check()
        assert len(packets) == len(payloads), f"node {node_id}: {len(packets)} packets left the tail"
        for later, packet in zip(payloads, packets):
            assert sm.join_words(packet[params.header_words:], net.width) == later, (
                f"node {node_id}: a slice after the overrun was changed")
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == 0, f"node {node_id}: slices taken after the overrun"

        await net.write_ok(node_id, REG_SCAN_CTRL, config & ~sm.SCAN_ENABLE)
        net.set_delays(node_id, quiesce=(3, 3))
    net.check()


# =============================================================================
# Unload and compare
# =============================================================================

@cocotb.test()
async def test_unload_lbist_core(dut):
    """Every node unloads its own core while the stream shifts all three."""
    net = await setup(dut, 32)
    rng = random.Random(32)
    channels = net.num_channels
    width = net.width
    words = -(-3 * channels // width) + 1
    spare = words * width - 3 * channels
    offsets = [rng.randint(0, spare)]
    offsets.append(offsets[0] + channels + rng.randint(0, spare - offsets[0]))
    offsets.append(offsets[1] + channels + rng.randint(0, spare - (offsets[1] - channels)))
    slices = {n: (MODE_UNLOAD, rng.randint(1, 6), offsets[k]) for k, n in enumerate(NODE_IDS)}
    # the core runs on a nonzero input until the entry stops it
    func_in = rng.getrandbits(2 * net.params["CORE_WIDTH"]) | 1
    net.set_func_in(func_in)
    await net.cycles(rng.randint(5, 40))
    await configure(net, words, slices)
    cores = reference_cores(net)
    assert net.cores[0].model.value, "the core stopped in its reset state, so the first unloads prove little"
    dut._log.info("node 0 core cells at the entry: 0x%x", net.cores[0].model.value)
    packets = 4 * net.params["CHAIN_LENGTH"] + 6
    for index in range(packets):
        payload = rng.getrandbits(words * width)
        capture = rng.random() < 0.4
        scan_in = [bits_at(payload, o, channels) for o in offsets]
        expected = [core_tails(core) for core in cores]
        returned = await net.scan(payload, capture=capture, idle_after=net.spacing_idle(capture) + rng.randint(0, 2))
        for k, node_id in enumerate(NODE_IDS):
            seen = bits_at(returned, offsets[k], channels)
            assert seen == expected[k], (f"packet {index}: node {node_id} unload 0x{seen:x}, reference core 0x"
                                         f"{expected[k]:x}")
            core_step(cores[k], scan_in[k], capture, func_in)
        untouched = payload
        for offset in offsets:
            untouched = place(untouched, offset, channels, 0)
            returned = place(returned, offset, channels, 0)
        assert returned == untouched, f"packet {index}: bits outside the slices changed"
    for node_id in NODE_IDS:
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == packets, f"node {node_id} SCAN_PACKETS"
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & (STATUS_SCAN_FAIL | STATUS_OVERRUN), f"node {node_id} STATUS 0x{status:x}"
    await disable_all(net)
    net.check()


async def compare_run(net, rng, fault, packets):
    """COMPARE at node 0 against a good reference core; returns the expected record."""
    channels = net.num_channels
    width = net.width
    length = 3 * channels
    words = -(-length // width)
    offset = rng.randint(0, words * width - length)
    await configure(net, words, {NODE_IDS[0]: (MODE_COMPARE, rng.randint(1, 6), offset)})
    func_in = rng.getrandbits(2 * net.params["CORE_WIDTH"])
    net.set_func_in(func_in)
    good = reference_cores(net)[0]
    faulty_config = copy.copy(good.core)
    faulty_config.fault = fault
    faulty = CoreModel(faulty_config)
    faulty.set_cells(good.value, good.known)
    net.set_fault(fault)
    mask = (1 << channels) - 1
    fails, first, first_channels = 0, None, 0
    for index in range(packets):
        scan_in = rng.getrandbits(channels)
        care = mask if rng.random() < 0.7 else rng.getrandbits(channels)
        expected = core_tails(good)
        failing = care & (core_tails(faulty) ^ expected)
        if failing:
            fails += 1
            if first is None:
                first, first_channels = index, failing
        payload = rng.getrandbits(words * width)
        payload = place(payload, offset, length, scan_in | expected << channels | care << (2 * channels))
        capture = rng.random() < 0.5
        returned = await net.scan(payload, capture=capture)
        assert returned == payload, f"packet {index}: a COMPARE slice changed on its way"
        core_step(good, scan_in, capture, func_in)
        core_step(faulty, scan_in, capture, func_in)
    net.set_fault(None)
    return fails, first, first_channels


async def check_compare(net, packets, fails, first, first_channels):
    node_id = NODE_IDS[0]
    status = await net.read_ok(node_id, REG_STATUS)
    assert bool(status & STATUS_SCAN_FAIL) == bool(fails), f"STATUS 0x{status:x}, {fails} failing packets expected"
    assert not status & STATUS_OVERRUN, "overrun in a paced stream"
    assert await net.read_ok(node_id, REG_SCAN_PACKETS) == packets, "SCAN_PACKETS"
    seen = await net.read_ok(node_id, REG_SCAN_FAILS)
    assert seen == fails, f"SCAN_FAILS {seen}, reference {fails}"
    seen = await net.read_ok(node_id, REG_SCAN_FIRST_FAIL)
    assert seen == (first or 0), f"SCAN_FIRST_FAIL {seen}, reference {first}"
    seen = await net.read_ok(node_id, REG_SCAN_FAIL_CHANNELS)
    assert seen == first_channels, f"SCAN_FAIL_CHANNELS 0x{seen:x}, reference 0x{first_channels:x}"


@cocotb.test()
async def test_compare_clean(dut):
    net = await setup(dut, 33)
    rng = random.Random(33)
    packets = 3 * net.params["CHAIN_LENGTH"] + 8
    fails, first, channels = await compare_run(net, rng, None, packets)
    assert fails == 0, "the reference says a clean core fails"
    await check_compare(net, packets, fails, first, channels)
    await disable_all(net)
    net.check()


@cocotb.test()
async def test_compare_fault(dut):
    net = await setup(dut, 34)
    rng = random.Random(34)
    packets = 3 * net.params["CHAIN_LENGTH"] + 8
    # a stuck-at on the accumulator's low cell, which every capture loads
    layout = sm.MacCore(copy.copy(net.core_config)).model.layout
    chain, cell = layout.position(layout.acc_lsb + 1)
    fails, first, channels = await compare_run(net, rng, (chain, cell, 1), packets)
    assert fails > 0, "the planted fault is never seen, so the test proves nothing"
    await check_compare(net, packets, fails, first, channels)
    await disable_all(net)

    # the counts survive the exit and clear on the next enable
    seen = await net.read_ok(NODE_IDS[0], REG_SCAN_FAILS)
    assert seen == fails, "SCAN_FAILS lost at exit"
    net.check()


# =============================================================================
# Slice placement
# =============================================================================

@cocotb.test()
async def test_slice_offsets(dut):
    """Slices at every bit of a word and across word boundaries, both modes."""
    net = await setup(dut, 35)
    rng = random.Random(35)
    channels = net.num_channels
    width = net.width
    cases = [(MODE_UNLOAD, offset) for offset in range(width)]
    cases += [(MODE_UNLOAD, width * k - 1) for k in range(2, 4)]
    cases += [(MODE_COMPARE, rng.randrange(2 * width)) for _ in range(3)]
    for mode, offset in cases:
        length = slice_length(channels, mode)
        words = -(-(offset + length) // width) + rng.randint(0, 1)
        node_id = rng.choice(NODE_IDS)
        await configure(net, words, {node_id: (mode, 2, offset)})
        index = net.index(node_id)
        reference = reference_cores(net)[index]
        for _ in range(3):
            payload = rng.getrandbits(words * width)
            if mode == MODE_COMPARE:
                # expect the reference tails with every care bit set, so a clean stream passes
                expected = core_tails(reference)
                payload = place(payload, offset + channels, 2 * channels, expected | ((1 << channels) - 1) << channels)
            scan_in = bits_at(payload, offset, channels)
            returned = await net.scan(payload)
            if mode == MODE_UNLOAD:
                seen = bits_at(returned, offset, channels)
                assert seen == core_tails(reference), f"node {node_id} offset {offset}: unload 0x{seen:x}"
                assert place(returned, offset, channels, 0) == place(payload, offset, channels, 0), "other bits"
            else:
                assert returned == payload, f"node {node_id} offset {offset}: COMPARE slice changed"
            core_step(reference, scan_in, False, 0)
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == 3, f"offset {offset}: SCAN_PACKETS"
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & STATUS_SCAN_FAIL, f"offset {offset}: fail flagged on a clean stream, 0x{status:x}"
        await disable_all(net)
    net.check()


# =============================================================================
# Pulse timing at the ports
# =============================================================================

def check_pulses(net, node_id, records, end_edge):
    """The datasheet's pulse timing for each taken slice of one node."""
    index = net.index(node_id)
    ports = net.ports[index]

    def sample(values, edge):
        return values[ports.at(edge)]

    for number, record in enumerate(records):
        last = record.last
        settle = record.settle
        label = f"node {node_id} packet {number} (L = edge {last}, capture {record.capture}, SETTLE {settle})"
        assert sample(ports.scan_in, last) == record.scan_in, f"{label}: core_scan_in not loaded at edge L"
        if number and records[number - 1].last < last - 1:
            assert sample(ports.scan_in, last - 1) == records[number - 1].scan_in, f"{label}: core_scan_in early"
        assert sample(ports.core_clk, last + 1), f"{label}: no shift pulse at edge L + 1"
        assert sample(ports.scan_en, last), f"{label}: scan enable low for the shift pulse"
        assert not sample(ports.core_clk, last), f"{label}: pulse at edge L"
        following = records[number + 1].last if number + 1 < len(records) else end_edge
        pulses = [e for e in range(last + 2, following + 1) if sample(ports.core_clk, e)]
        if not record.capture:
            assert not pulses, f"{label}: extra pulses at edges {pulses}"
            assert all(sample(ports.scan_en, e) for e in range(last, following + 1)), f"{label}: scan enable fell"
            continue
        expected = [last + 2 + settle, last + 3 + settle]
        assert pulses == expected, f"{label}: pulses at {pulses}, expected launch and capture at {expected}"
        assert sample(ports.scan_en, last + 1), f"{label}: scan enable fell before edge L + 2"
        low = [e for e in range(last + 2, last + 4 + settle) if sample(ports.scan_en, e)]
        assert not low, f"{label}: scan enable high at edges {low} between L + 2 and the capture"
        assert sample(ports.scan_en, last + 4 + settle), f"{label}: scan enable not back at edge L + 4 + SETTLE"


@cocotb.test()
async def test_pulse_timing(dut):
    net = await setup(dut, 36)
    rng = random.Random(36)
    channels = net.num_channels
    width = net.width
    words = -(-channels // width) + 1
    for settle in range(1, 7):
        offsets = [rng.randint(0, words * width - channels) for _ in NODE_IDS]
        await configure(net, words, {n: (MODE_UNLOAD, settle, offsets[k]) for k, n in enumerate(NODE_IDS)})
        starts = [len(net.node(n).slices) for n in NODE_IDS]
        captures = [rng.random() < 0.5 for _ in range(8)] + [True, False]
        gaps = [net.spacing_idle(c) + rng.randint(0, 3) for c in captures]
        await net.scan_stream([rng.getrandbits(words * width) for _ in captures], captures, gaps)
        await net.cycles(4)
        for k, node_id in enumerate(NODE_IDS):
            records = net.node(node_id).slices[starts[k]:]
            assert len(records) == len(captures), f"node {node_id}: {len(records)} slices taken"
            check_pulses(net, node_id, records, net.ports[net.index(node_id)].edges[-1])
        await disable_all(net)
    net.check()


# =============================================================================
# Spacing rule and overrun (S5)
# =============================================================================

async def spacing_case(net, rng, node_id, words, offset, capture, settle=2):
    """Largest slice at the given offset: a stream at the limit, then one cycle early."""
    channels = net.num_channels
    width = net.width
    index = net.index(node_id)
    await configure(net, words, {node_id: (MODE_UNLOAD, settle, offset)})
    gap = min_gap(net, node_id, capture)
    assert gap >= 1, f"slice at word {offset // width} cannot arrive one cycle early, the case proves nothing"
    reference = reference_cores(net)[index]
    func_in = net.nodes[index].func_in

    # at the limit
    payloads = [rng.getrandbits(words * width) for _ in range(6)]
    output = await net.scan_stream(payloads, [capture] * 6, [gap] * 6)
    packets = net.split_packets(output)
    header = net.node_params[0].header_words
    for number, payload in enumerate(payloads):
        returned = sm.join_words(packets[number][header:], width)
        seen = bits_at(returned, offset, channels)
        expected = core_tails(reference)
        assert seen == expected, f"packet {number} at the limit: unload 0x{seen:x}, reference 0x{expected:x}"
        core_step(reference, bits_at(payload, offset, channels), capture, func_in)
    status = await net.read_ok(node_id, REG_STATUS)
    assert not status & (STATUS_OVERRUN | STATUS_SCAN_FAIL), f"overrun at the limit, STATUS 0x{status:x}"
    assert await net.read_ok(node_id, REG_SCAN_PACKETS) == 6, "SCAN_PACKETS at the limit"

    # one cycle early: the second packet overruns, the host stops
    pulses = sum(net.ports[index].core_clk)
    payloads = [rng.getrandbits(words * width) for _ in range(4)]
    output = await net.scan_stream(payloads, [capture] * 4, [gap - 1, 12 + gap, 12 + gap, 12 + gap])
    packets = net.split_packets(output)
    returned = sm.join_words(packets[0][header:], width)
    assert bits_at(returned, offset, channels) == core_tails(reference), "packet before the overrun"
    core_step(reference, bits_at(payloads[0], offset, channels), capture, func_in)
    for number in range(1, 4):
        returned = sm.join_words(packets[number][header:], width)
        assert returned == payloads[number], f"packet {number} after the overrun was changed"
    new_pulses = sum(net.ports[index].core_clk) - pulses
    expected_pulses = 3 if capture else 1
    assert new_pulses == expected_pulses, f"{new_pulses} core_clk pulses, only the first packet's expected"
    status = await net.read_ok(node_id, REG_STATUS)
    expected_bits = STATUS_OVERRUN | STATUS_SCAN_FAIL
    assert status & expected_bits == expected_bits, f"overrun not flagged, STATUS 0x{status:x}"
    assert not status & STATUS_SCAN_READY, f"SCAN_READY still high after an overrun, STATUS 0x{status:x}"
    assert await net.read_ok(node_id, REG_SCAN_PACKETS) == 7, "SCAN_PACKETS after the overrun"
    await disable_all(net)


@cocotb.test()
async def test_spacing_limit_and_overrun(dut):
    net = await setup(dut, 37)
    rng = random.Random(37)
    channels = net.num_channels
    width = net.width
    for capture in (False, True):
        # the shortest payload that holds every channel, with the slice at its end
        words = -(-channels // width)
        offset = words * width - channels
        for node_id in NODE_IDS:
            await spacing_case(net, rng, node_id, words, offset, capture, settle=rng.randint(1, 6))
    net.check()


@cocotb.test()
async def test_spacing_review_case(dut):
    """Bus width 16, 32 channels, three payload words, slice offset 8 and at the end."""
    net = await setup(dut, 38)
    rng = random.Random(38)
    assert net.width == 16 and net.num_channels == 32, "the review case needs W = 16 and 32 channels"
    for offset in (8, 16):
        for capture in (False, True):
            if min_gap_for(net, offset, capture) < 1:
                continue
            await spacing_case(net, rng, NODE_IDS[0], 3, offset, capture)
    net.check()


def min_gap_for(net, offset, capture, settle=2):
    spacing = (sm.SPACING_CAPTURE + settle) if capture else sm.SPACING_SHIFT
    return spacing - (net.node_params[0].header_words + offset // net.width + 1)


@cocotb.test()
async def test_overrun_in_short_packet(dut):
    """An early slice in a packet that is cut leaves no trace."""
    net = await setup(dut, 39)
    rng = random.Random(39)
    channels = net.num_channels
    width = net.width
    words = -(-channels // width) + 1
    node_id = NODE_IDS[1]
    await configure(net, words, {node_id: (MODE_UNLOAD, 3, 0)})
    index = net.index(node_id)
    header = net.node_params[0].header_words
    for capture in (False, True):
        first = net.items(net.scan_words(rng.getrandbits(words * width), capture))
        # the next packet starts at once, so its slice is early, and is cut before its end
        cut = net.items(net.scan_words(rng.getrandbits(words * width)))[:header + words - 1]
        pulses = sum(net.ports[index].core_clk)
        count = await net.read_ok(node_id, REG_SCAN_PACKETS)
        await net.send_stream(first + cut + [(0, 0, 0)] * 16)
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & (STATUS_OVERRUN | STATUS_SCAN_FAIL), f"cut overrun left a trace, STATUS 0x{status:x}"
        assert status & STATUS_SCAN_READY, "host stopped by a cut overrun"
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == count + 1, "SCAN_PACKETS"
        assert sum(net.ports[index].core_clk) - pulses == (3 if capture else 1), "pulses of the cut packet"
        await net.scan(rng.getrandbits(words * width))
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == count + 2, "host stopped after a cut overrun"
    await disable_all(net)
    net.check()


# =============================================================================
# Random streams
# =============================================================================

@cocotb.test()
async def test_random_scan_streams(dut):
    net = await setup(dut, 40)
    rng = random.Random(40)
    channels = net.num_channels
    width = net.width
    for _ in range(4):
        words = rng.randint(-(-3 * channels // width), -(-3 * channels // width) + 3)
        slices = {}
        for node_id in NODE_IDS:
            if rng.random() < 0.8:
                mode = rng.choice([MODE_UNLOAD, MODE_COMPARE])
                offset = rng.randint(0, words * width - slice_length(channels, mode))
                slices[node_id] = (mode, rng.randint(1, 6), offset)
        await configure(net, words, slices)
        net.set_func_in(rng.getrandbits(2 * net.params["CORE_WIDTH"]))
        count = rng.randint(6, 20)
        captures = [rng.random() < 0.3 for _ in range(count)]
        gaps = [net.spacing_idle(c) + rng.choice([0, 0, 1, 4]) for c in captures]
        nodes = [rng.choice([0, 63, rng.randrange(64)] + list(NODE_IDS)) for _ in range(count)]
        await net.scan_stream([rng.getrandbits(words * width) for _ in range(count)], captures, gaps, nodes=nodes)
        for node_id in slices:
            node = net.node(node_id)
            assert await net.read_ok(node_id, REG_SCAN_PACKETS) == node.scan_packets, f"node {node_id} count"
            assert await net.read_ok(node_id, REG_SCAN_FAILS) == node.scan_fails, f"node {node_id} fails"
        await disable_all(net)
    net.check()
