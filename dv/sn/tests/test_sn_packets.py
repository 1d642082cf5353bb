# =============================================================================
# test_sn_packets.py : control packets, framing and short packets
# =============================================================================

import random

import cocotb

import sn_model as sm
from sn_env import NODE_IDS, SnNetwork
from sn_model import (
    BROADCAST, CMD_ABORT, CMD_APPLY, CMD_BIST_START, MODE_COMPARE, MODE_UNLOAD, REG_COMMAND, REG_CONFIG, REG_ID,
    REG_MARCH0, REG_MBIST_CTRL, REG_REPAIR_COLS0, REG_REPAIR_ROWS0, REG_SCAN_CTRL, REG_SCAN_PACKETS, REG_STATUS,
    STATUS_BUSY, TYPE_READ, TYPE_RESERVED, TYPE_WRITE, encode_header, header_words, read_packet, scan_ctrl_word,
    write_packet,
)

SN_CONFIGS = {
    "*": ["default", "w8", "w32"],
    "test_write_read_each_node": ["default", "w8", "w32", "async"],
    "test_short_write_every_position": ["default", "w8", "w32", "async"],
    "test_random_control_traffic": ["default", "w8", "w32", "async"],
}


# =============================================================================
# Helpers
# =============================================================================

async def setup(dut, **kwargs):
    net = SnNetwork(dut, seed=kwargs.pop("seed", None))
    await net.start(**kwargs)
    return net


def rw_registers(net):
    """Writable registers whose writes need no BIST, with a value generator each."""
    params = net.node_params[0]
    registers = []
    if params.num_channels:
        registers.append(REG_SCAN_CTRL)
    if params.num_mems:
        registers += [REG_MBIST_CTRL, REG_MARCH0, REG_MARCH0 + 1, REG_MARCH0 + 2, REG_MARCH0 + 3]
        for mem in range(params.num_mems):
            registers += [REG_REPAIR_ROWS0 + 2 * mem, REG_REPAIR_COLS0 + 2 * mem]
    return registers


def legal_value(net, reg, rng):
    """A random value that the register takes while the node is idle."""
    params = net.node_params[0]
    if reg == REG_SCAN_CTRL:
        mode = rng.randint(0, 1)
        words = rng.randint(1, 63)
        length = sm.slice_length(params.num_channels, mode)
        while words * params.bus_width < length:
            words = rng.randint(1, 63)
        offset = rng.randint(0, words * params.bus_width - length)
        return scan_ctrl_word(0, mode, rng.randint(1, 6), words, offset) | rng.getrandbits(10) << 22
    if REG_MARCH0 <= reg < REG_MARCH0 + 4:
        value = rng.getrandbits(32)
        for half in range(2):
            if (value >> (16 * half + 12)) & 7 == 7:
                value &= ~(1 << (16 * half + 12))
        return value
    if reg >= REG_REPAIR_ROWS0 and (reg - REG_REPAIR_ROWS0) % 2:
        value = 0
        for col in range(4):
            value |= rng.getrandbits(1) << (8 * col + 7) | rng.randrange(params.mem_data_width) << (8 * col)
            value |= rng.getrandbits(1) << (8 * col + 6)
        return value
    return rng.getrandbits(32)


async def read_all(net, node_id, registers):
    return {reg: await net.read_ok(node_id, reg) for reg in registers}


def expect_equal(seen, expected, what):
    assert seen == expected, f"{what}: 0x{seen:x}, expected 0x{expected:x}"


# =============================================================================
# WRITE, READ and broadcast
# =============================================================================

@cocotb.test()
async def test_write_read_each_node(dut):
    net = await setup(dut, seed=11)
    rng = random.Random(11)
    for node_id in NODE_IDS:
        value = await net.read_ok(node_id, REG_ID)
        expect_equal(value, sm.ID_VALUE, f"node {node_id} ID")
        value = await net.read_ok(node_id, REG_CONFIG)
        expect_equal(value, net.node_params[net.index(node_id)].config_value(), f"node {node_id} CONFIG")
        value = await net.read_ok(node_id, REG_SCAN_CTRL)
        expect_equal(value, sm.SCAN_CTRL_RESET, f"node {node_id} SCAN_CTRL reset")
        for k in range(4):
            value = await net.read_ok(node_id, REG_MARCH0 + k)
            expect_equal(value, sm.MARCH_C_MINUS[k], f"node {node_id} MARCH{k} reset")
        value = await net.read_ok(node_id, REG_MBIST_CTRL)
        expect_equal(value, (1 << net.num_mems) - 1, f"node {node_id} MBIST_CTRL reset")

    written = {}
    for node_id in NODE_IDS:
        for reg in rw_registers(net):
            value = legal_value(net, reg, rng)
            await net.write_ok(node_id, reg, value)
            written[(node_id, reg)] = value
    for (node_id, reg), value in written.items():
        seen = await net.read_ok(node_id, reg)
        expected, _, _ = net.node(node_id).read_reg(reg)
        expect_equal(seen, expected, f"node {node_id} register 0x{reg:02x} after writing 0x{value:x}")
    net.check()


