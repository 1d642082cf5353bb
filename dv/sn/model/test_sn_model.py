# =============================================================================
# test_sn_model.py : self-checks of the scan network node model
# =============================================================================

import random
import re
import sys
from pathlib import Path

import pytest

MODEL_DIR = Path(__file__).resolve().parent
HEADER = MODEL_DIR.parents[2] / "sw" / "mlb_sn_regs.h"
sys.path.insert(0, str(MODEL_DIR))

import sn_model as sm  # noqa: E402
from sn_model import (  # noqa: E402
    BROADCAST, MODE_COMPARE, MODE_UNLOAD, REG_COMMAND, REG_CONFIG, REG_ID, REG_MARCH0, REG_MBIST_CTRL,
    REG_REPAIR_COLS0, REG_REPAIR_ROWS0, REG_SCAN_CTRL, REG_SCAN_FAILS, REG_SCAN_PACKETS, REG_STATUS, ChainCore,
    SnChain, SnParams, packet_items, read_packet, scan_ctrl_word, scan_packet, write_packet,
)

NODE_IDS = (5, 17, 42)


def chain(width=16, channels=8, length=3, **kwargs):
    params = SnParams(bus_width=width, num_channels=channels, **kwargs)
    network = SnChain([params] * 3, NODE_IDS, [ChainCore(channels, length) for _ in NODE_IDS])
    network.power_up()
    return network, params


def send(network, words, gaps=None):
    return network.run(packet_items(words, gaps))


def status_of(output):
    return output[-1][1] & 3


def enter_scan(network, node_id, config):
    params = network.nodes[0].params
    output = send(network, write_packet(params, node_id, REG_SCAN_CTRL, config))
    assert status_of(output) == sm.STATUS_TAKEN
    node = network.node(node_id)
    node.entry_done(network.edge)


# =============================================================================
# Packet format
# =============================================================================

@pytest.mark.parametrize("width, header, total", [(8, 2, 7), (16, 1, 4), (32, 1, 3)])
def test_packet_lengths(width, header, total):
    params = SnParams(bus_width=width)
    assert params.header_words == header
    assert len(write_packet(params, 5, 3, 0)) == total
    assert len(read_packet(params, 5, 3)) == total
    assert len(scan_packet(params, 0, 9)) == header + 9


def test_header_layout():
    # TYPE 15:14, NODE 13:8, CAPTURE 7, REG 6:0
    assert sm.encode_header(sm.TYPE_WRITE, 42, 0x19) == 0b01_101010_0_0011001
    assert sm.encode_header(sm.TYPE_SCAN, 63, 0, 1) == 0xFF80
    fields = sm.decode_header(0xAB5A)
    assert fields == dict(kind=2, node=0x2B, capture=0, reg=0x5A)


def test_word_order_least_significant_first():
    params = SnParams(bus_width=8)
    words = write_packet(params, 17, 0x04, 0x11223344)
    header = sm.encode_header(sm.TYPE_WRITE, 17, 0x04)
    assert words == [header & 0xFF, header >> 8, 0x44, 0x33, 0x22, 0x11, 0]
    params = SnParams(bus_width=32)
    assert write_packet(params, 17, 0x04, 0x11223344) == [header, 0x11223344, 0]


def test_payload_bit_positions():
    # payload bit p is bit p mod W of payload word p div W
    for width in (8, 16, 32):
        rng = random.Random(width)
        bits = rng.getrandbits(5 * width)
        words = sm.payload_words(bits, width, 5)
        for p in range(5 * width):
            assert (words[p // width] >> (p % width)) & 1 == (bits >> p) & 1


# =============================================================================
# Registers
# =============================================================================

def test_reset_values_and_config():
    network, params = chain(16, 8, mem_addr_width=10)
    node = network.node(17)
    assert node.read_reg(REG_ID)[0] == 0x00534E10
    assert node.read_reg(REG_SCAN_CTRL)[0] == 0x00000088
    assert [node.read_reg(REG_MARCH0 + k)[0] for k in range(4)] == [0x200C1002, 0xA00C2009, 0x1000A009, 0]
    assert node.read_reg(REG_MBIST_CTRL)[0] == 0x3
    # BUS 1, N 8, two memories, AW 10, DW 32, latency 1, two spares of each kind
    expected = 1 | 8 << 3 | 2 << 9 | 10 << 12 | 32 << 16 | 2 << 24 | 2 << 26
    assert node.read_reg(REG_CONFIG)[0] == expected == 0x0A20A441


def test_id_fields_from_header():
    defines = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+MLB_SN_(ID_\w+)\s+(0x[0-9A-Fa-f]+|\d+)\s*$", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    value = sm.ID_VALUE
    assert defines["ID_VALUE"] == value
    assert (value & defines["ID_BLOCK_MASK"]) >> defines["ID_BLOCK_SHIFT"] == defines["ID_BLOCK"] == 0x534E
    assert (value & defines["ID_MAJOR_MASK"]) >> defines["ID_MAJOR_SHIFT"] == 1
    assert (value & defines["ID_MINOR_MASK"]) >> defines["ID_MINOR_SHIFT"] == 0
    fields = defines["ID_BLOCK_MASK"] | defines["ID_MAJOR_MASK"] | defines["ID_MINOR_MASK"]
    assert value & ~fields == 0


def test_unmapped_and_read_only():
    network, params = chain(16, 8, num_mems=1)
    node = network.node(5)
    for reg in (0x14, 0x17, 0x1A, 0x1B, 0x7F):
        assert node.read_reg(reg) == (0, True, 0)
        assert node.write_reg(reg, 1)
    for reg in (REG_ID, REG_CONFIG, 0x05, 0x06, 0x07, 0x08, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F):
        assert node.write_reg(reg, 0xFFFFFFFF)
    assert node.read_reg(REG_COMMAND)[0] == 0
    no_scan = SnChain([SnParams(num_channels=0)], [5])
    assert not no_scan.nodes[0].params.mapped(REG_SCAN_CTRL)


def test_scan_ctrl_rules():
    network, params = chain(16, 8)
    node = network.node(42)
    node.phase = sm.IDLE
    assert node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(0, MODE_UNLOAD, 0, 4, 0))
    assert node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(0, MODE_UNLOAD, 7, 4, 0))
    assert node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(0, MODE_UNLOAD, 2, 0, 0))
    # UNLOAD needs 8 bits, COMPARE 24, in one 16-bit word
    assert not node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(0, MODE_UNLOAD, 2, 1, 8))
    assert node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(0, MODE_UNLOAD, 2, 1, 9))
    assert node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(0, MODE_COMPARE, 2, 1, 0))
    assert not node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(0, MODE_COMPARE, 2, 2, 8))
    # enabled: only a disable is taken, and it changes only ENABLE
    config = scan_ctrl_word(1, MODE_UNLOAD, 3, 2, 5)
    assert not node.write_reg(REG_SCAN_CTRL, config)
    assert node.phase == sm.ENTRY
    assert node.write_reg(REG_SCAN_CTRL, config)
    assert not node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(0, MODE_COMPARE, 6, 9, 1))
    assert node.read_reg(REG_SCAN_CTRL)[0] == config & ~1
    assert node.phase == sm.LEAVE
    # an enable while the entry is left is refused
    assert node.write_reg(REG_SCAN_CTRL, config)