@cocotb.test()
async def test_broadcast_write(dut):
    net = await setup(dut, seed=12)
    rng = random.Random(12)
    for reg in rw_registers(net):
        value = legal_value(net, reg, rng)
        taken, refused = await net.broadcast_write(reg, value)
        assert taken and not refused, f"broadcast of 0x{value:x} to 0x{reg:02x}: taken {taken} refused {refused}"
        for node_id in NODE_IDS:
            seen = await net.read_ok(node_id, reg)
            expected, _, _ = net.node(node_id).read_reg(reg)
            expect_equal(seen, expected, f"node {node_id} register 0x{reg:02x} after the broadcast")

    # one node refuses, so the broadcast returns both bits
    params = net.node_params[0]
    config = scan_ctrl_word(0, MODE_UNLOAD, 2, -(-params.num_channels // params.bus_width), 0)
    await net.write_ok(NODE_IDS[2], REG_SCAN_CTRL, config | sm.SCAN_ENABLE)
    for node_id in NODE_IDS[:2]:
        await net.write_ok(node_id, REG_SCAN_CTRL, config)
    taken, refused = await net.broadcast_write(REG_SCAN_CTRL, config | sm.SCAN_ENABLE)
    assert taken and refused, f"mixed broadcast: taken {taken} refused {refused}, both expected"
    for node_id in NODE_IDS:
        status = await net.read_ok(node_id, REG_STATUS)
        assert status & sm.STATUS_SCAN_READY, f"node {node_id} not scanning after the mixed broadcast"
    taken, refused = await net.broadcast_write(REG_SCAN_CTRL, config)
    assert taken and not refused, "broadcast disable refused"
    for node_id in NODE_IDS:
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & (STATUS_BUSY | sm.STATUS_SCAN_READY), f"node {node_id} still busy, 0x{status:x}"
    net.check()


@cocotb.test()
async def test_missing_node_and_broadcast_read(dut):
    net = await setup(dut, seed=13)
    rng = random.Random(13)
    params = net.node_params[0]
    missing = [n for n in range(63) if n not in NODE_IDS]
    for node_id in rng.sample(missing, 4) + [0, 62]:
        value, taken, refused = await net.read(node_id, REG_ID)
        assert not taken and not refused, f"READ to missing node {node_id}: taken {taken} refused {refused}"
        expect_equal(value, 0, f"READ to missing node {node_id} data")
        taken, refused = await net.write(node_id, REG_SCAN_CTRL, 0)
        assert not taken and not refused, f"WRITE to missing node {node_id}: taken {taken} refused {refused}"

    # a broadcast READ passes with its filler data and status bits untouched
    for _ in range(4):
        filler = rng.getrandbits(32)
        status = rng.getrandbits(params.bus_width) & ~3
        words = read_packet(params, BROADCAST, rng.choice([REG_ID, REG_STATUS, REG_SCAN_CTRL]), filler, status)
        output = await net.send_packet(words)
        assert output == words, f"broadcast READ changed: {[hex(w) for w in output]} from {[hex(w) for w in words]}"

    # upper status bits of a taken READ pass unchanged
    status = rng.getrandbits(params.bus_width) & ~3
    words = read_packet(params, NODE_IDS[1], REG_ID, 0, status)
    output = await net.send_packet(words)
    expect_equal(output[-1], status | sm.STATUS_TAKEN, "status word of a taken READ")
    net.check()


@cocotb.test()
async def test_read_after_write(dut):
    net = await setup(dut, seed=14)
    rng = random.Random(14)
    params = net.node_params[0]
    registers = rw_registers(net)
    for _ in range(24):
        node_id = rng.choice(NODE_IDS)
        reg = rng.choice(registers)
        value = legal_value(net, reg, rng)
        # the READ follows the WRITE with no idle word between them
        words = write_packet(params, node_id, reg, value) + read_packet(params, node_id, reg)
        sops = [1] + [0] * (len(words) // 2 - 1) + [1] + [0] * (len(words) // 2 - 1)
        output = await net.send_stream(net.items(words, sops=sops))
        net.check()
        data = [d for _, _, d in output]
        half = len(words) // 2
        read_value = sm.join_words(data[half + params.header_words:half + params.header_words + params.data_words],
                                   params.bus_width)
        expected, _, _ = net.node(node_id).read_reg(reg)
        expect_equal(read_value, expected, f"node {node_id} READ right after WRITE of 0x{value:x} to 0x{reg:02x}")
        assert data[half - 1] & 3 == sm.STATUS_TAKEN and data[-1] & 3 == sm.STATUS_TAKEN, "status words"


@cocotb.test()
async def test_reserved_bits(dut):
    """Upper status bits and, at W = 32, the header's upper half pass unchanged and change nothing."""
    net = await setup(dut, seed=21)
    rng = random.Random(21)
    params = net.node_params[0]
    registers = rw_registers(net)
    for _ in range(16):
        node_id = rng.choice(NODE_IDS + (BROADCAST,))
        reg = rng.choice(registers)
        value = legal_value(net, reg, rng)
        reserved = rng.getrandbits(16) if params.bus_width == 32 else 0
        status = rng.getrandbits(params.bus_width) & ~3
        header = header_words(params, encode_header(TYPE_WRITE, node_id, reg), reserved)
        words = header + sm.split_word(value, 32, params.bus_width) + [status]
        output = await net.send_packet(words)
        net.check()
        assert output[:-1] == words[:-1], "a WRITE's header or data changed on its way"
        expect_equal(output[-1], status | sm.STATUS_TAKEN, "status word of a taken WRITE")
        reader = node_id if node_id != BROADCAST else rng.choice(NODE_IDS)
        header = header_words(params, encode_header(TYPE_READ, reader, reg), reserved)
        words = header + [0] * params.data_words + [status]
        output = await net.send_packet(words)
        net.check()
        seen = sm.join_words(output[params.header_words:-1], params.bus_width)
        expected, _, _ = net.node(reader).read_reg(reg)
        expect_equal(seen, expected, f"READ of 0x{reg:02x} with reserved header bits 0x{reserved:x}")
        expect_equal(output[0], words[0], "READ header")


# =============================================================================
# Refusals
# =============================================================================

@cocotb.test()
async def test_refusals(dut):
    net = await setup(dut, seed=15)
    rng = random.Random(15)
    params = net.node_params[0]
    channels = params.num_channels
    width = params.bus_width

    async def refused_write(node_id, reg, value, what):
        before = await net.read_ok(node_id, reg) if params.mapped(reg) and reg != REG_COMMAND else None
        taken, refused = await net.write(node_id, reg, value)
        assert taken and refused, f"node {node_id} {what}: taken {taken} refused {refused}, refusal expected"
        if before is not None and reg != REG_STATUS:
            after = await net.read_ok(node_id, reg)
            expect_equal(after, before, f"node {node_id} {what} changed the register")

    # unmapped addresses
    unmapped = [reg for reg in range(sm.REG_LIMIT) if not params.mapped(reg)]
    for reg in [0x14, 0x17, REG_REPAIR_ROWS0 + 2 * params.num_mems, 0x7F] + rng.sample(unmapped, 6):
        node_id = rng.choice(NODE_IDS)
        value, taken, refused = await net.read(node_id, reg)
        assert taken and refused and value == 0, f"READ of unmapped 0x{reg:02x}: 0x{value:x} {taken} {refused}"
        await refused_write(node_id, reg, rng.getrandbits(32), f"write of unmapped 0x{reg:02x}")

    # read-only registers
    for reg in [sm.REG_ID, REG_CONFIG, sm.REG_SCAN_PACKETS, sm.REG_SCAN_FAILS, sm.REG_SCAN_FIRST_FAIL,
                sm.REG_SCAN_FAIL_CHANNELS, sm.REG_MBIST_RESULT, sm.REG_MBIST_FIRST, sm.REG_MBIST_FIRST_BITS0,
                sm.REG_MBIST_FIRST_BITS1, sm.REG_MBIST_FAILS0, sm.REG_MBIST_FAILS1]:
        await refused_write(rng.choice(NODE_IDS), reg, rng.getrandbits(32) | 1, f"write of read-only 0x{reg:02x}")

    # SCAN_CTRL while disabled
    node_id = NODE_IDS[1]
    for settle in (0, 7):
        await refused_write(node_id, REG_SCAN_CTRL, scan_ctrl_word(0, 0, settle, 4, 0), f"SETTLE {settle}")
        await refused_write(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, 0, settle, 4, 0), f"SETTLE {settle}, enable")
    await refused_write(node_id, REG_SCAN_CTRL, scan_ctrl_word(0, 0, 2, 0, 0), "PACKET_WORDS 0")
    for mode in (MODE_UNLOAD, MODE_COMPARE):
        length = sm.slice_length(channels, mode)
        words = -(-length // width) + rng.randint(0, 2)
        limit = words * width - length
        await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(0, mode, 3, words, limit))
        await refused_write(node_id, REG_SCAN_CTRL, scan_ctrl_word(0, mode, 3, words, limit + 1),
                            f"mode {mode} slice one bit past the payload")
        await refused_write(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, mode, 3, words, limit + 1 + rng.randrange(64)),
                            f"mode {mode} enable with the slice past the payload")

    # SCAN_CTRL while enabled: only the disable is taken, and it changes only ENABLE
    config = scan_ctrl_word(1, MODE_UNLOAD, 4, -(-channels // width) + 1, 1)
    await net.write_ok(node_id, REG_SCAN_CTRL, config)
    await refused_write(node_id, REG_SCAN_CTRL, config, "second enable")
    await refused_write(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, 8, 0), "reconfigure while enabled")
    taken, refused = await net.write(node_id, REG_SCAN_CTRL, scan_ctrl_word(0, MODE_COMPARE, 6, 9, 3))
    assert taken and not refused, "disable refused"
    expect_equal(await net.read_ok(node_id, REG_SCAN_CTRL), config & ~sm.SCAN_ENABLE, "SCAN_CTRL after disable")

    # COMMAND with no bit or more than one, and with nothing to abort
    for value in (0, CMD_BIST_START | CMD_ABORT, CMD_ABORT | CMD_APPLY, CMD_BIST_START | CMD_APPLY, 7, 1 << 3):
        await refused_write(rng.choice(NODE_IDS), REG_COMMAND, value, f"COMMAND 0x{value:x}")
    await refused_write(rng.choice(NODE_IDS), REG_COMMAND, CMD_ABORT, "ABORT with nothing active")

    if params.num_mems:
        # BIST_START with SELECT zero, then with an empty first element
        node_id = NODE_IDS[0]
        await net.write_ok(node_id, REG_MBIST_CTRL, 0)
        await refused_write(node_id, REG_COMMAND, CMD_BIST_START, "BIST_START with SELECT zero")
        await net.write_ok(node_id, REG_MBIST_CTRL, (1 << params.num_mems) - 1)
        await net.write_ok(node_id, REG_MARCH0, sm.MARCH_C_MINUS[0] & 0xFFFF0000)
        await refused_write(node_id, REG_COMMAND, CMD_BIST_START, "BIST_START with an empty program")
        await net.write_ok(node_id, REG_MARCH0, sm.MARCH_C_MINUS[0])

        # MARCH with an operation count of 7
        for half in range(2):
            value = sm.MARCH_C_MINUS[1] | 7 << (16 * half + 12)
            await refused_write(NODE_IDS[2], REG_MARCH0 + 1, value, f"MARCH1 count 7 in half {half}")

        # an enabled spare column past the data width, when six bits can name one
        for col in range(params.spare_cols if params.mem_data_width < 64 else 0):
            value = (0x80 | params.mem_data_width + rng.randrange(64 - params.mem_data_width)) << (8 * col)
            await refused_write(NODE_IDS[1], REG_REPAIR_COLS0, value, f"spare column {col} index past DW")
            value = (params.mem_data_width + rng.randrange(64 - params.mem_data_width)) << (8 * col)
            await net.write_ok(NODE_IDS[1], REG_REPAIR_COLS0, value)

        # starts while the scan host holds the core
        node_id = NODE_IDS[2]
        await net.write_ok(node_id, REG_SCAN_CTRL, config)
        await refused_write(node_id, REG_COMMAND, CMD_BIST_START, "BIST_START while scanning")
        await refused_write(node_id, REG_COMMAND, CMD_APPLY, "APPLY while scanning")
        await net.write_ok(node_id, REG_COMMAND, CMD_ABORT)
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & STATUS_BUSY, f"node {node_id} busy after ABORT of the scan host, 0x{status:x}"
    net.check()


# =============================================================================
# Framing
# =============================================================================

@cocotb.test()
async def test_reserved_type_and_trailing_words(dut):
    net = await setup(dut, seed=16)
    rng = random.Random(16)
    params = net.node_params[0]
    registers = rw_registers(net)
    for node_id in NODE_IDS:
        await net.write_ok(node_id, REG_SCAN_CTRL, legal_value(net, REG_SCAN_CTRL, rng))
    before = {n: await read_all(net, n, registers) for n in NODE_IDS}

    for _ in range(12):
        node_id = rng.choice(list(NODE_IDS) + [BROADCAST])
        reg = rng.choice(registers)
        # reserved type, shaped like a WRITE
        words = header_words(params, encode_header(TYPE_RESERVED, node_id, reg))
        words += [rng.getrandbits(params.bus_width) for _ in range(params.data_words)] + [0]
        output = await net.send_packet(words, rng.randint(0, 2))
        assert output == words, f"reserved packet changed: {[hex(w) for w in output]}"

        # words after a READ's end look like another packet, but carry no sop
        words = read_packet(params, node_id, reg)
        trailing = write_packet(params, node_id, reg, rng.getrandbits(32))
        sops = [1] + [0] * (len(words) + len(trailing) - 1)
        output = await net.send_stream(net.items(words + trailing, sops=sops))
        data = [d for _, _, d in output]
        assert data[len(words):] == trailing, f"trailing words changed: {[hex(w) for w in data[len(words):]]}"
    net.check()

    after = {n: await read_all(net, n, registers) for n in NODE_IDS}
    assert after == before, "a reserved packet or trailing words changed a register"


@cocotb.test()
async def test_pacing_and_idle_words(dut):
    net = await setup(dut, seed=17)
    rng = random.Random(17)
    registers = rw_registers(net)
    for _ in range(40):
        node_id = rng.choice(NODE_IDS)
        reg = rng.choice(registers + [REG_ID, REG_STATUS])
        pace = rng.choice([1, 2, 5, [0, 7, 0, 3, 1, 0, 9]])
        if rng.random() < 0.5 and reg in registers:
            await net.write_ok(node_id, reg, legal_value(net, reg, rng), pace=pace)
        value, taken, refused = await net.read(node_id, reg, pace=pace)
        expected, _, _ = net.node(node_id).read_reg(reg)
        assert taken and not refused, f"paced READ of 0x{reg:02x} not taken"
        expect_equal(value, expected, f"paced READ of 0x{reg:02x} at node {node_id}")
    net.check()


# =============================================================================
# Short packets (S1)
# =============================================================================

@cocotb.test()
async def test_short_write_every_position(dut):
    """A WRITE cut by a new start of packet at each word commits nowhere."""
    net = await setup(dut, seed=18)
    rng = random.Random(18)
    params = net.node_params[0]
    reg = REG_MARCH0 + 3 if params.num_mems else REG_SCAN_CTRL
    for target in list(NODE_IDS) + [BROADCAST]:
        length = len(write_packet(params, target, reg, 0))
        for cut in range(1, length):
            value = legal_value(net, reg, rng)
            words = write_packet(params, target, reg, value)[:cut]
            # the cutting packet is a READ of the same register at the same node
            reader = target if target != BROADCAST else rng.choice(NODE_IDS)
            expected, _, _ = net.node(reader).read_reg(reg)
            read_words = read_packet(params, reader, reg)
            gaps = [rng.randint(0, 2) for _ in words] + [rng.randint(0, 2)] + [0] * (len(read_words) - 1)
            sops = [1] + [0] * (cut - 1) + [1] + [0] * (len(read_words) - 1)
            output = await net.send_stream(net.items(words + read_words, gaps, sops))
            net.check()
            data = [d for _, _, d in output]
            assert len(data) == len(words) + len(read_words), f"cut at {cut}: {len(data)} words left the tail"
            seen = sm.join_words(data[cut + params.header_words:cut + params.header_words + params.data_words],
                                 params.bus_width)
            expect_equal(seen, expected, f"WRITE to {target} cut after {cut} words, READ at node {reader}")
            for node_id in NODE_IDS:
                commits = [c for c in net.node(node_id).commits if c[2] == value]
                assert not commits, f"model committed a cut WRITE at node {node_id}"


@cocotb.test()
async def test_short_scan_every_position(dut):
    """A SCAN packet cut at each word shifts and counts in no node."""
    net = await setup(dut, seed=19)
    rng = random.Random(19)
    params = net.node_params[0]
    width = params.bus_width
    channels = params.num_channels
    packet_words = -(-channels // width) + 2
    offsets = [0, packet_words * width - channels, rng.randrange(packet_words * width - channels + 1)]
    for node_id, offset in zip(NODE_IDS, offsets):
        await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, packet_words, offset))
    header = params.header_words
    for cut in range(1, header + packet_words):
        pulses = [sum(p.core_clk) for p in net.ports]
        counts = [await net.read_ok(n, REG_SCAN_PACKETS) for n in NODE_IDS]
        words = net.scan_words(rng.getrandbits(packet_words * width), capture=rng.random() < 0.5)[:cut]
        items = net.items(words, [0] + [rng.randint(0, 1) for _ in words[1:]]) + [(0, 0, 0)] * rng.randint(0, 3)
        # a full packet then follows, keeping the spacing
        payload = rng.getrandbits(packet_words * width)
        items += net.items(net.scan_words(payload)) + [(0, 0, 0)] * 8
        output = await net.send_stream(items)
        net.check()
        packets = net.split_packets(output)
        assert len(packets) == 2 and len(packets[0]) == cut, f"cut at {cut}: tail packets {packets}"
        for index, node_id in enumerate(NODE_IDS):
            count = await net.read_ok(node_id, REG_SCAN_PACKETS)
            expect_equal(count, counts[index] + 1, f"cut at {cut}: node {node_id} SCAN_PACKETS")
        shifted = [sum(p.core_clk) - pulses[k] for k, p in enumerate(net.ports)]
        assert shifted == [1, 1, 1], f"cut at {cut}: core_clk pulses per node {shifted}, one each expected"
    for node_id in NODE_IDS:
        await net.write_ok(node_id, REG_SCAN_CTRL, 0)


# =============================================================================
# Random traffic
# =============================================================================

@cocotb.test()
async def test_random_control_traffic(dut):
    net = await setup(dut, seed=20)
    rng = random.Random(20)
    params = net.node_params[0]
    registers = rw_registers(net)
    targets = list(NODE_IDS) + [BROADCAST, 0, 33]
    for _ in range(60):
        items = []
        for _ in range(rng.randint(1, 5)):
            kind = rng.choice([TYPE_WRITE, TYPE_WRITE, TYPE_READ, TYPE_READ, TYPE_RESERVED])
            node_id = rng.choice(targets)
            reg = rng.choice(registers + [REG_ID, REG_CONFIG, REG_STATUS, rng.randrange(sm.REG_LIMIT)])
            if kind == TYPE_WRITE:
                value = legal_value(net, reg, rng) if rng.random() < 0.8 else rng.getrandbits(32)
                if reg == REG_SCAN_CTRL:
                    value &= ~sm.SCAN_ENABLE
                if reg == REG_COMMAND:
                    value = rng.choice([0, CMD_ABORT, 3, 5, 6, 7, 8])
                words = write_packet(params, node_id, reg, value)
            elif kind == TYPE_READ:
                words = read_packet(params, node_id, reg)
            else:
                words = header_words(params, encode_header(TYPE_RESERVED, node_id, reg))
                words += [rng.getrandbits(params.bus_width) for _ in range(rng.randint(0, 4))]
            if rng.random() < 0.15:
                words = words[:rng.randint(1, len(words))]
            if rng.random() < 0.15:
                words = words + [rng.getrandbits(params.bus_width) for _ in range(rng.randint(1, 3))]
            gaps = [rng.choice([0, 0, 0, 1, 3]) for _ in words]
            items += net.items(words, gaps)
        await net.send_stream(items)
        net.check()
    for node_id in NODE_IDS:
        for reg in registers:
            seen = await net.read_ok(node_id, reg)
            expected, _, _ = net.node(node_id).read_reg(reg)
            expect_equal(seen, expected, f"node {node_id} register 0x{reg:02x} after random traffic")