def test_commands():
    network, params = chain(16, 8)
    node = network.node(5)
    node.phase = sm.IDLE
    for value in (0, 3, 5, 6, 7, 8):
        assert node.write_reg(REG_COMMAND, value), f"COMMAND 0x{value:x}"
    assert node.write_reg(REG_COMMAND, sm.CMD_ABORT)
    assert not node.write_reg(REG_MBIST_CTRL, 0)
    assert node.write_reg(REG_COMMAND, sm.CMD_BIST_START)
    assert not node.write_reg(REG_MBIST_CTRL, 0x3)
    assert not node.write_reg(REG_MARCH0, 0x200C0000)
    assert node.write_reg(REG_COMMAND, sm.CMD_BIST_START)
    assert not node.write_reg(REG_MARCH0, 0x200C1002)
    assert not node.write_reg(REG_COMMAND, sm.CMD_BIST_START)
    assert node.bist_active and node.busy
    # with the BIST active, its registers and the other starts are refused
    assert node.write_reg(REG_MARCH0, 0x200C1002)
    assert node.write_reg(REG_MBIST_CTRL, 1)
    assert node.write_reg(REG_REPAIR_ROWS0, 0)
    assert node.write_reg(REG_COMMAND, sm.CMD_APPLY)
    assert node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, 4, 0))


def test_abort_disables_scan_host_and_apply_copies():
    network, params = chain(16, 8)
    node = network.node(17)
    node.phase = sm.IDLE
    assert not node.write_reg(REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, 4, 0))
    assert not node.write_reg(REG_COMMAND, sm.CMD_ABORT)
    assert not node.scan_enabled and node.phase == sm.LEAVE
    node.settle()
    assert not node.write_reg(REG_REPAIR_ROWS0, 0x8005)
    assert node.active_rows[0] == 0
    assert not node.write_reg(REG_COMMAND, sm.CMD_APPLY)
    assert node.active_rows[0] == 0x8005 and node.phase == sm.APPLY


def test_stop_in_entry_leaves_without_core():
    network, params = chain(16, 8)
    node = network.node(5)
    node.reset_core_on_exit = True
    node.core.rows = [0x5A] * node.core.length
    rows = list(node.core.rows)
    config = scan_ctrl_word(1, MODE_UNLOAD, 2, 4, 0)
    send(network, write_packet(params, 5, REG_SCAN_CTRL, config))
    assert node.phase == sm.ENTRY
    send(network, write_packet(params, 5, REG_SCAN_CTRL, config & ~1))
    assert node.phase == sm.LEAVE and not node.scan_enabled
    # the core is neither taken nor reset, and the node stays busy until the ports settle
    node.entry_done(network.edge)
    assert node.phase == sm.LEAVE and node.core.rows == rows
    status = node.read_reg(REG_STATUS)[0]
    assert status & sm.STATUS_BUSY and not status & sm.STATUS_SCAN_READY
    output = send(network, write_packet(params, 5, REG_SCAN_CTRL, config))
    assert status_of(output) == sm.STATUS_TAKEN | sm.STATUS_REFUSED
    node.settle()
    assert node.phase == sm.IDLE
    output = send(network, write_packet(params, 5, REG_SCAN_CTRL, config))
    assert status_of(output) == sm.STATUS_TAKEN and node.phase == sm.ENTRY


def test_repair_and_march_rules():
    network, params = chain(16, 8, mem_addr_width=5, mem_data_width=16, spare_rows=1, spare_cols=2)
    node = network.node(42)
    assert node.write_reg(REG_MARCH0 + 2, 0x7000_0000)
    assert node.write_reg(REG_MARCH0 + 2, 0x0000_7000)
    assert not node.write_reg(REG_MARCH0 + 2, 0x6000_6000)
    # row 1 is absent, address bits at and above AW read zero
    assert not node.write_reg(REG_REPAIR_ROWS0, 0xFFFF_FFFF)
    assert node.read_reg(REG_REPAIR_ROWS0)[0] == 0x801F
    # an enabled column past DW is refused, a disabled one is taken
    assert node.write_reg(REG_REPAIR_COLS0, 0x0000_9000)
    assert not node.write_reg(REG_REPAIR_COLS0, 0x0000_1000)
    assert node.write_reg(REG_REPAIR_COLS0 + 4, 0)
    assert node.write_reg(REG_REPAIR_COLS0, 0x0000_0081, repair_shift=True)
    assert not node.write_reg(REG_REPAIR_COLS0, 0xFFFF_8F81)
    assert node.read_reg(REG_REPAIR_COLS0)[0] == 0x8F81


def test_status_w1c():
    network, params = chain(16, 8)
    node = network.node(5)
    node.phase = sm.IDLE
    node.sticky = sm.STATUS_W1C
    assert not node.write_reg(REG_STATUS, sm.STATUS_OVERRUN | sm.STATUS_BUSY | sm.STATUS_SCAN_READY)
    assert node.read_reg(REG_STATUS)[0] == sm.STATUS_W1C & ~sm.STATUS_OVERRUN
    assert not node.write_reg(REG_STATUS, 0)
    assert node.read_reg(REG_STATUS)[0] == sm.STATUS_W1C & ~sm.STATUS_OVERRUN


# =============================================================================
# Chain behaviour
# =============================================================================

@pytest.mark.parametrize("width", [8, 16, 32])
def test_write_read_and_broadcast(width):
    network, params = chain(width, 8)
    output = send(network, write_packet(params, 17, REG_MARCH0, 0x12345678))
    assert status_of(output) == sm.STATUS_TAKEN
    assert network.node(17).march[0] == 0x12345678
    assert network.node(5).march[0] == sm.MARCH_C_MINUS[0]
    output = send(network, read_packet(params, 17, REG_MARCH0))
    data = [w[1] for w in output]
    assert sm.join_words(data[params.header_words:-1], width) == 0x12345678
    assert status_of(output) == sm.STATUS_TAKEN
    # missing node and broadcast READ pass unchanged
    for node_id in (0, 33, BROADCAST):
        words = read_packet(params, node_id, REG_ID, 0xCAFEF00D, 0)
        assert [w[1] for w in send(network, words)] == words
    output = send(network, write_packet(params, BROADCAST, REG_MARCH0 + 1, 0x0BADBEEF))
    assert status_of(output) == sm.STATUS_TAKEN
    assert all(n.march[1] == 0x0BADBEEF for n in network.nodes)
    # one node refuses a broadcast
    network.node(42).phase = sm.SCAN
    network.node(42).scan_ctrl |= sm.SCAN_ENABLE
    output = send(network, write_packet(params, BROADCAST, REG_SCAN_CTRL, scan_ctrl_word(1, 0, 2, 4, 0)))
    assert status_of(output) == sm.STATUS_TAKEN | sm.STATUS_REFUSED


@pytest.mark.parametrize("width", [8, 16, 32])
def test_short_write_commits_nothing(width):
    network, params = chain(width, 8)
    words = write_packet(params, 42, REG_MARCH0, 0x55AA55AA)
    for cut in range(1, len(words)):
        items = packet_items(words[:cut]) + packet_items(read_packet(params, 42, REG_MARCH0))
        output = network.run(items)
        assert len(output) == cut + len(words)
        assert network.node(42).march[0] == sm.MARCH_C_MINUS[0]
        assert all(not n.commits for n in network.nodes)
    # words past the end are forwarded and ignored
    items = packet_items(words + write_packet(params, 42, REG_MARCH0, 0x1111))
    output = network.run(items)
    assert network.node(42).march[0] == 0x55AA55AA
    assert [w[1] for w in output][len(words):] == write_packet(params, 42, REG_MARCH0, 0x1111)


def test_reserved_type_ignored():
    network, params = chain(16, 8)
    words = [sm.encode_header(sm.TYPE_RESERVED, 17, REG_MARCH0), 1, 2, 0]
    assert [w[1] for w in send(network, words)] == words
    assert network.node(17).march[0] == sm.MARCH_C_MINUS[0]


def test_idle_words_inside_packets():
    network, params = chain(8, 8)
    words = write_packet(params, 5, REG_MARCH0, 0x01020304)
    output = send(network, words, [0, 3, 0, 1, 5, 2, 7])
    assert status_of(output) == sm.STATUS_TAKEN
    assert network.node(5).march[0] == 0x01020304


# =============================================================================
# Reset timing
# =============================================================================

def test_reset_synchronizer_timing():
    params = SnParams()
    network = SnChain([params], [5], [ChainCore(8, 2)])
    network.power_up()
    node = network.nodes[0]
    first = write_packet(params, 5, REG_MARCH0, 0xABCD)
    second = write_packet(params, 5, REG_MARCH0 + 1, 0x1234)
    # rst_n first sampled low at edge a: words at a and a + 1 still count, from a + 2 nothing
    start = network.edge + 1
    for offset, item in enumerate(packet_items(first + second)):
        level = 0 if offset >= 2 else 1
        output = network.step(start + offset, [level], *item)
        assert output[0][0] == (1 if offset < 4 else 0)
    assert node.commits[-1] == (start + 3, REG_MARCH0, 0xABCD, False)
    assert node.events[-1] == ("reset", start + 4)
    assert node.march[0] == sm.MARCH_C_MINUS[0]
    # rst_n high sampled first at edge e: the first word taken is at e + 2
    edge = network.edge + 1
    for offset in range(2):
        output = network.step(edge + offset, [1], 1, 1, second[0])
        assert output[0][0] == 0
    output = network.step(edge + 2, [1], 1, 1, second[0])
    assert output[0][:2] == (1, 1)
    assert node.events[-1] == ("release", edge + 2)
    for offset, word in enumerate(second[1:]):
        network.step(edge + 3 + offset, [1], 1, 0, word)
    assert node.march[1] == 0x1234


# =============================================================================
# Scan host
# =============================================================================

def reference_slices(payload, offset, channels):
    """Slice bits by walking the payload bit by bit."""
    bits = [(payload >> p) & 1 for p in range(offset, offset + channels)]
    return sum(b << k for k, b in enumerate(bits))


@pytest.mark.parametrize("width", [8, 16, 32])
def test_unload_at_every_offset(width):
    channels = 5
    rng = random.Random(width)
    for offset in range(0, 3 * width - channels + 1):
        network, params = chain(width, channels, length=2)
        enter_scan(network, 17, scan_ctrl_word(1, MODE_UNLOAD, 2, 3, offset))
        core = ChainCore(channels, 2)
        for _ in range(4):
            payload = rng.getrandbits(3 * width)
            out = network.run(packet_items(scan_packet(params, payload, 3)) + [(0, 0, 0)] * 6)
            returned = sm.join_words([w[1] for w in out][params.header_words:], width)
            assert reference_slices(returned, offset, channels) == core.tails()
            mask = ((1 << channels) - 1) << offset
            assert returned & ~mask == payload & ~mask
            core.shift(reference_slices(payload, offset, channels))
        assert network.node(17).scan_packets == 4


def test_compare_counts_and_first_fail():
    network, params = chain(16, 4, length=1)
    enter_scan(network, 5, scan_ctrl_word(1, MODE_COMPARE, 2, 1, 2))
    node = network.node(5)
    core = ChainCore(4, 1)
    plan = [(0x3, 0x0, 0xF), (0x5, 0x1, 0xF), (0x0, 0x5, 0x4), (0x9, 0x0, 0x1), (0x1, 0x0, 0xF)]
    expected_fails = []
    for scan_in, expected, care in plan:
        expected_fails.append(care & (core.tails() ^ expected))
        core.shift(scan_in)
        payload = (scan_in | expected << 4 | care << 8) << 2
        out = network.run(packet_items(scan_packet(params, payload, 1)) + [(0, 0, 0)] * 6)
        assert sm.join_words([w[1] for w in out][1:], 16) == payload
    failing = [k for k, f in enumerate(expected_fails) if f]
    assert failing, "the plan produces no failing packet"
    assert node.scan_fails == len(failing)
    assert node.scan_first_fail == failing[0]
    assert node.scan_fail_channels == expected_fails[failing[0]]
    assert node.read_reg(REG_STATUS)[0] & sm.STATUS_SCAN_FAIL
    assert failing == [1, 4] and expected_fails[1] == 0x2 and expected_fails[4] == 0x9
    assert node.read_reg(REG_SCAN_PACKETS)[0] == 5
    assert node.read_reg(REG_SCAN_FAILS)[0] == len(failing)


def test_counters_saturate():
    network, params = chain(16, 4, length=1)
    enter_scan(network, 5, scan_ctrl_word(1, MODE_COMPARE, 2, 1, 0))
    node = network.node(5)
    node.scan_packets = sm.PACKETS_MAX
    node.scan_fails = sm.FAILS_MAX
    payload = 0xF << 8 | 0xF << 4
    network.run(packet_items(scan_packet(params, payload, 1)) + [(0, 0, 0)] * 6)
    assert node.scan_packets == sm.PACKETS_MAX and node.scan_fails == sm.FAILS_MAX


@pytest.mark.parametrize("capture, settle", [(False, 2), (True, 1), (True, 6)])
def test_spacing_rule_and_overrun(capture, settle):
    network, params = chain(16, 8, length=2)
    enter_scan(network, 5, scan_ctrl_word(1, MODE_UNLOAD, settle, 1, 0))
    node = network.node(5)
    limit = (6 + settle) if capture else 4
    # header word then one payload word: the next slice comes H + 1 = 2 cycles after L plus the gap
    gap = limit - 2
    items = []
    for _ in range(3):
        items += packet_items(scan_packet(params, 0xFF, 1, capture)) + [(0, 0, 0)] * gap
    network.run(items)
    assert node.scan_packets == 3 and not node.sticky & sm.STATUS_OVERRUN
    lasts = [s.last for s in node.slices]
    assert [b - a for a, b in zip(lasts, lasts[1:])] == [limit, limit]
    items = packet_items(scan_packet(params, 0xFF, 1, capture)) + [(0, 0, 0)] * (gap - 1)
    items += packet_items(scan_packet(params, 0xFF, 1, capture)) + [(0, 0, 0)] * 20
    items += packet_items(scan_packet(params, 0xAB, 1, capture))
    out = network.run(items)
    assert node.scan_packets == 4
    assert node.sticky & (sm.STATUS_OVERRUN | sm.STATUS_SCAN_FAIL) == sm.STATUS_OVERRUN | sm.STATUS_SCAN_FAIL
    assert not node.read_reg(REG_STATUS)[0] & sm.STATUS_SCAN_READY
    # the overrun packet and the one after it pass unchanged
    assert [w[1] for w in out][-2:] == scan_packet(params, 0xAB, 1, capture)
    # disable and enable again to resume
    send(network, write_packet(params, 5, REG_SCAN_CTRL, 0))
    node.settle()
    enter_scan(network, 5, scan_ctrl_word(1, MODE_UNLOAD, settle, 1, 0))
    network.run(packet_items(scan_packet(params, 0xFF, 1, capture)) + [(0, 0, 0)] * 20)
    assert node.scan_packets == 1 and not node.sticky & sm.STATUS_OVERRUN


def test_overrun_in_short_packet_leaves_no_trace():
    network, params = chain(16, 8, length=2)
    enter_scan(network, 5, scan_ctrl_word(1, MODE_UNLOAD, 2, 2, 0))
    node = network.node(5)
    items = packet_items(scan_packet(params, 0xFF, 2)) + packet_items(scan_packet(params, 0x1, 2)[:2])
    items += [(0, 0, 0)] * 10 + packet_items(scan_packet(params, 0x2, 2)) + [(0, 0, 0)] * 10
    network.run(items)
    assert node.scan_packets == 2 and not node.sticky


def test_short_scan_packet_shifts_nothing():
    network, params = chain(8, 4, length=2)
    enter_scan(network, 42, scan_ctrl_word(1, MODE_UNLOAD, 2, 3, 17))
    node = network.node(42)
    words = scan_packet(params, 0xABCDEF, 3)
    for cut in range(1, len(words)):
        network.run(packet_items(words[:cut]) + [(0, 0, 0)] * 8)
    network.run(packet_items(words[:1]))
    assert node.scan_packets == 0 and node.core.rows == [0, 0]


def test_broadcast_and_capture_flag_in_chain():
    network, params = chain(16, 4, length=1)
    for node_id, offset in zip(NODE_IDS, (0, 4, 8)):
        enter_scan(network, node_id, scan_ctrl_word(1, MODE_UNLOAD, 1, 1, offset))
    network.run(packet_items(scan_packet(params, 0x123, 1, True)) + [(0, 0, 0)] * 12)
    for node, scan_in in zip(network.nodes, (0x3, 0x2, 0x1)):
        core = ChainCore(4, 1)
        core.shift(scan_in)
        core.capture_pair()
        assert node.core.rows == core.rows
        assert node.slices[-1].capture


def test_slice_during_entry_overruns():
    network, params = chain(16, 8, length=2)
    node = network.node(17)
    send(network, write_packet(params, 17, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, 1, 0)))
    assert node.phase == sm.ENTRY
    assert not node.read_reg(REG_STATUS)[0] & sm.STATUS_SCAN_READY
    assert node.read_reg(REG_STATUS)[0] & sm.STATUS_BUSY
    out = network.run(packet_items(scan_packet(params, 0xAB, 1)) + [(0, 0, 0)] * 6)
    assert [w[1] for w in out] == scan_packet(params, 0xAB, 1)
    assert node.sticky & sm.STATUS_OVERRUN and node.stopped
    # the entry still ends, but the host takes nothing until it is enabled again
    node.entry_done(network.edge)
    network.run(packet_items(scan_packet(params, 0xCD, 1)) + [(0, 0, 0)] * 6)
    assert node.scan_packets == 0
    assert not node.read_reg(REG_STATUS)[0] & sm.STATUS_SCAN_READY


@pytest.mark.parametrize("distance, taken", [(0, False), (1, True), (-3, False), (4, True)])
def test_scan_ready_boundary(distance, taken):
    network, params = chain(16, 8, length=2)
    node = network.node(5)
    send(network, write_packet(params, 5, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, 1, 0)))
    # the header and the slice word follow at once, so the slice word is sampled one edge after the header
    start = network.edge + 1
    node.entry_done(start + 1 - distance)
    assert bool(node.read_reg(REG_STATUS)[0] & sm.STATUS_SCAN_READY) == (node.ready_edge <= node.now)
    network.run(packet_items(scan_packet(params, 0x5A, 1)) + [(0, 0, 0)] * 6, start=start)
    assert node.scan_packets == int(taken)
    assert bool(node.sticky & sm.STATUS_OVERRUN) != taken


def test_scan_ready_falls_at_disable():
    network, params = chain(16, 8, length=2)
    enter_scan(network, 42, scan_ctrl_word(1, MODE_UNLOAD, 2, 1, 0))
    node = network.node(42)
    network.run([(0, 0, 0)] * 4)
    assert node.read_reg(REG_STATUS)[0] & sm.STATUS_SCAN_READY
    send(network, write_packet(params, 42, REG_SCAN_CTRL, 0))
    assert not node.read_reg(REG_STATUS)[0] & sm.STATUS_SCAN_READY
    out = network.run(packet_items(scan_packet(params, 0x77, 1)) + [(0, 0, 0)] * 6)
    assert [w[1] for w in out] == scan_packet(params, 0x77, 1) and node.scan_packets == 0
